// Proof harness for the width mode of one band with free writes and progress
//
// The solver chooses every block completion, time lost, stamp and write. The
// harness keeps its own copy of the pending write and of the blocks completed
// since the last switch, and checks that the width in force changes only at a
// block completion or a time lost, to the last value written, and never within
// 799 completed blocks of the switch before.
module lfg_sample_width_prop
  import lfg_pkg::*;
(
    input logic              clk,
    input logic              rst_in,
    input logic              blk_done,
    input logic              time_lost,
    input logic              blk_seen,
    input logic [BlockW-1:0] stamp_blk,
    input logic              write,
    input logic              value
);

  localparam int unsigned SinceW = 10;
  localparam logic [SinceW-1:0] SpacingBlocks = SinceW'(799);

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
  logic              past_settle_q;
  logic              past_take_q;
  logic [BlockW-1:0] past_stamp_blk_q;
  logic              past_two_bit_q;
  logic              ref_written_q;
  logic              ref_two_bit_q;
  logic              ref_pending_q;
  logic              ref_switched_q;
  logic [SinceW-1:0] ref_since_q;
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

  // Block completions and time lost never meet, as in the ring writer
  always_comb begin
    assume (!(blk_done && time_lost));
  end

  // Reference. A pending write, or one taken in the cycle of a block
  // completion, settles at that completion or at a time lost.
  assign ref_settle = (ref_pending_q && (blk_done || time_lost)) || (take && blk_done);
  assign ref_next   = take ? value : ref_written_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid_q   <= 1'b0;
      ref_written_q  <= 1'b0;
      ref_two_bit_q  <= 1'b0;
      ref_pending_q  <= 1'b0;
      ref_switched_q <= 1'b0;
      ref_since_q    <= '0;
    end else begin
      past_valid_q     <= 1'b1;
      past_settle_q    <= blk_done || time_lost;
      past_take_q      <= take;
      past_stamp_blk_q <= stamp_blk;
      past_two_bit_q   <= two_bit;
      if (take) begin
        ref_written_q <= value;
      end
      if (ref_settle) begin
        ref_two_bit_q <= ref_next;
        ref_pending_q <= 1'b0;
      end else if (take) begin
        ref_pending_q <= 1'b1;
      end
      if (ref_settle && ref_next != ref_two_bit_q) begin
        ref_switched_q <= 1'b1;
        ref_since_q    <= '0;
      end else if (blk_done && ref_since_q < SpacingBlocks) begin
        ref_since_q <= ref_since_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Checks
      assert (!take || stamp_ok);
      assert (!take || !ref_switched_q || ref_since_q >= SpacingBlocks);
      assert (refused == (!stamp_ok || (ref_switched_q && ref_since_q < SpacingBlocks)));
      assert (spacing == (ref_switched_q && ref_since_q < SpacingBlocks));
      assert (written == ref_written_q);
      assert (pending == ref_pending_q);
      assert (two_bit == ref_two_bit_q);
      assert (pending || two_bit == written);
      if (past_valid_q) begin
        assert (two_bit == past_two_bit_q || past_settle_q);
        assert (!past_take_q || stamp == past_stamp_blk_q);
      end

      // Invariants that close the induction
      assert (u_width.switched_q == ref_switched_q);
      assert (u_width.since_q == ref_since_q);
      assert (ref_since_q <= SpacingBlocks);
    end
  end

endmodule
