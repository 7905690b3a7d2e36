// Time unit: PPS input timestamp and PPS output schedule
//
// The sample domain stamps each rising edge of the PPS input with the tick and
// drives the PPS output when the tick counter reaches a target. The core domain
// turns every top-of-second epoch into a target one period ahead.
module lfg_time
  import lfg_pkg::*;
  import lfg_time_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic smp_clk,
    input logic smp_rst_n,

    input  logic [TickW-1:0] smp_tick,
    input  logic             pps_in,
    output logic             pps_out,

    lfg_ring_status_if.dst status,

    input logic              epoch_fix_valid,
    input logic [EpochW-1:0] epoch_fix_index,
    input logic [ TickW-1:0] epoch_fix_tick,

    lfg_reg_if.unit reg_bus,

    output logic [31:0] time_irq_set
);

  localparam int unsigned SchedW = $bits(sched_msg_t);
  localparam int unsigned ReportW = $bits(report_msg_t);

  logic                      smp_rst_sync_n;
  logic                      core_up_q;
  logic                      smp_up_q;
  logic                      core_up_at_smp;
  logic                      smp_up_at_core;
  logic                      armed_smp;
  logic                      waiting_smp;
  logic                      armed_at_core;
  logic                      waiting_at_core;

  logic                      out_en;
  logic        [OffsetW-1:0] offset;
  logic        [ WidthW-1:0] width;
  logic        [ EpochW-1:0] pps_index;
  logic                      disable_pulse;
  logic                      match;
  logic                      target_valid;
  logic        [  TickW-1:0] target;
  logic                      queued;
  logic                      late_full;

  logic                      sched_src_valid;
  logic                      sched_src_ready;
  sched_msg_t                sched_src;
  logic                      sched_dst_valid;
  sched_msg_t                sched_dst;
  logic                      report_src_valid;
  logic                      report_src_ready;
  report_msg_t               report_src;
  logic                      report_dst_valid;
  report_msg_t               report_dst;

  // Resets and the other side's state
  lfg_rst_sync u_smp_rst (
      .clk      (smp_clk),
      .raw_rst_n(smp_rst_n),
      .rst_n    (smp_rst_sync_n)
  );

  always_ff @(posedge clk) begin
    core_up_q <= rst_n;
  end

  always_ff @(posedge smp_clk) begin
    smp_up_q <= smp_rst_sync_n;
  end

  lfg_sync2 u_core_up_sync (
      .clk(smp_clk),
      .d  (core_up_q),
      .q  (core_up_at_smp)
  );

  lfg_sync2 #(
      .WIDTH(3)
  ) u_smp_state_sync (
      .clk(clk),
      .d  ({smp_up_q, armed_smp, waiting_smp}),
      .q  ({smp_up_at_core, armed_at_core, waiting_at_core})
  );

  // Registers
  lfg_time_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_bus      (reg_bus),
      .out_en       (out_en),
      .offset       (offset),
      .width        (width),
      .pps_index    (pps_index),
      .disable_pulse(disable_pulse),
      .time_lost    (status.time_lost),
      .match        (match),
      .target_valid (target_valid),
      .target       (target),
      .queued       (queued),
      .late_full    (late_full),
      .armed        (armed_at_core),
      .waiting      (waiting_at_core),
      .report_valid (report_dst_valid),
      .report       (report_dst),
      .time_irq_set (time_irq_set)
  );

  // Schedule
  lfg_time_sched u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .out_en       (out_en),
      .offset       (offset),
      .width        (width),
      .pps_index    (pps_index),
      .disable_pulse(disable_pulse),
      .time_lost    (status.time_lost),
      .smp_up       (smp_up_at_core),
      .fix_valid    (epoch_fix_valid),
      .fix_index    (epoch_fix_index),
      .fix_tick     (epoch_fix_tick),
      .sched_valid  (sched_src_valid),
      .sched_ready  (sched_src_ready),
      .sched        (sched_src),
      .match        (match),
      .target_valid (target_valid),
      .target       (target),
      .queued       (queued),
      .late_full    (late_full)
  );

  // Crossings. One handshake carries targets and cancels to the sample domain,
  // and another carries stamps and output events back to the registers.
  lfg_hs_sync #(
      .WIDTH(SchedW)
  ) u_sched_cross (
      .src_clk  (clk),
      .src_rst_n(rst_n),
      .src_valid(sched_src_valid),
      .src_ready(sched_src_ready),
      .src_data (sched_src),
      .dst_clk  (smp_clk),
      .dst_rst_n(smp_rst_sync_n),
      .dst_valid(sched_dst_valid),
      .dst_data (sched_dst)
  );

  lfg_hs_sync #(
      .WIDTH(ReportW)
  ) u_report_cross (
      .src_clk  (smp_clk),
      .src_rst_n(smp_rst_sync_n),
      .src_valid(report_src_valid),
      .src_ready(report_src_ready),
      .src_data (report_src),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_valid(report_dst_valid),
      .dst_data (report_dst)
  );

  // Sample domain
  lfg_time_pps u_pps (
      .smp_clk     (smp_clk),
      .smp_rst_n   (smp_rst_sync_n),
      .core_up     (core_up_at_smp),
      .tick        (smp_tick),
      .pps_in      (pps_in),
      .pps_out     (pps_out),
      .sched_valid (sched_dst_valid),
      .sched       (sched_dst),
      .report_valid(report_src_valid),
      .report_ready(report_src_ready),
      .report      (report_src),
      .armed       (armed_smp),
      .waiting     (waiting_smp)
  );

endmodule
