// Width mode of one band: stamped WIDTH writes and the width in force
//
// A write is taken with the stamp B_eff of its cycle and stays pending until
// the ring writer completes block B_eff - 1, or until time is lost. A write
// taken in the cycle that completes a block has that block as B_eff - 1, so
// it takes force at once. Switches must be 799 completed blocks apart, counted
// from the block completion at which the last one took force.
module lfg_sample_width
  import lfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ring writer progress
    input logic              blk_done,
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

  localparam int unsigned SinceW = 10;
  localparam logic [SinceW-1:0] SpacingBlocks = SinceW'(799);

  logic                written_q;
  logic                two_bit_q;
  logic                pending_q;
  logic                switched_q;
  logic [SinceW-1:0] since_q;
  logic [  BlockW-1:0] stamp_q;
  logic                take;
  logic                settle;
  logic                next_width;
  logic                switch_now;

  // Checks
  assign spacing = switched_q && (since_q < SpacingBlocks);
  assign refused = !stamp_ok || spacing;
  assign take    = write && !refused;

  // Force
  // A pending write settles at the next block completion or time lost, and a
  // write taken in the cycle of a block completion settles with it.
  assign settle     = blk_done || time_lost;
  assign next_width = take ? value : written_q;
  assign switch_now = ((pending_q && settle) || (take && blk_done)) && (next_width != two_bit_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q  <= 1'b0;
      two_bit_q  <= 1'b0;
      pending_q  <= 1'b0;
      switched_q <= 1'b0;
      since_q    <= '0;
      stamp_q    <= '0;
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

      if (switch_now) begin
        switched_q <= 1'b1;
        since_q    <= '0;
      end else if (blk_done && since_q < SpacingBlocks) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  assign written = written_q;
  assign two_bit = two_bit_q;
  assign pending = pending_q;
  assign stamp   = stamp_q;

endmodule
