// Sample-domain PPS logic: input timestamp, output comparator and pulse
//
// A rising edge of the synchronized PPS input stamps the tick of the edge that
// first sampled it high. Targets from the core load into the comparator, and
// the output rises on the edge at which the tick counter reaches the target.
// Stamps and events go back to the core in one report word.
module lfg_time_pps
  import lfg_pkg::*;
  import lfg_time_pkg::*;
(
    input logic smp_clk,
    input logic smp_rst_n,

    input  logic             core_up,
    input  logic [TickW-1:0] tick,
    input  logic             pps_in,
    output logic             pps_out,

    // Schedule from the core
    input logic       sched_valid,
    input sched_msg_t sched,

    // Report to the core
    output logic        report_valid,
    input  logic        report_ready,
    output report_msg_t report,

    output logic armed,
    output logic waiting
);

  logic              pps_level;
  logic              pps_prev_q;
  logic              stamp_pend_q;
  logic [ TickW-1:0] stamp_q;
  logic              fired_pend_q;
  logic              passed_pend_q;
  logic              full_pend_q;

  logic              arm_valid_q;
  logic [ TickW-1:0] arm_target_q;
  logic [WidthW-1:0] arm_width_q;
  logic              wait_valid_q;
  logic [ TickW-1:0] wait_target_q;
  logic [WidthW-1:0] wait_width_q;
  logic              pulse_q;
  logic [WidthW-1:0] count_q;

  logic              edge_seen;
  logic              sent;
  logic              drop_all;
  logic              new_target;
  logic [ TickW-1:0] distance;
  logic              fire;
  logic              passed;
  logic              arm_free;
  logic              full;

  // Input edge
  lfg_sync2 u_pps_sync (
      .clk(smp_clk),
      .d  (pps_in),
      .q  (pps_level)
  );

  assign edge_seen  = pps_level && !pps_prev_q;

  // Comparator. A target loads into a second register while an armed pulse is
  // still waiting. One already passed when it arrives, or one that finds both
  // registers full, is reported late instead.
  assign drop_all   = !core_up || (sched_valid && sched.cancel);
  assign new_target = sched_valid && !sched.cancel;
  assign distance   = arm_target_q - tick;
  assign fire       = arm_valid_q && !drop_all && (distance == TickW'(1));
  assign passed     = arm_valid_q && !drop_all && (distance == '0 || distance[TickW-1]);
  assign arm_free   = !arm_valid_q || fire || passed;
  assign full       = new_target && !drop_all && !arm_free && wait_valid_q;

  always_ff @(posedge smp_clk) begin
    if (!smp_rst_n) begin
      arm_valid_q  <= 1'b0;
      wait_valid_q <= 1'b0;
    end else if (drop_all) begin
      arm_valid_q  <= 1'b0;
      wait_valid_q <= 1'b0;
    end else if (arm_free) begin
      if (wait_valid_q) begin
        arm_valid_q  <= 1'b1;
        wait_valid_q <= new_target;
      end else begin
        arm_valid_q <= new_target;
      end
    end else if (new_target && !wait_valid_q) begin
      wait_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge smp_clk) begin
    if (arm_free && wait_valid_q) begin
      arm_target_q <= wait_target_q;
      arm_width_q  <= wait_width_q;
    end else if (arm_free && new_target) begin
      arm_target_q <= sched.target;
      arm_width_q  <= sched.width;
    end
    if (new_target && (arm_free == wait_valid_q)) begin
      wait_target_q <= sched.target;
      wait_width_q  <= sched.width;
    end
  end

  // Output pulse
  always_ff @(posedge smp_clk) begin
    if (!smp_rst_n) begin
      pulse_q <= 1'b0;
      count_q <= '0;
    end else if (fire) begin
      pulse_q <= 1'b1;
      count_q <= arm_width_q - 1'b1;
    end else if (pulse_q) begin
      if (count_q == '0) begin
        pulse_q <= 1'b0;
      end else begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Report to the core
  assign report_valid = stamp_pend_q || fired_pend_q || passed_pend_q || full_pend_q;
  assign sent = report_valid && report_ready;

  assign report = '{
          stamp_valid: stamp_pend_q,
          fired: fired_pend_q,
          late_passed: passed_pend_q,
          late_full: full_pend_q,
          stamp: stamp_q
      };

  // An edge while a stamp waits to cross is not stamped
  always_ff @(posedge smp_clk) begin
    if (!smp_rst_n) begin
      pps_prev_q    <= 1'b1;
      stamp_pend_q  <= 1'b0;
      fired_pend_q  <= 1'b0;
      passed_pend_q <= 1'b0;
      full_pend_q   <= 1'b0;
    end else begin
      pps_prev_q <= pps_level;
      if (!core_up) begin
        stamp_pend_q  <= 1'b0;
        fired_pend_q  <= 1'b0;
        passed_pend_q <= 1'b0;
        full_pend_q   <= 1'b0;
      end else begin
        stamp_pend_q  <= (stamp_pend_q && !sent) || edge_seen;
        fired_pend_q  <= (fired_pend_q && !sent) || fire;
        passed_pend_q <= (passed_pend_q && !sent) || passed;
        full_pend_q   <= (full_pend_q && !sent) || full;
      end
    end
  end

  // The stamp is reset so that a report without one carries known bits
  always_ff @(posedge smp_clk) begin
    if (!smp_rst_n) begin
      stamp_q <= '0;
    end else if (edge_seen && (!stamp_pend_q || sent)) begin
      stamp_q <= tick - StampLag;
    end
  end

  assign pps_out = pulse_q;
  assign armed   = arm_valid_q;
  assign waiting = wait_valid_q;

endmodule
