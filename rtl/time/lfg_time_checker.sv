// Assertions on the time unit's register port, crossings and PPS output
module lfg_time_checker
  import lfg_pkg::*;
  import lfg_time_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic smp_clk,
    input logic smp_rst_n,

    // Core side
    input logic       reg_req,
    input logic       reg_ack,
    input logic       time_lost,
    input logic       out_en,
    input logic       match,
    input logic       cancel_pend,
    input logic       sched_src_valid,
    input logic       sched_src_ready,
    input sched_msg_t sched_src,
    input logic       report_dst_valid,

    // Sample side
    input logic                   core_up,
    input logic       [TickW-1:0] tick,
    input logic                   sched_dst_valid,
    input sched_msg_t             sched_dst,
    input logic                   report_src_valid,
    input logic                   report_src_ready,
    input logic                   arm_valid,
    input logic       [TickW-1:0] arm_target,
    input logic                   wait_valid,
    input logic                   fire,
    input logic                   pps_out
);

  // Checks start once reset has been seen on two edges in a row, since a
  // reset synchronizer can show a released reset for a cycle after power-up
  logic core_reset_held = 1'b0;
  logic core_reset_seen = 1'b0;
  logic core_on;
  logic smp_reset_held = 1'b0;
  logic smp_reset_seen = 1'b0;
  logic smp_on;

  always_ff @(posedge clk) begin
    core_reset_held <= rst_n === 1'b0;
    if (core_reset_held && rst_n === 1'b0) begin
      core_reset_seen <= 1'b1;
    end
  end

  assign core_on = rst_n === 1'b1 && core_reset_seen;

  always_ff @(posedge smp_clk) begin
    smp_reset_held <= smp_rst_n === 1'b0;
    if (smp_reset_held && smp_rst_n === 1'b0) begin
      smp_reset_seen <= 1'b1;
    end
  end

  assign smp_on = smp_rst_n === 1'b1 && smp_reset_seen;

  // Register port
  a_no_ack_in_reset :
  assert property (@(posedge clk) disable iff (!core_reset_seen) rst_n === 1'b0 |-> !reg_ack);

  a_ack_answers_req :
  assert property (@(posedge clk) disable iff (!core_on) reg_ack |-> reg_req);

  a_ack_is_pulse :
  assert property (@(posedge clk) disable iff (!core_on) reg_ack |=> !reg_ack);

  // Schedule
  a_match_needs_enable :
  assert property (@(posedge clk) disable iff (!core_on) match |-> out_en);

  a_time_lost_disables :
  assert property (@(posedge clk) disable iff (!core_on) time_lost |=> !out_en && cancel_pend);

  a_sched_held :
  assert property (@(posedge clk) disable iff (!core_on)
                   sched_src_valid && !sched_src_ready |=> sched_src_valid);

  a_sched_known :
  assert property (@(posedge clk) disable iff (!core_on) sched_src_valid |-> !$isunknown(
      sched_src
  ));

  a_report_known :
  assert property (@(posedge clk) disable iff (!core_on) !$isunknown(report_dst_valid));

  // Sample side
  a_report_held :
  assert property (@(posedge smp_clk) disable iff (!smp_on)
                   report_src_valid && !report_src_ready |=> report_src_valid);

  a_wait_behind_arm :
  assert property (@(posedge smp_clk) disable iff (!smp_on) wait_valid |-> arm_valid);

  a_cancel_clears :
  assert property (@(posedge smp_clk) disable iff (!smp_on)
                   sched_dst_valid && sched_dst.cancel |=> !arm_valid && !wait_valid);

  a_core_down_clears :
  assert property (@(posedge smp_clk) disable iff (!smp_on)
                   core_up === 1'b0 |=> !arm_valid && !wait_valid);

  a_fire_on_target :
  assert property (@(posedge smp_clk) disable iff (!smp_on) fire |=> pps_out && tick == $past(
      arm_target
  ));

  a_rise_only_on_fire :
  assert property (@(posedge smp_clk) disable iff (!smp_on) $rose(pps_out) |-> $past(fire));

  a_out_low_in_reset :
  assert property (@(posedge smp_clk) disable iff (!smp_reset_seen)
                   smp_rst_n === 1'b0 |=> !pps_out);

  a_out_known :
  assert property (@(posedge smp_clk) disable iff (!smp_on) !$isunknown(pps_out));

endmodule
