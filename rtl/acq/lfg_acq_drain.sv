// Millisecond drain: eight lanes a cycle through the squarers into the store
//
// Each drained row is shifted by S and saturated to 16 bits, squared, and its
// power added to the row's word of the noncoherent store, eight 32-bit entries
// to a word, read and written in a pipeline. The first interval of a pass
// writes without reading, and the last one sends its totals to the peak
// selector instead of the store.
module lfg_acq_drain
  import lfg_pkg::*;
  import lfg_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ShiftW-1:0] shift,

    input logic      drain_valid,
    input logic      drain_first,
    input logic      drain_final,
    input lane_acc_t drain_i    [RowLanes],
    input lane_acc_t drain_q    [RowLanes],

    output logic                            word_valid,
    output logic [RowLanes-1:0][PowerW-1:0] word_power
);

  localparam int unsigned SquareW = 2 * SatW;
  localparam lane_acc_t SatMax = LaneAccW'((1 << (SatW - 1)) - 1);
  localparam lane_acc_t SatMin = -LaneAccW'(1 << (SatW - 1));

  typedef logic signed [SatW-1:0] sat_t;

  // Stage flags: valid, first interval, final interval, row
  logic      [         4:0]             valid_q;
  logic      [         3:0]             first_q;
  logic      [         4:0]             final_q;
  logic      [    RowW-1:0]             row_q       [       5];
  logic      [    RowW-1:0]             row_count_q;

  lane_acc_t                            raw_i_q     [RowLanes];
  lane_acc_t                            raw_q_q     [RowLanes];
  sat_t                                 sat_i_q     [RowLanes];
  sat_t                                 sat_q_q     [RowLanes];
  logic      [ SquareW-1:0]             square_i_q  [RowLanes];
  logic      [ SquareW-1:0]             square_q_q  [RowLanes];
  logic      [RowLanes-1:0][PowerW-1:0] old_q;
  logic      [RowLanes-1:0][PowerW-1:0] old_hold_q;
  logic      [RowLanes-1:0][PowerW-1:0] power_q;
  logic      [RowLanes-1:0][PowerW-1:0] total_q;
  logic      [  StoreW-1:0]             store_rdata;

  function automatic sat_t saturate(input lane_acc_t value, input logic [ShiftW-1:0] amount);
    lane_acc_t shifted;
    shifted = value >>> amount;
    if (shifted > SatMax) begin
      return sat_t'(SatMax);
    end else if (shifted < SatMin) begin
      return sat_t'(SatMin);
    end
    return sat_t'(shifted);
  endfunction

  function automatic logic [SquareW-1:0] square(input sat_t value);
    logic signed [SquareW-1:0] wide;
    wide = SquareW'(value);
    return wide * wide;
  endfunction

  // Control pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q     <= '0;
      row_count_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], drain_valid};
      if (drain_valid) begin
        row_count_q <= row_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    first_q  <= {first_q[2:0], drain_first};
    final_q  <= {final_q[3:0], drain_final};
    row_q[0] <= row_count_q;
    for (int stage = 1; stage < 5; stage++) begin
      row_q[stage] <= row_q[stage-1];
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if (drain_valid) begin
      raw_i_q <= drain_i;
      raw_q_q <= drain_q;
    end
    for (int lane = 0; lane < RowLanes; lane++) begin
      sat_i_q[lane]    <= saturate(raw_i_q[lane], shift);
      sat_q_q[lane]    <= saturate(raw_q_q[lane], shift);
      square_i_q[lane] <= square(sat_i_q[lane]);
      square_q_q[lane] <= square(sat_q_q[lane]);
      power_q[lane]    <= square_i_q[lane] + square_q_q[lane];
    end
    old_q      <= store_rdata;
    old_hold_q <= old_q;
  end

  // Noncoherent sum, saturating at 2^32 - 1
  always_ff @(posedge clk) begin
    logic [PowerW:0] sum;
    for (int lane = 0; lane < RowLanes; lane++) begin
      sum = {1'b0, old_hold_q[lane]} + {1'b0, power_q[lane]};
      if (first_q[3]) begin
        total_q[lane] <= power_q[lane];
      end else begin
        total_q[lane] <= sum[PowerW] ? '1 : sum[PowerW-1:0];
      end
    end
  end

  // Store: read at stage 1, data at stage 2, write at stage 5
  lfg_ram_2p #(
      .DEPTH(LaneRows),
      .WIDTH(StoreW)
  ) u_store (
      .clk    (clk),
      .rd_en  (valid_q[0] && !first_q[0]),
      .rd_addr(row_q[0]),
      .rd_data(store_rdata),
      .wr_en  (valid_q[4] && !final_q[4]),
      .wr_addr(row_q[4]),
      .wr_data(total_q)
  );

  assign word_valid = valid_q[4] && final_q[4];
  assign word_power = total_q;

endmodule
