// Proof harness for lfg_async_fifo at width 4
//
// Both clocks are free inputs stepped by the solver with no bound on their
// ratio, and each reset is a register in its own domain. Reset lengths are
// counted in rounds, where a round is an edge of the write clock, then one of
// the read clock, then one of the write clock again. A periodic pair of
// clocks gives at least one round per two cycles of the slower clock,
// whatever the ratio, so the specification's 16 cycles make 8 rounds, and we
// assume only 4. Counting plain edges of each clock instead would let the
// solver run one clock for the whole reset and then the other, which stable
// clocks never do. The writer sends a running count, so a word read must
// equal the count of the next word expected. While the read side is not live
// the expected count follows the write count, which is how a reset drops the
// words still stored. A stale word after a reset would therefore fail the
// order check, and a write side that came out of reset believing the FIFO
// emptier than it is would fail the overflow check.
module lfg_async_fifo_prop (
    input logic wr_clk,
    input logic rd_clk,
    input logic wr_rst_next,
    input logic rd_rst_next,
    input logic wr_valid,
    input logic rd_ready
);

  localparam int Width = 4;
  localparam int Depth = 8;
  localparam int CountWidth = 6;
  localparam int RoundWidth = 3;

  // Each reset, and each interval between two resets of one side, lasts at
  // least this many rounds
  localparam logic [RoundWidth-1:0] MinResetRounds = 3'd4;

  logic                  wr_rst_n = 1'b0;
  logic                  rd_rst_n = 1'b0;
  logic                  wr_ready;
  logic                  rd_valid;
  logic [     Width-1:0] rd_data;
  logic [CountWidth-1:0] write_count = '0;
  logic [CountWidth-1:0] read_count = '0;

  // Round handshake: the write side flips its mark, and the read side echoes it
  logic                  round_mark = 1'b0;
  logic                  round_echo = 1'b0;
  logic                  round_done;

  // Rounds completed during each reset and since each release
  logic [RoundWidth-1:0] wr_reset_rounds = '0;
  logic [RoundWidth-1:0] rd_reset_rounds = '0;
  logic [RoundWidth-1:0] wr_up_rounds = '0;
  logic [RoundWidth-1:0] rd_up_rounds = '0;

  lfg_async_fifo #(
      .WIDTH(Width),
      .DEPTH(Depth)
  ) u_fifo (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (write_count[Width-1:0]),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data)
  );

  function automatic logic [RoundWidth-1:0] step(logic in_phase, logic [RoundWidth-1:0] rounds);
    if (!in_phase) return '0;
    if (!round_done) return rounds;
    return (rounds == '1) ? rounds : rounds + 1'b1;
  endfunction

  assign round_done = round_echo == round_mark;

  // Write domain
  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n && wr_rst_next) begin
      assume (wr_reset_rounds >= MinResetRounds);
    end
    if (wr_rst_n && !wr_rst_next) begin
      assume (wr_up_rounds >= MinResetRounds);
    end
    wr_rst_n <= wr_rst_next;

    if (round_done) begin
      round_mark <= !round_mark;
    end
    wr_reset_rounds <= step(!wr_rst_n, wr_reset_rounds);
    rd_reset_rounds <= step(!rd_rst_n, rd_reset_rounds);
    wr_up_rounds    <= step(wr_rst_n, wr_up_rounds);
    rd_up_rounds    <= step(rd_rst_n, rd_up_rounds);

    if (wr_valid && wr_ready) begin
      write_count <= write_count + 1'b1;
    end

    // The write side comes out of every reset empty, so it never writes over
    // a word that the live read side has still to read
    if (wr_valid && wr_ready && u_fifo.rd_live_q) begin
      assert (write_count - read_count < CountWidth'(Depth));
    end
  end

  // Read domain
  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n && rd_rst_next) begin
      assume (rd_reset_rounds >= MinResetRounds);
    end
    if (rd_rst_n && !rd_rst_next) begin
      assume (rd_up_rounds >= MinResetRounds);
    end
    rd_rst_n   <= rd_rst_next;
    round_echo <= round_mark;

    if (!u_fifo.rd_live_q) begin
      read_count <= write_count;
    end else if (rd_valid && rd_ready) begin
      read_count <= read_count + 1'b1;
    end

    // Nothing is read from an empty FIFO, and words come in order, unchanged
    if (rd_valid) begin
      assert (read_count != write_count);
      assert (rd_data == read_count[Width-1:0]);
    end

    // Never more words stored than the FIFO holds
    if (u_fifo.rd_live_q) begin
      assert (write_count - read_count <= CountWidth'(Depth));
    end
  end

endmodule
