// Assertions on the gain loop of one band: ring writer inputs, stamps, the
// send register, the integrator and the output port
module lfg_sample_gain_checker
  import lfg_pkg::*;
  import lfg_sample_gain_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic smp_clk,
    input logic smp_rst_n,

    // Ring writer and stamps
    input logic              word_valid,
    input logic [ TickW-1:0] word_tick,
    input logic              time_lost,
    input logic              blk_done,
    input logic [BlockW-1:0] blk_num,
    input logic              stamp_ok,
    input logic [BlockW-1:0] stamp_blk,
    input logic              pending,
    input logic [BlockW-1:0] stamp,
    input logic              stamped_take,

    // Register bus and sticky bits
    input logic       reg_req,
    input logic       reg_ack,
    input logic [2:0] sticky,
    input logic [2:0] sticky_set,

    // Loop
    input logic               end_in_auto,
    input logic               end_with_over,
    input logic [UpdateW-1:0] low_limit,
    input logic [UpdateW-1:0] high_limit,
    input logic [ IntegW-1:0] integ,
    input logic [  GainW-1:0] gain_word,

    // Send register and crossing
    input logic send_valid,
    input logic send_ready,
    input logic send,
    input logic smp_up,
    input logic cross_busy,

    // Sample domain
    input logic [TickW-1:0] smp_tick,
    input logic             rx_valid,
    input logic [TickW-1:0] rx_tick,
    input logic             late,
    input logic             take_now,
    input logic             waiting,
    input logic [TickW-1:0] wait_edge,
    input logic [GainW-1:0] gain
);

  localparam int unsigned SampleInWordW = $clog2(SamplesPerWord);
  localparam logic [WordInBlockW-1:0] LastWord = WordInBlockW'(WordsPerBlock - 1);

  // Checks start after a whole reset cycle. The initial values are for
  // simulation only.
  logic core_seen_q = 1'b0;
  logic smp_seen_q = 1'b0;
  logic core_on;
  logic smp_on;

  always_ff @(posedge clk) begin
    if (rst_n === 1'b0) begin
      core_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge smp_clk) begin
    if (smp_rst_n === 1'b0) begin
      smp_seen_q <= 1'b1;
    end
  end

  assign core_on = core_seen_q && rst_n === 1'b1;
  assign smp_on  = smp_seen_q && smp_rst_n === 1'b1;

  // Ring writer
  logic last_word;
  logic lost_since_q;

  assign last_word = word_valid && word_tick[SampleInWordW+:WordInBlockW] == LastWord;

  logic unused_tick;
  assign unused_tick = ^word_tick[SampleInWordW-1:0];

  a_word_spacing :
  assert property (@(posedge clk) disable iff (!core_on) word_valid |=> !word_valid [* 3]);

  a_block_after_last_word :
  assert property (@(posedge clk) disable iff (!core_on) last_word |=> blk_done);

  a_block_only_after_last_word :
  assert property (@(posedge clk) disable iff (!core_on) blk_done |-> $past(last_word));

  a_block_number :
  assert property (@(posedge clk) disable iff (!core_on) last_word |=> blk_num == $past(
      word_tick[TickW-1:SampleInBlockW]
  ));

  a_lost_alone :
  assert property (@(posedge clk) disable iff (!core_on) time_lost |-> !word_valid && !blk_done);

  // Stamps. A pending write always belongs to the block after the one that
  // completes next.
  a_stamp_next_block :
  assert property (@(posedge clk) disable iff (!core_on)
                   blk_done && pending |-> stamp == blk_num + 1'b1);

  a_stamp_of_take :
  assert property (@(posedge clk) disable iff (!core_on)
                   blk_done && stamped_take |-> stamp_blk == blk_num + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n || time_lost) begin
      lost_since_q <= 1'b1;
    end else if (blk_done) begin
      lost_since_q <= 1'b0;
    end
  end

  a_no_stamp_after_lost :
  assert property (@(posedge clk) disable iff (!core_on) lost_since_q |-> !stamped_take);

  a_stamp_ok_after_lost :
  assert property (@(posedge clk) disable iff (!core_on) time_lost |-> !stamp_ok);

  // Register bus
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!core_on) reg_ack |=> !reg_ack);

  a_ack_with_req :
  assert property (@(posedge clk) disable iff (!core_on) reg_ack |-> reg_req);

  a_no_ack_in_reset :
  assert property (@(posedge clk) core_seen_q && rst_n === 1'b0 |-> !reg_ack);

  // A hardware set wins over a clearing write in the same cycle
  for (genvar index = 0; index < 3; index++) begin : g_sticky
    a_sticky_set_wins :
    assert property (@(posedge clk) disable iff (!core_on) sticky_set[index] |=> sticky[index]);
  end

  c_hand_over_at_window_end :
  cover property (@(posedge clk) disable iff (!core_on) end_with_over);

  // Integrator. A window end that meets a hand-over is left out, because the
  // new configuration may set the integrator from its manual word.
  a_integ_in_limits :
  assert property (@(posedge clk) disable iff (!core_on) end_in_auto |=> {2'b0, integ} >= $past(
      low_limit
  ) && {2'b0, integ} <= $past(
      high_limit
  ));

  a_word_of_integ :
  assert property (@(posedge clk) disable iff (!core_on) gain_word == integ[IntegW-1-:GainW]);

  // Send register and crossing. One word is in the crossing at a time.
  a_send_waits :
  assert property (@(posedge clk) disable iff (!core_on)
                   send_valid && !send_ready && smp_up |=> send_valid);

  a_send_dropped_when_down :
  assert property (@(posedge clk) disable iff (!core_on) !smp_up |=> !send_valid);

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!core_on) send_valid && send_ready |-> !cross_busy);

  c_word_replaced :
  cover property (@(posedge clk) disable iff (!core_on) send_valid && !send_ready && send);

  // Output port. It changes only on reset, at the edge before its word's
  // apply tick, or on the edge after a late arrival.
  logic [TickW-1:0] arrival_tick_q;
  logic             arrival_late_q;

  always_ff @(posedge smp_clk) begin
    if (rx_valid) begin
      arrival_tick_q <= rx_tick;
      arrival_late_q <= late;
    end
  end

  a_port_reset :
  assert property (@(posedge smp_clk) smp_seen_q && smp_rst_n === 1'b0 |=> gain == GainReset);

  a_port_changes_at_tick :
  assert property (@(posedge smp_clk) disable iff (!smp_on) gain != $past(
      gain
  ) && $past(
      smp_rst_n
  ) |-> $past(
      rx_valid && take_now
  ) || $past(
      waiting && smp_tick == wait_edge
  ));

  a_port_on_time :
  assert property (@(posedge smp_clk) disable iff (!smp_on) gain != $past(
      gain
  ) && $past(
      smp_rst_n
  ) && !arrival_late_q |-> smp_tick == arrival_tick_q - 1'b1);

  a_late_only_when_passed :
  assert property (@(posedge smp_clk) disable iff (!smp_on) rx_valid && late |-> !tick_before(
      smp_tick, rx_tick - 1'b1
  ));

  c_late :
  cover property (@(posedge smp_clk) disable iff (!smp_on) rx_valid && late);

  // Loop and register cover points. These read the loop and the register
  // block by name, from the instance this checker is bound into.
  logic       window_end;
  logic [2:0] take_history_q;
  logic       write_in_last_word;

  assign window_end = u_loop.op3_valid_q && u_loop.op3_end_q;

  always_ff @(posedge clk) begin
    take_history_q <= {take_history_q[1:0], stamped_take};
  end

  // The count takes a word three cycles after its write. A write taken
  // between the write of a window's last word and its take counts as written
  // in that word.
  assign write_in_last_word = u_loop.window_end && (stamped_take || |take_history_q);

  c_window_end_manual :
  cover property (@(posedge clk) disable iff (!core_on)
                  window_end && u_loop.force_q.mode == MODE_MANUAL);

  c_window_end_auto :
  cover property (@(posedge clk) disable iff (!core_on)
                  window_end && u_loop.force_q.mode == MODE_AUTO);

  c_window_end_frozen :
  cover property (@(posedge clk) disable iff (!core_on)
                  window_end && u_loop.force_q.mode == MODE_FROZEN);

  c_word_at_minimum :
  cover property (@(posedge clk) disable iff (!core_on) sticky_set[1]);

  c_word_at_maximum :
  cover property (@(posedge clk) disable iff (!core_on) sticky_set[2]);

  c_write_in_window_last_word :
  cover property (@(posedge clk) disable iff (!core_on) write_in_last_word);

  c_manual_write_when_frozen :
  cover property (@(posedge clk) disable iff (!core_on)
                  u_regs.take_manual && u_loop.force_q.mode == MODE_FROZEN);

endmodule
