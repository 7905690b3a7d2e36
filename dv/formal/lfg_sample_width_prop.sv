// Proof harness for the width mode of one band with free writes and progress
//
// The solver chooses every block completion, time lost, stamp and write, and
// the number of the block being filled, which a completion in the next cycle
// carries as in the ring writer. The harness keeps its own copy of the pending
// write and of the block at which the last switch took force, and checks that
// the width in force changes only at a block completion or a time lost, to the
// last value written, and that no write is taken while fewer than 799 blocks,
// by number, have completed since the last switch.
module lfg_sample_width_prop
  import lfg_pkg::*;
(
    input logic              clk,
    input logic              rst_in,
    input logic              blk_done,
    input logic [BlockW-1:0] blk_num,
    input logic [BlockW-1:0] fill_num,
    input logic              time_lost,
    input logic              blk_seen,
    input logic [BlockW-1:0] stamp_blk,
    input logic              write,
    input logic              value
);

  localparam logic [BlockW-1:0] SpacingBlocks = BlockW'(799);

  logic              started_q = 1'b0;
  logic              rst_n;
  logic              stamp_ok;
  logic              refused;
  logic              written;
  logic              two_bit;
  logic              pending;
  logic              spacing;
  logic [BlockW-1:0] stamp;
  logic              take;

  logic              past_valid_q;
  logic              last_settle_q;
  logic [BlockW-1:0] last_fill_num_q;
  logic              past_settle_q;
  logic              past_take_q;
  logic [BlockW-1:0] past_stamp_blk_q;
  logic              past_two_bit_q;
  logic              ref_written_q;
  logic              ref_two_bit_q;
  logic              ref_pending_q;
  logic              ref_switched_q;
  logic [BlockW-1:0] ref_switch_blk_q;
  logic [BlockW-1:0] ref_stamp_q;
  logic [BlockW-1:0] ref_last_blk_q;
  logic              ref_spacing;
  logic              ref_spacing_q;
  logic              ref_settle;
  logic              ref_next;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n    = started_q && rst_in;
  assign stamp_ok = blk_seen && !time_lost;
  assign take     = write && !refused;

  lfg_sample_width u_width (
      .clk      (clk),
      .rst_n    (rst_n),
      .blk_done (blk_done),
      .fill_num (fill_num),
      .time_lost(time_lost),
      .stamp_ok (stamp_ok),
      .stamp_blk(stamp_blk),
      .write    (write),
      .value    (value),
      .refused  (refused),
      .written  (written),
      .two_bit  (two_bit),
      .pending  (pending),
      .spacing  (spacing),
      .stamp    (stamp)
  );

  // Block completions and time lost never meet, as in the ring writer, and a
  // completion never follows either one directly
  always_comb begin
    assume (!(blk_done && time_lost));
    if (past_valid_q) begin
      assume (!blk_done || (!last_settle_q && blk_num == last_fill_num_q));
    end
  end

  always_ff @(posedge clk) begin
    last_settle_q   <= blk_done || time_lost;
    last_fill_num_q <= fill_num;
  end

  // Reference. A pending write, or one taken in the cycle of a block
  // completion, settles at that completion or at a time lost.
  assign ref_settle = (ref_pending_q && (blk_done || time_lost)) || (take && blk_done);
  assign ref_next = take ? value : ref_written_q;

  assign ref_spacing = ref_spacing_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid_q   <= 1'b0;
      ref_written_q  <= 1'b0;
      ref_two_bit_q  <= 1'b0;
      ref_pending_q  <= 1'b0;
      ref_switched_q <= 1'b0;
      ref_switch_blk_q <= '0;
      ref_stamp_q    <= '0;
      ref_last_blk_q <= '0;
      ref_spacing_q  <= 1'b0;
    end else begin
      past_valid_q     <= 1'b1;
      past_settle_q    <= blk_done || time_lost;
      past_take_q      <= take;
      past_stamp_blk_q <= stamp_blk;
      past_two_bit_q   <= two_bit;
      if (take) begin
        ref_written_q <= value;
        ref_stamp_q   <= stamp_blk;
      end
      if (blk_done) begin
        ref_last_blk_q <= blk_num;
      end
      if (ref_settle) begin
        ref_two_bit_q <= ref_next;
        ref_pending_q <= 1'b0;
      end else if (take) begin
        ref_pending_q <= 1'b1;
      end
      // Blocks completed since the switch at B_eff are n - (B_eff - 1) for the
      // block n completing, signed in 39 bits. A switch at a time lost counts
      // from the first block completed after it.
      if (ref_settle && ref_next != ref_two_bit_q) begin
        ref_switched_q   <= 1'b1;
        ref_switch_blk_q <= take ? stamp_blk : ref_stamp_q;
        ref_spacing_q    <= 1'b1;
      end else if (blk_done && ref_spacing_q) begin
        ref_spacing_q <= $signed(blk_num + 1'b1 - ref_switch_blk_q) < $signed(SpacingBlocks);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Checks
      assert (!take || stamp_ok);
      assert (!take || !ref_spacing);
      assert (refused == (!stamp_ok || ref_spacing));
      assert (spacing == ref_spacing);
      assert (written == ref_written_q);
      assert (pending == ref_pending_q);
      assert (two_bit == ref_two_bit_q);
      assert (pending || two_bit == written);
      if (past_valid_q) begin
        assert (two_bit == past_two_bit_q || past_settle_q);
        assert (!past_take_q || stamp == past_stamp_blk_q);
      end

      // Invariants that close the induction
      assert (!ref_switched_q || u_width.base_q == ref_switch_blk_q - 1'b1);
      assert (u_width.stamp_q == ref_stamp_q);
      assert (!ref_spacing_q || ref_switched_q);
    end
  end

endmodule
