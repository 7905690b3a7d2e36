// Millisecond drain: eight lanes a cycle through the squarers into the store
//
// Each drained row is shifted by S and saturated to 16 bits, squared, and its
// power added to the row's word of the noncoherent store in a read and write
// pipeline. The last interval of a pass sends its totals to the peak selector
// instead of the store.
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
  localparam int unsigned ByteW = SatW / 2;
  localparam int unsigned MiddleW = 2 * ByteW + 1;
  localparam lane_acc_t SatMax = LaneAccW'((1 << (SatW - 1)) - 1);
  localparam lane_acc_t SatMin = -LaneAccW'(1 << (SatW - 1));

  typedef logic signed [SatW-1:0] sat_t;

  // Byte products of one square, high byte signed, summed in the next stage
  typedef struct packed {
    logic [2*ByteW-1:0]        high;
    logic signed [MiddleW-1:0] middle;
    logic [2*ByteW-1:0]        low;
  } products_t;

  // Stage flags: valid, first interval, final interval, row
  logic      [         5:0]             valid_q;
  logic      [         3:0]             first_q;
  logic      [         5:0]             final_q;
  logic      [    RowW-1:0]             row_q       [       6];
  logic      [    RowW-1:0]             row_count_q;

  lane_acc_t                            raw_i_q     [RowLanes];
  lane_acc_t                            raw_q_q     [RowLanes];
  sat_t                                 sat_i_q     [RowLanes];
  sat_t                                 sat_q_q     [RowLanes];
  products_t                            prod_i_q    [RowLanes];
  products_t                            prod_q_q    [RowLanes];
  logic      [ SquareW-1:0]             square_i_q  [RowLanes];
  logic      [ SquareW-1:0]             square_q_q  [RowLanes];
  logic      [RowLanes-1:0][PowerW-1:0] old_q;
  logic      [RowLanes-1:0][PowerW-1:0] old_hold_q;
  logic      [RowLanes-1:0][PowerW-1:0] power_q;
  logic      [RowLanes-1:0][  PowerW:0] sum_q;
  logic      [RowLanes-1:0][PowerW-1:0] total;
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

  function automatic products_t byte_products(input sat_t value);
    logic signed [ByteW-1:0] high;
    logic        [ByteW-1:0] low;
    products_t               result;
    high          = value[SatW-1:ByteW];
    low           = value[ByteW-1:0];
    result.high   = high * high;
    result.middle = high * $signed({1'b0, low});
    result.low    = low * low;
    return result;
  endfunction

  // The square is high * 2^16 + middle * 2^9 + low, and high and low do not
  // overlap
  function automatic logic [SquareW-1:0] square(input products_t value);
    logic signed [SquareW-1:0] middle;
    middle = SquareW'($signed(value.middle)) <<< (ByteW + 1);
    return {value.high, value.low} + middle;
  endfunction

  // Control pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q     <= '0;
      row_count_q <= '0;
    end else begin
      valid_q <= {valid_q[4:0], drain_valid};
      if (drain_valid) begin
        row_count_q <= row_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    first_q  <= {first_q[2:0], drain_first};
    final_q  <= {final_q[4:0], drain_final};
    row_q[0] <= row_count_q;
    for (int stage = 1; stage < 6; stage++) begin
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
      prod_i_q[lane]   <= byte_products(sat_i_q[lane]);
      prod_q_q[lane]   <= byte_products(sat_q_q[lane]);
      square_i_q[lane] <= square(prod_i_q[lane]);
      square_q_q[lane] <= square(prod_q_q[lane]);
      power_q[lane]    <= square_i_q[lane] + square_q_q[lane];
    end
    old_q      <= store_rdata;
    old_hold_q <= first_q[3] ? '0 : old_q;
  end

  // Noncoherent sum, saturating at 2^32 - 1. The first interval of a pass
  // writes without reading. The first interval's zero is
  // selected a stage earlier, and the sum is registered with its carry so
  // that the saturation falls on the way to the store and the selector.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < RowLanes; lane++) begin
      sum_q[lane] <= {1'b0, old_hold_q[lane]} + {1'b0, power_q[lane]};
    end
  end

  always_comb begin
    for (int lane = 0; lane < RowLanes; lane++) begin
      total[lane] = sum_q[lane][PowerW] ? '1 : sum_q[lane][PowerW-1:0];
    end
  end

  // Store of eight 32-bit entries to a word: read at stage 2, data at stage 3,
  // write at stage 6
  lfg_ram_2p #(
      .DEPTH(LaneRows),
      .WIDTH(StoreW)
  ) u_store (
      .clk    (clk),
      .rd_en  (valid_q[1] && !first_q[1]),
      .rd_addr(row_q[1]),
      .rd_data(store_rdata),
      .wr_en  (valid_q[5] && !final_q[5]),
      .wr_addr(row_q[5]),
      .wr_data(total)
  );

  assign word_valid = valid_q[5] && final_q[5];
  assign word_power = total;

endmodule
