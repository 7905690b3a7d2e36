// Proof harness for lfg_async_fifo at width 4
//
// Both clocks are free inputs stepped by the solver, within a ratio of three
// edges of one clock between two edges of the other, and each reset is a
// register in its own domain. The writer sends a running count, so a word
// read must equal the count of the next word expected. While the read side is
// not live the expected count follows the write count, which is how a reset
// drops the words still stored. A stale word after a reset would therefore
// fail the order check, and a write side that came out of reset believing the
// FIFO emptier than it is would fail the overflow check.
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
  localparam int EdgeWidth = 4;

  // Each reset, and each release, lasts at least this many edges of both clocks
  localparam logic [EdgeWidth-1:0] MinResetEdges = 4'd8;
  localparam logic [EdgeWidth-1:0] MaxClockRatio = 4'd3;

  logic                  wr_rst_n = 1'b0;
  logic                  rd_rst_n = 1'b0;
  logic                  wr_ready;
  logic                  rd_valid;
  logic [     Width-1:0] rd_data;
  logic [CountWidth-1:0] write_count = '0;
  logic [CountWidth-1:0] read_count = '0;

  // Edges of each clock seen during each reset
  logic [ EdgeWidth-1:0] wr_reset_wr_edges = '0;
  logic [ EdgeWidth-1:0] wr_reset_rd_edges = '0;
  logic [ EdgeWidth-1:0] rd_reset_wr_edges = '0;
  logic [ EdgeWidth-1:0] rd_reset_rd_edges = '0;

  // Edges of each clock seen since each reset was released
  logic [ EdgeWidth-1:0] wr_up_wr_edges = '0;
  logic [ EdgeWidth-1:0] wr_up_rd_edges = '0;
  logic [ EdgeWidth-1:0] rd_up_wr_edges = '0;
  logic [ EdgeWidth-1:0] rd_up_rd_edges = '0;

  // Edge counts of each clock, and the other clock's count at its last edge
  logic [ EdgeWidth-1:0] wr_edges = '0;
  logic [ EdgeWidth-1:0] rd_edges = '0;
  logic [ EdgeWidth-1:0] wr_edges_at_rd = '0;
  logic [ EdgeWidth-1:0] rd_edges_at_wr = '0;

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

  function automatic logic [EdgeWidth-1:0] step(logic in_reset, logic [EdgeWidth-1:0] edges);
    if (!in_reset) return '0;
    return (edges == '1) ? edges : edges + 1'b1;
  endfunction

  // Write domain
  always_ff @(posedge wr_clk) begin
    assume (wr_edges - wr_edges_at_rd < MaxClockRatio);
    wr_edges <= wr_edges + 1'b1;
    rd_edges_at_wr <= rd_edges;
    if (!wr_rst_n && wr_rst_next) begin
      assume (wr_reset_wr_edges >= MinResetEdges && wr_reset_rd_edges >= MinResetEdges);
    end
    if (wr_rst_n && !wr_rst_next) begin
      assume (wr_up_wr_edges >= MinResetEdges && wr_up_rd_edges >= MinResetEdges);
    end
    wr_rst_n <= wr_rst_next;
    wr_reset_wr_edges <= step(!wr_rst_n, wr_reset_wr_edges);
    rd_reset_wr_edges <= step(!rd_rst_n, rd_reset_wr_edges);
    wr_up_wr_edges <= step(wr_rst_n, wr_up_wr_edges);
    rd_up_wr_edges <= step(rd_rst_n, rd_up_wr_edges);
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
    assume (rd_edges - rd_edges_at_wr < MaxClockRatio);
    rd_edges <= rd_edges + 1'b1;
    wr_edges_at_rd <= wr_edges;
    if (!rd_rst_n && rd_rst_next) begin
      assume (rd_reset_wr_edges >= MinResetEdges && rd_reset_rd_edges >= MinResetEdges);
    end
    if (rd_rst_n && !rd_rst_next) begin
      assume (rd_up_wr_edges >= MinResetEdges && rd_up_rd_edges >= MinResetEdges);
    end
    rd_rst_n <= rd_rst_next;
    rd_reset_rd_edges <= step(!rd_rst_n, rd_reset_rd_edges);
    wr_reset_rd_edges <= step(!wr_rst_n, wr_reset_rd_edges);
    rd_up_rd_edges <= step(rd_rst_n, rd_up_rd_edges);
    wr_up_rd_edges <= step(wr_rst_n, wr_up_rd_edges);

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
