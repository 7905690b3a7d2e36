// Proof harness for the ring writer with free FIFO heads and free resets
//
// The solver chooses every head word, tag and reset. The harness keeps its
// own count of words since the writer last restarted and checks the ring
// address range, the block boundaries and the written tick.
module lfg_sample_writer_prop
  import lfg_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_in,
    input logic [NumBands-1:0]                  head_valid,
    input logic [NumBands-1:0][SampleFifoW-1:0] head_data
);

  localparam logic [TickW-1:0] WordTicks = TickW'(SamplesPerWord);

  // Writer state encodings, in the order of its state type
  localparam logic [2:0] StWait = 3'd0;
  localparam logic [2:0] StOrderLow = 3'd1;
  localparam logic [2:0] StOrderHigh = 3'd2;
  localparam logic [2:0] StNextHigh = 3'd4;
  localparam logic [2:0] StWrite = 3'd5;

  logic                             started_q = 1'b0;
  logic                             rst_n;
  logic [  NumBands-1:0]            head_pop;
  logic                             ring_we;
  logic [ RingAddrW-1:0]            ring_addr;
  logic [  NumBands-1:0][WordW-1:0] ring_wdata;
  logic [     TickW-1:0]            ring_tick;
  logic                             ring_restart;
  logic                             time_valid;
  logic                             word_done;
  logic                             blk_done;
  logic [    BlockW-1:0]            blk_num;
  logic [ RingSlotW-1:0]            blk_slot;
  logic [     TickW-1:0]            wr_tick;
  logic                             time_lost;
  logic [  NumBands-1:0]            band_lost;
  logic [WordInBlockW:0]            words_q;
  logic [WordInBlockW:0]            words_at_write_q;
  logic [     TickW-1:0]            written_tag_q;
  logic                             written_q;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q && rst_in;

  lfg_sample_writer u_writer (
      .clk         (clk),
      .rst_n       (rst_n),
      .head_valid  (head_valid),
      .head_pop    (head_pop),
      .head_data   (head_data),
      .ring_we     (ring_we),
      .ring_addr   (ring_addr),
      .ring_wdata  (ring_wdata),
      .ring_tick   (ring_tick),
      .ring_restart(ring_restart),
      .time_valid  (time_valid),
      .word_done   (word_done),
      .blk_done    (blk_done),
      .blk_num     (blk_num),
      .blk_slot    (blk_slot),
      .wr_tick     (wr_tick),
      .time_lost   (time_lost),
      .band_lost   (band_lost)
  );

  // Words since the last restart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_q   <= '0;
      written_q <= 1'b0;
    end else begin
      written_q <= ring_we;
      if (ring_we) begin
        written_tag_q    <= u_writer.hold_tag_q[0];
        words_at_write_q <= u_writer.synced_q ? words_q : '0;
        words_q          <= u_writer.synced_q ? words_q + 1'b1 : 1;
        if (u_writer.synced_q && words_q == (WordInBlockW + 1)'(WordsPerBlock - 1)) begin
          words_q <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (ring_addr < RingAddrW'(RingWords) || !ring_we);
      assert (u_writer.slot_q < RingSlotW'(RingBlocks));
      assert (!ring_we || u_writer.hold_tag_q[0] == u_writer.hold_tag_q[1]);
      assert (!ring_we || !u_writer.synced_q || u_writer.hold_tag_q[0] == u_writer.expected_q);
      assert (!ring_we || u_writer.synced_q || u_writer.hold_tag_q[0][SampleInBlockW-1:0] == '0);
      assert (!blk_done || word_done);
      assert (word_done == written_q);
      assert (!word_done || wr_tick == written_tag_q + WordTicks);
      assert (!word_done || blk_done == (words_at_write_q == (WordInBlockW + 1)'(WordsPerBlock - 1)));
      assert (!ring_we || ring_tick == u_writer.hold_tag_q[0]);
      assert (!ring_we || ring_restart == !u_writer.synced_q);
      assert (!ring_we || ring_wdata[0] == u_writer.hold_word_q[0]);
      assert (!head_pop[0] || head_valid[0]);
      assert (!head_pop[1] || head_valid[1]);

      // Invariants that close the induction
      assert (words_q < (WordInBlockW + 1)'(WordsPerBlock));
      assert (!u_writer.synced_q || words_q[WordInBlockW-1:0]
              == u_writer.expected_q[SampleInBlockW-1:SampleInBlockW-WordInBlockW]);
      assert (!u_writer.synced_q || u_writer.expected_q[SampleInBlockW-WordInBlockW-1:0] == '0);
      assert (u_writer.state_q == StWait || u_writer.state_q == StOrderLow
              || u_writer.state_q == StOrderHigh || (&u_writer.hold_valid_q
              && u_writer.hold_tag_q[0] == u_writer.hold_tag_q[1]
              && (u_writer.synced_q ? u_writer.hold_tag_q[0] == u_writer.expected_q
                  : u_writer.hold_tag_q[0][SampleInBlockW-1:0] == '0)));
      assert (u_writer.state_q != StNextHigh
              || {u_writer.next_carry_q, u_writer.next_low_q}
              == {1'b0, u_writer.hold_tag_q[0][31:0]} + 33'(SamplesPerWord));
      assert (u_writer.state_q != StWrite
              || {u_writer.next_high_q, u_writer.next_low_q} == u_writer.hold_tag_q[0] + WordTicks);
      assert (!word_done || u_writer.expected_q == written_tag_q + WordTicks);
      assert (!word_done || u_writer.synced_q);
      assert (!written_q || words_q == ((words_at_write_q == 3'd7) ? '0 : words_at_write_q + 1'b1));
    end
  end

endmodule
