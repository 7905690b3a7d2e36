// Sample input: packing in the sample clock, the FIFO crossing and the two rings
//
// The sample domain packs 64 samples per band into a word tagged with the tick
// of its first sample and pushes it into the band's asynchronous FIFO. The core
// side writes both bands' words as a pair into the rings and checks the tags.
// Each band's width mode clears the magnitude half on the way into its ring,
// and the gain blocks see the words as captured.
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
    input logic l1_i_mag,
    input logic l1_q_mag,
    input logic l5_i_mag,
    input logic l5_q_mag,

    lfg_ring_rd_if.ring    rd0,
    lfg_ring_rd_if.ring    rd1,
    lfg_ring_status_if.src status,
    lfg_reg_if.unit        reg_bus,

    output logic [      4:0] err_set,
    output logic [TickW-1:0] smp_tick,
    output logic [      7:0] l1_gain,
    output logic [      7:0] l5_gain,

    // Sign halves of the word pair written in the cycle before, valid with
    // word_done
    output logic                               tap_valid,
    output logic [NumBands-1:0][SignWordW-1:0] tap_words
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
  logic [  NumBands-1:0][      WordW-1:0] ring_words;
  logic [  NumBands-1:0][      WordW-1:0] ring_wdata;
  logic [     TickW-1:0]                  ring_tick;
  logic                                   ring_restart;
  logic                                   time_lost;
  logic                                   blk_done;
  logic [    BlockW-1:0]                  blk_num;
  logic                                   blk_seen_q;
  logic [    BlockW-1:0]                  stamp_blk_q;
  logic                                   stamp_ok;

  logic [  NumBands-1:0]                  width_write;
  logic                                   width_value;
  logic [  NumBands-1:0]                  width_refused;
  logic [  NumBands-1:0]                  width_written;
  logic [  NumBands-1:0]                  width_two_bit;
  logic [  NumBands-1:0]                  width_pending;
  logic [  NumBands-1:0]                  width_spacing;
  logic [  NumBands-1:0][     BlockW-1:0] width_stamp;
  logic [  NumBands-1:0]                  limit_set;
  logic [  NumBands-1:0][            7:0] gain;
  logic [  NumBands-1:0]                  band_lost;

  logic [WindowLogW-1:0]                  window_log;
  logic                                   window_restart;
  logic [  NumBands-1:0][     CountW-1:0] count_i;
  logic [  NumBands-1:0][     CountW-1:0] count_q;
  logic [    CountW-1:0]                  windows;

  lfg_reg_if gain_reg0 ();
  lfg_reg_if gain_reg1 ();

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
      .mag_i    ({l5_i_mag, l1_i_mag}),
      .mag_q    ({l5_q_mag, l1_q_mag}),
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
      .clk         (clk),
      .rst_n       (rst_n),
      .head_valid  (head_valid),
      .head_pop    (head_pop),
      .head_data   (head_data),
      .ring_we     (ring_we),
      .ring_addr   (ring_addr),
      .ring_wdata  (ring_words),
      .ring_tick   (ring_tick),
      .ring_restart(ring_restart),
      .time_valid  (status.time_valid),
      .word_done   (status.word_done),
      .blk_done    (blk_done),
      .blk_num     (blk_num),
      .blk_slot    (status.blk_slot),
      .wr_tick     (status.wr_tick),
      .time_lost   (time_lost),
      .band_lost   (band_lost)
  );

  assign status.time_lost = time_lost;
  assign status.band_lost = band_lost;
  assign status.blk_done  = blk_done;
  assign status.blk_num   = blk_num;
  assign err_set          = {limit_set, band_lost, time_lost};

  // Write stamps
  // A register write gets B_eff, the last completed block plus 2, where a
  // block completing in the write's own cycle does not count yet.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blk_seen_q  <= 1'b0;
      stamp_blk_q <= '0;
    end else begin
      if (time_lost) begin
        blk_seen_q <= 1'b0;
      end else if (blk_done) begin
        blk_seen_q <= 1'b1;
      end
      if (blk_done) begin
        stamp_blk_q <= blk_num + BlockW'(2);
      end
    end
  end

  assign stamp_ok = blk_seen_q && !time_lost;

  // Width modes
  for (genvar band = 0; band < NumBands; band++) begin : g_width
    lfg_sample_width u_width (
        .clk      (clk),
        .rst_n    (rst_n),
        .blk_done (blk_done),
        .fill_num (ring_tick[TickW-1:SampleInBlockW]),
        .time_lost(time_lost),
        .stamp_ok (stamp_ok),
        .stamp_blk(stamp_blk_q),
        .write    (width_write[band]),
        .value    (width_value),
        .refused  (width_refused[band]),
        .written  (width_written[band]),
        .two_bit  (width_two_bit[band]),
        .pending  (width_pending[band]),
        .spacing  (width_spacing[band]),
        .stamp    (width_stamp[band])
    );

    // Magnitudes of a one-bit band are written as zeros
    assign ring_wdata[band] = {
      width_two_bit[band] ? ring_words[band][WordW-1:SignWordW] : '0,
      ring_words[band][SignWordW-1:0]
    };
  end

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
      for (int band = 0; band < NumBands; band++) begin
        tap_words[band] <= ring_words[band][SignWordW-1:0];
      end
    end
  end

  // Rings, read by the engines through two ports
  lfg_sample_ring u_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_en     (ring_we),
      .wr_addr   (ring_addr),
      .wr_data   (ring_wdata),
      .wr_two_bit(width_two_bit),
      .rd0       (rd0),
      .rd1       (rd1)
  );

  // Sign balance
  lfg_sample_balance #(
      .WindowLogW(WindowLogW),
      .CountW    (CountW)
  ) u_balance (
      .clk       (clk),
      .rst_n     (rst_n),
      .word_valid(ring_we),
      .word      (ring_words),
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
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_bus      (reg_bus),
      .window_log   (window_log),
      .restart      (window_restart),
      .count_i      (count_i),
      .count_q      (count_q),
      .windows      (windows),
      .band_lost    (band_lost),
      .width_write  (width_write),
      .width_value  (width_value),
      .width_refused(width_refused),
      .width_written(width_written),
      .width_two_bit(width_two_bit),
      .width_pending(width_pending),
      .width_spacing(width_spacing),
      .width_stamp  (width_stamp),
      .gain0_bus    (gain_reg0),
      .gain1_bus    (gain_reg1)
  );

  // Gain control
  lfg_sample_gain u_gain0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .smp_clk   (smp_clk),
      .smp_rst_n (smp_rst_sync_n),
      .smp_tick  (smp_tick),
      .word_valid(ring_we),
      .word      (ring_words[0]),
      .word_tick (ring_tick),
      .restart   (ring_restart),
      .time_lost (time_lost),
      .blk_done  (blk_done),
      .blk_num   (blk_num),
      .stamp_ok  (stamp_ok),
      .stamp_blk (stamp_blk_q),
      .reg_bus   (gain_reg0),
      .limit_set (limit_set[0]),
      .gain      (gain[0])
  );

  lfg_sample_gain u_gain1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .smp_clk   (smp_clk),
      .smp_rst_n (smp_rst_sync_n),
      .smp_tick  (smp_tick),
      .word_valid(ring_we),
      .word      (ring_words[1]),
      .word_tick (ring_tick),
      .restart   (ring_restart),
      .time_lost (time_lost),
      .blk_done  (blk_done),
      .blk_num   (blk_num),
      .stamp_ok  (stamp_ok),
      .stamp_blk (stamp_blk_q),
      .reg_bus   (gain_reg1),
      .limit_set (limit_set[1]),
      .gain      (gain[1])
  );

  assign l1_gain = gain[0];
  assign l5_gain = gain[1];

endmodule
