// Gain control of one band: the loop in the core domain, the crossing and the
// output register in the sample domain
//
// Each word the loop decides goes with its apply tick through a handshake
// crossing into the sample domain, which puts it on the port at that tick.
// Late reports come back through a second crossing. Both sides also see the
// other one's reset, so a word is never left waiting across a reset.
module lfg_sample_gain
  import lfg_pkg::*;
  import lfg_sample_gain_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             smp_clk,
    input logic             smp_rst_n,
    input logic [TickW-1:0] smp_tick,

    // Ring writer
    input logic              word_valid,
    input logic [ WordW-1:0] word,
    input logic [ TickW-1:0] word_tick,
    input logic              restart,
    input logic              time_lost,
    input logic              blk_done,
    input logic [BlockW-1:0] blk_num,
    input logic              stamp_ok,
    input logic [BlockW-1:0] stamp_blk,

    lfg_reg_if.unit reg_bus,

    output logic             limit_set,
    output logic [GainW-1:0] gain
);

  localparam int unsigned SendW = GainW + TickW;

  logic                          core_up_q;
  logic                          smp_up_q;
  logic                          core_up_at_smp;
  logic                          smp_up_at_core;

  gain_cfg_t                     written;
  logic                          stage_valid;
  gain_cfg_t                     stage_cfg;
  logic                          lost_apply;
  logic                          stage_waiting;
  logic       [       GainW-1:0] gain_word;
  gain_mode_e                    mode_in_force;
  logic       [WindowCountW-1:0] last_count;
  logic       [  WindowSeqW-1:0] windows_done;
  logic       [       TickW-1:0] apply_tick;
  logic                          min_set;
  logic                          max_set;

  logic                          send_valid;
  logic                          send_ready;
  logic       [       GainW-1:0] send_word;
  logic       [       TickW-1:0] send_tick;
  logic                          rx_valid;
  logic       [       SendW-1:0] rx_data;
  logic                          late_valid;
  logic                          late_ready;
  logic                          late_at_core;
  logic                          unused_late_data;
  logic                          unused_blk;

  // Each side's reset as the other sees it
  always_ff @(posedge clk) begin
    core_up_q <= rst_n;
  end

  always_ff @(posedge smp_clk) begin
    smp_up_q <= smp_rst_n;
  end

  lfg_sync2 u_core_up_sync (
      .clk(smp_clk),
      .d  (core_up_q),
      .q  (core_up_at_smp)
  );

  lfg_sync2 u_smp_up_sync (
      .clk(clk),
      .d  (smp_up_q),
      .q  (smp_up_at_core)
  );

  // Core domain
  lfg_sample_gain_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_bus      (reg_bus),
      .stamp_ok     (stamp_ok),
      .stamp_blk    (stamp_blk),
      .blk_done     (blk_done),
      .time_lost    (time_lost),
      .written      (written),
      .stage_valid  (stage_valid),
      .stage_cfg    (stage_cfg),
      .lost_apply   (lost_apply),
      .stage_waiting(stage_waiting),
      .gain_word    (gain_word),
      .mode_in_force(mode_in_force),
      .last_count   (last_count),
      .windows_done (windows_done),
      .apply_tick   (apply_tick),
      .late_set     (late_at_core),
      .min_set      (min_set),
      .max_set      (max_set)
  );

  lfg_sample_gain_loop u_loop (
      .clk          (clk),
      .rst_n        (rst_n),
      .word_valid   (word_valid),
      .mag_bits     (word[WordW-1:SignWordW]),
      .word_tick    (word_tick),
      .restart      (restart),
      .time_lost    (time_lost),
      .written      (written),
      .stage_valid  (stage_valid),
      .stage_cfg    (stage_cfg),
      .lost_apply   (lost_apply),
      .stage_waiting(stage_waiting),
      .smp_up       (smp_up_at_core),
      .send_valid   (send_valid),
      .send_ready   (send_ready),
      .send_word    (send_word),
      .send_tick    (send_tick),
      .gain_word    (gain_word),
      .mode_in_force(mode_in_force),
      .last_count   (last_count),
      .windows_done (windows_done),
      .apply_tick   (apply_tick),
      .min_set      (min_set),
      .max_set      (max_set)
  );

  assign limit_set  = min_set || max_set;

  // The signs and the block number are not needed here. The block number is
  // checked against the stamp in the checker.
  assign unused_blk = ^{word[SignWordW-1:0], blk_num};

  // Crossings
  lfg_hs_sync #(
      .WIDTH(SendW)
  ) u_word_cross (
      .src_clk  (clk),
      .src_rst_n(rst_n),
      .src_valid(send_valid),
      .src_ready(send_ready),
      .src_data ({send_word, send_tick}),
      .dst_clk  (smp_clk),
      .dst_rst_n(smp_rst_n),
      .dst_valid(rx_valid),
      .dst_data (rx_data)
  );

  lfg_hs_sync #(
      .WIDTH(1)
  ) u_late_cross (
      .src_clk  (smp_clk),
      .src_rst_n(smp_rst_n),
      .src_valid(late_valid),
      .src_ready(late_ready),
      .src_data (1'b1),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_valid(late_at_core),
      .dst_data (unused_late_data)
  );

  // Sample domain
  lfg_sample_gain_out u_out (
      .smp_clk   (smp_clk),
      .smp_rst_n (smp_rst_n),
      .smp_tick  (smp_tick),
      .core_up   (core_up_at_smp),
      .rx_valid  (rx_valid),
      .rx_word   (rx_data[SendW-1-:GainW]),
      .rx_tick   (rx_data[TickW-1:0]),
      .late_valid(late_valid),
      .late_ready(late_ready),
      .gain      (gain)
  );

endmodule
