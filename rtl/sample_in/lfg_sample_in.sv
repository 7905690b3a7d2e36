// Sample input: packing in the sample clock, the FIFO crossing and the two rings
//
// The sample domain packs 64 samples per band into a word tagged with the tick
// of its first sample and pushes it into the band's asynchronous FIFO. The core
// side writes both bands' words as a pair into the rings and checks the tags.
module lfg_sample_in
  import lfg_pkg::*;
#(
    // Receiver time after a sample-domain reset. Only testbenches change it,
    // to reach the 48-bit wrap in a short run.
    parameter logic [TickW-1:0] TickStart = '0
) (
    input logic clk,
    input logic rst_n,
    input logic smp_clk,
    input logic smp_rst_n,

    input logic l1_i,
    input logic l1_q,
    input logic l5_i,
    input logic l5_q,

    lfg_ring_rd_if.ring    rd0,
    lfg_ring_rd_if.ring    rd1,
    lfg_ring_status_if.src status,
    lfg_reg_if.unit        reg_bus,

    output logic [      2:0] err_set,
    output logic [TickW-1:0] smp_tick,

    // Word pair written in the cycle before, valid with word_done
    output logic                           tap_valid,
    output logic [NumBands-1:0][WordW-1:0] tap_words
);

  localparam int unsigned WindowLogW = 5;
  localparam int unsigned CountW = 32;

  logic                                   smp_rst_sync_n;
  logic [  NumBands-1:0]                  word_push;
  logic [  NumBands-1:0][SampleFifoW-1:0] word_data;
  logic [  NumBands-1:0]                  fifo_ready;
  logic [  NumBands-1:0]                  head_valid;
  logic [  NumBands-1:0]                  head_pop;
  logic [  NumBands-1:0][SampleFifoW-1:0] head_data;
  logic                                   unused_fifo_ready;

  logic                                   ring_we;
  logic [ RingAddrW-1:0]                  ring_addr;
  logic [  NumBands-1:0][      WordW-1:0] ring_wdata;
  logic                                   time_lost;
  logic [  NumBands-1:0]                  band_lost;

  logic [WindowLogW-1:0]                  window_log;
  logic                                   window_restart;
  logic [  NumBands-1:0][     CountW-1:0] count_i;
  logic [  NumBands-1:0][     CountW-1:0] count_q;
  logic [    CountW-1:0]                  windows;

  // Sample domain
  lfg_rst_sync u_smp_rst (
      .clk      (smp_clk),
      .raw_rst_n(smp_rst_n),
      .rst_n    (smp_rst_sync_n)
  );

  lfg_sample_front #(
      .TickStart(TickStart)
  ) u_front (
      .smp_clk  (smp_clk),
      .smp_rst_n(smp_rst_sync_n),
      .sign_i   ({l5_i, l1_i}),
      .sign_q   ({l5_q, l1_q}),
      .push     (word_push),
      .push_data(word_data),
      .tick     (smp_tick)
  );

  // Crossing. A word that finds its FIFO full or in reset is lost, and the
  // core sees the gap in the tags.
  for (genvar band = 0; band < NumBands; band++) begin : g_band
    lfg_async_fifo #(
        .WIDTH(SampleFifoW),
        .DEPTH(SampleFifoDepth)
    ) u_fifo (
        .wr_clk  (smp_clk),
        .wr_rst_n(smp_rst_sync_n),
        .wr_valid(word_push[band]),
        .wr_ready(fifo_ready[band]),
        .wr_data (word_data[band]),
        .rd_clk  (clk),
        .rd_rst_n(rst_n),
        .rd_valid(head_valid[band]),
        .rd_ready(head_pop[band]),
        .rd_data (head_data[band])
    );
  end

  assign unused_fifo_ready = ^fifo_ready;

  // Ring writer, which also announces word and block progress
  lfg_sample_writer u_writer (
      .clk       (clk),
      .rst_n     (rst_n),
      .head_valid(head_valid),
      .head_pop  (head_pop),
      .head_data (head_data),
      .ring_we   (ring_we),
      .ring_addr (ring_addr),
      .ring_wdata(ring_wdata),
      .time_valid(status.time_valid),
      .word_done (status.word_done),
      .blk_done  (status.blk_done),
      .blk_num   (status.blk_num),
      .blk_slot  (status.blk_slot),
      .wr_tick   (status.wr_tick),
      .time_lost (time_lost),
      .band_lost (band_lost)
  );

  assign status.time_lost = time_lost;
  assign status.band_lost = band_lost;
  assign err_set          = {band_lost, time_lost};

  // Word tap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_valid <= 1'b0;
    end else begin
      tap_valid <= ring_we;
    end
  end

  always_ff @(posedge clk) begin
    if (ring_we) begin
      tap_words <= ring_wdata;
    end
  end

  // Rings, read by the engines through two ports
  lfg_sample_ring u_ring (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ring_we),
      .wr_addr(ring_addr),
      .wr_data(ring_wdata),
      .rd0    (rd0),
      .rd1    (rd1)
  );

  // Sign balance
  lfg_sample_balance #(
      .WindowLogW(WindowLogW),
      .CountW    (CountW)
  ) u_balance (
      .clk       (clk),
      .rst_n     (rst_n),
      .word_valid(ring_we),
      .word      (ring_wdata),
      .window_log(window_log),
      .restart   (window_restart),
      .count_i   (count_i),
      .count_q   (count_q),
      .windows   (windows)
  );

  // Registers
  lfg_sample_regs #(
      .WindowLogW(WindowLogW),
      .CountW    (CountW)
  ) u_regs (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_bus   (reg_bus),
      .window_log(window_log),
      .restart   (window_restart),
      .count_i   (count_i),
      .count_q   (count_q),
      .windows   (windows),
      .band_lost (band_lost)
  );

endmodule
