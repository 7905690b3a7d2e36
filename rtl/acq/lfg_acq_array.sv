// Correlator array: AcqLanes lanes in rows of eight behind a register tree
//
// Every operation reaches all rows in the same cycle through a three-level
// register tree, so the rows act in lockstep and the code register can cross
// row boundaries.
module lfg_acq_array
  import lfg_pkg::*;
  import lfg_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input lane_op_t op,

    output logic      drain_valid,
    output logic      drain_first,
    output logic      drain_final,
    output lane_acc_t drain_i    [RowLanes],
    output lane_acc_t drain_q    [RowLanes]
);

  localparam int unsigned Branches = 8;
  localparam int unsigned RowsPerBranch = LaneRows / Branches;

  // Synthesis would join the equal registers of each level into one with a
  // fan-out of 128 rows, so every branch and leaf is kept as its own copy.
  lane_op_t  root_q;
  (* keep *)lane_op_t  branch_q[Branches];
  (* keep *)lane_op_t  leaf_q  [LaneRows];

  logic      code_low[LaneRows];
  lane_acc_t acc_i   [LaneRows] [RowLanes];
  lane_acc_t acc_q   [LaneRows] [RowLanes];

  // Broadcast tree
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_q <= '0;
    end else begin
      root_q <= op;
    end
  end

  for (genvar branch = 0; branch < Branches; branch++) begin : g_branch
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        branch_q[branch] <= '0;
      end else begin
        branch_q[branch] <= root_q;
      end
    end
  end

  for (genvar row = 0; row < LaneRows; row++) begin : g_leaf
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        leaf_q[row] <= '0;
      end else begin
        leaf_q[row] <= branch_q[row/RowsPerBranch];
      end
    end
  end

  // Rows. A sample operation adds the sample times each lane's replica and
  // then moves the code one half chip. A drain moves every row's sums one row
  // down, so row 0 presents eight lanes a cycle to the squarers.
  for (genvar row = 0; row < LaneRows; row++) begin : g_row
    localparam int unsigned Above = (row + 1) % LaneRows;

    lfg_acq_row u_row (
        .clk        (clk),
        .op         (leaf_q[row]),
        .code_above ((row == LaneRows - 1) ? leaf_q[row].code_in : code_low[Above]),
        .acc_i_above(acc_i[Above]),
        .acc_q_above(acc_q[Above]),
        .code_low   (code_low[row]),
        .acc_i      (acc_i[row]),
        .acc_q      (acc_q[row])
    );
  end

  assign drain_valid = leaf_q[0].drain_en;
  assign drain_first = leaf_q[0].drain_first;
  assign drain_final = leaf_q[0].drain_final;
  assign drain_i     = acc_i[0];
  assign drain_q     = acc_q[0];

endmodule
