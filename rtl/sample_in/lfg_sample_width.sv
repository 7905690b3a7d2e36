// Width mode of one band: stamped WIDTH writes and the width in force
//
// A write is taken with the stamp B_eff of its cycle and stays pending until
// the ring writer completes block B_eff - 1, or until time is lost. A write
// taken in the cycle that completes a block has that block as B_eff - 1, so
// it takes force at once. A write is refused while fewer than 799 blocks, by
// block number, have completed since the block completion at which the last
// switch took force. The count of blocks since the switch is formed from the
// number of the block being filled, in the cycle before it completes, so the
// completion itself holds one compare.
module lfg_sample_width
  import lfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ring writer progress
    input logic              blk_done,
    input logic [BlockW-1:0] fill_num,
    input logic              time_lost,
    input logic              stamp_ok,
    input logic [BlockW-1:0] stamp_blk,

    // WIDTH write, taken when refused is low
    input  logic write,
    input  logic value,
    output logic refused,

    output logic              written,
    output logic              two_bit,
    output logic              pending,
    output logic              spacing,
    output logic [BlockW-1:0] stamp
);

  localparam logic [BlockW-1:0] SpacingBlocks = BlockW'(799);

  logic              written_q;
  logic              two_bit_q;
  logic              pending_q;
  logic              spacing_q;
  logic [BlockW-1:0] base_q;
  logic [BlockW-1:0] since_q;
  logic [BlockW-1:0] stamp_q;
  logic              take;
  logic              settle;
  logic              next_width;
  logic              switch_now;

  // Checks
  assign refused    = !stamp_ok || spacing_q;
  assign take       = write && !refused;

  // Force
  // A pending write settles at the next block completion or time lost, and a
  // write taken in the cycle of a block completion settles with it.
  assign settle     = blk_done || time_lost;
  assign next_width = take ? value : written_q;
  assign switch_now = ((pending_q && settle) || (take && blk_done)) && (next_width != two_bit_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= 1'b0;
      two_bit_q <= 1'b0;
      pending_q <= 1'b0;
      spacing_q <= 1'b0;
      base_q    <= '0;
      stamp_q   <= '0;
    end else begin
      if (take) begin
        written_q <= value;
        stamp_q   <= stamp_blk;
      end

      if ((pending_q && settle) || (take && blk_done)) begin
        two_bit_q <= next_width;
        pending_q <= 1'b0;
      end else if (take) begin
        pending_q <= 1'b1;
      end

      // Spacing. Block n completing gives n - (B_eff - 1) blocks since the
      // switch at B_eff. The difference is signed because block numbers
      // restart after a sample-domain reset, and a negative count keeps the
      // rule in force. Until the first switch the rule does not apply.
      if (switch_now) begin
        spacing_q <= 1'b1;
        base_q    <= take ? stamp_blk - 1'b1 : stamp_q - 1'b1;
      end else if (blk_done && spacing_q) begin
        spacing_q <= $signed(since_q) < $signed(SpacingBlocks);
      end
    end
  end

  // Blocks since the switch, a cycle ahead
  // The writer never completes a block in the cycle after a completion or a
  // time lost, so base_q cannot change between this add and the compare.
  always_ff @(posedge clk) begin
    since_q <= fill_num - base_q;
  end

  assign written = written_q;
  assign two_bit = two_bit_q;
  assign pending = pending_q;
  assign spacing = spacing_q;
  assign stamp   = stamp_q;

endmodule
