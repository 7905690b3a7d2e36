// One row of eight correlator lanes with its part of the code shift register
module lfg_acq_row
  import lfg_pkg::*;
  import lfg_acq_pkg::*;
(
    input logic clk,

    input lane_op_t  op,
    input logic      code_above,
    input lane_acc_t acc_i_above[RowLanes],
    input lane_acc_t acc_q_above[RowLanes],

    output logic      code_low,
    output lane_acc_t acc_i   [RowLanes],
    output lane_acc_t acc_q   [RowLanes]
);

  logic      [RowLanes-1:0] code_q;
  logic                     unused_op;
  lane_acc_t                acc_i_q   [RowLanes];
  lane_acc_t                acc_q_q   [RowLanes];

  // Code register, moving one half chip toward lane 0 per shift
  always_ff @(posedge clk) begin
    if (op.shift_en) begin
      code_q <= {code_above, code_q[RowLanes-1:1]};
    end
  end

  // Lanes. A replica of -1 turns the odd level 2q+1 into 2(~q)+1.
  for (genvar lane = 0; lane < RowLanes; lane++) begin : g_lane
    logic      [QuantW-1:0] level_i;
    logic      [QuantW-1:0] level_q;
    lane_acc_t              term_i;
    lane_acc_t              term_q;

    assign level_i = op.sample_i ^ {QuantW{code_q[lane]}};
    assign level_q = op.sample_q ^ {QuantW{code_q[lane]}};
    assign term_i  = LaneAccW'(signed'({level_i, 1'b1}));
    assign term_q  = LaneAccW'(signed'({level_q, 1'b1}));

    always_ff @(posedge clk) begin
      if (op.acc_en) begin
        acc_i_q[lane] <= op.first ? term_i : acc_i_q[lane] + term_i;
        acc_q_q[lane] <= op.first ? term_q : acc_q_q[lane] + term_q;
      end else if (op.drain_en) begin
        acc_i_q[lane] <= acc_i_above[lane];
        acc_q_q[lane] <= acc_q_above[lane];
      end
    end
  end

  assign unused_op = ^{op.code_in, op.drain_first, op.drain_final};
  assign code_low  = code_q[0];
  assign acc_i    = acc_i_q;
  assign acc_q    = acc_q_q;

endmodule
