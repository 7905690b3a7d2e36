// Assertions on the loop processor: FIFO space, scoreboard order, retirement and bounds
module lfg_loop_proc_checker
  import lfg_pkg::*;
  import lfg_loop_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          push0,
    input logic                          push1,
    input logic        [            3:0] count0,
    input logic        [            3:0] count1,
    input logic                          issue_valid,
    input loop_kind_e                    issue_kind,
    input logic        [      ChanW-1:0] issue_chan,
    input logic        [NumChannels-1:0] busy,
    input logic                          retire_valid,
    input logic        [      ChanW-1:0] retire_chan,
    input logic                          upd_valid,
    input logic        [      ChanW-1:0] upd_chan,
    input logic        [      FreqW-1:0] upd_code_fw,
    input logic                          park_push,
    input logic                          park_pop,
    input logic                          latch_valid,
    input logic                          front_dump,
    input logic                          complete,
    input logic        [     AngleW-1:0] cordic_phase_x,
    input logic        [     AngleW-1:0] cordic_phase_y,
    input logic        [     AngleW-1:0] cordic_freq_x,
    input logic        [     AngleW-1:0] cordic_freq_y,
    input logic        [NumChannels-1:0] queued,
    input logic                          guard_valid,
    input logic        [      ChanW-1:0] guard_chan,
    input logic                          image_req,
    input logic        [      ChanW-1:0] image_chan,
    input logic                          image_valid,
    input logic                          init_req,
    input logic        [      ChanW-1:0] init_chan,
    input logic                          init_full,
    input logic                          init_ack,
    input loop_image_t                   init_image,
    input loop_words_t                   init_words,
    input logic                          forced,
    input logic                          dump_retire,
    input logic                          integ_req,
    input logic        [      ChanW-1:0] integ_chan,
    input logic                          integ_ack,

    // Loop state of the event at the back stages, and as its retire writes it
    input logic                 back_dump,
    input logic                 back_boundary,
    input logic                 back_complete,
    input logic                 back_two_bit,
    input logic [ LenCodeW-1:0] back_len_code,
    input logic                 back_wid,
    input logic [ LenCodeW-1:0] back_ilen,
    input logic                 back_cn0_wait,
    input logic [     Cn0W-1:0] back_cn0,
    input logic                 back_present,
    input logic [WinCountW-1:0] back_n,
    input logic                 retire_wid,
    input logic [ LenCodeW-1:0] retire_ilen,
    input logic                 retire_cn0_wait,
    input logic [     Cn0W-1:0] retire_cn0,
    input logic                 retire_present,
    input logic [WinCountW-1:0] retire_n,
    input logic [      S2W-1:0] retire_s2,

    // Cover points only: the issuing event's bank and the configuration RAM writes
    input logic                                 issue_bank,
    input logic                                 cfg_a_wr_en,
    input logic   [$clog2(2 * NumChannels)-1:0] cfg_a_wr_addr,
    input cfg_a_t                               cfg_a_wr_data,
    input logic                                 cfg_b_wr_en,
    input logic   [$clog2(2 * NumChannels)-1:0] cfg_b_wr_addr,
    input cfg_b_t                               cfg_b_wr_data
);

  localparam int CordicLimit = 2 ** 29;
  localparam int unsigned IntegAckLimit = 1024;

  function automatic logic in_cordic_range(input logic [AngleW-1:0] value);
    return ($signed(value) <= CordicLimit) && ($signed(value) >= -CordicLimit);
  endfunction

  // The event FIFOs never refuse an event, and at the engines' event rate
  // neither holds more than four
  localparam int unsigned FifoBound = 4;

  a_fifo0_space :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) push0 |-> count0 < EvtFifoDepth);
  a_fifo1_space :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) push1 |-> count1 < EvtFifoDepth);
  a_fifo0_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) count0 <= FifoBound);
  a_fifo1_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) count1 <= FifoBound);

  // An event issues only when its channel has nothing in the pipeline
  a_scoreboard :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      issue_valid |-> (32'(issue_chan) < NumChannels) && !busy[ChanIdxW'(issue_chan)]);

  // Every dump and latch retires exactly once, a fixed time after it issued
  a_retire_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      issue_valid && (issue_kind inside {LOOP_DUMP, LOOP_LATCH}) |-> ##StageRetire retire_valid
      && (retire_chan == $past(
      issue_chan, StageRetire
  )));

  a_retire_issued :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) retire_valid |-> $past(
      issue_valid, StageRetire
  ) && ($past(
      issue_kind, StageRetire
  ) inside {LOOP_DUMP, LOOP_LATCH}));

  // A loop update belongs to the event retiring with it
  a_upd_with_retire :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      upd_valid |-> retire_valid && (retire_chan == upd_chan) && !latch_valid);

  // Code word clamp
  a_code_word_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) upd_valid |-> upd_code_fw <= CodeWordMax);

  // Every CORDIC input of a complete integration is within 2^29. The front
  // computes its flags in every cycle, also from an empty slot and a stale
  // state read, so a complete counts only with a dump at the front's output.
  logic dump_complete;

  assign dump_complete = front_dump && complete;

  a_cordic_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) dump_complete |-> in_cordic_range(
      cordic_phase_x
  ) && in_cordic_range(
      cordic_phase_y
  ) && in_cordic_range(
      cordic_freq_x
  ) && in_cordic_range(
      cordic_freq_y
  ));

  // An integration holds at most 20 dumps of 24 bits in either sample width
  localparam int CoherentLimit = 20 * 2 ** (AccW - 1);

  a_coherent_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) dump_complete |-> ($signed(
      cordic_phase_x
  ) <= CoherentLimit) && ($signed(
      cordic_phase_x
  ) >= -CoherentLimit) && ($signed(
      cordic_phase_y
  ) <= CoherentLimit) && ($signed(
      cordic_phase_y
  ) >= -CoherentLimit));

  // A guard pulse comes exactly GuardLead cycles before its dump retires
  a_guard_lead :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      guard_valid |-> ##GuardLead (retire_valid && retire_chan == $past(
      guard_chan, GuardLead
  ) && upd_valid));

  a_guard_lead_min :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) GuardLead >= 2);

  // The image of a channel is read only while it is parked, and once per request
  a_image_parked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      image_req |-> !queued[ChanIdxW'(image_chan)]);

  a_image_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      image_req && !image_valid |=> image_req && $stable(
      image_chan
  ));

  a_image_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) image_valid |=> !image_valid);

  a_image_answers :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) image_valid |-> image_req && $past(
      issue_valid && issue_kind == LOOP_IMAGE && issue_chan == image_chan, StageRetire
  ));

  // A full init issues only for a parked channel, and its inputs hold until the ack
  a_init_parked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      init_req && init_full |-> !queued[ChanIdxW'(init_chan)]);

  a_init_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      init_req && !init_ack |=> init_req && $stable(
      init_chan
  ) && $stable(
      init_full
  ) && $stable(
      init_words
  ) && (!init_full || $stable(
      init_image
  )));

  // A switch dump that changes the chip rate always issues an update
  a_rate_update :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) dump_retire && forced |-> upd_valid);

  // The integration query answers within a few cycles
  a_integ_ack :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      integ_req |-> ##[0:IntegAckLimit] integ_ack);

  a_integ_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) integ_ack |-> integ_req);

  // Width of each dump and the C/N0 restart. The back stages run without a
  // stall, so an event retires exactly BackLatency cycles after it left them.
  logic back_switch;
  logic back_length;
  logic back_waiting;

  assign back_switch  = back_dump && (back_two_bit != back_wid);
  assign back_length  = back_dump && (back_len_code != back_ilen);
  assign back_waiting = back_dump && (back_switch || back_cn0_wait);

  a_width_follows :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) dump_retire |-> retire_wid == $past(
      back_two_bit, BackLatency
  ));

  a_cn0_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) dump_retire && $past(
      back_waiting, BackLatency
  ) |-> (retire_cn0 == $past(
      back_cn0, BackLatency
  )) && (retire_present == $past(
      back_present, BackLatency
  )));

  a_cn0_skipped :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) dump_retire && $past(
      back_waiting, BackLatency
  ) |-> retire_n == $past(
      (back_switch || back_length) ? '0 : back_n, BackLatency
  ));

  a_width_restart :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) dump_retire && $past(
      back_switch && !back_boundary, BackLatency
  ) |-> retire_cn0_wait && (retire_n == '0) && (retire_s2 == '0));

  a_wait_cleared :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) dump_retire && $past(
      back_dump && back_boundary, BackLatency
  ) |-> !retire_cn0_wait);

  a_wait_kept :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) dump_retire && $past(
      back_waiting && !back_boundary, BackLatency
  ) |-> retire_cn0_wait);

  // Integration length of each dump and the window it empties. At most the
  // dump's own power can enter the emptied window.
  a_length_follows :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) dump_retire |-> retire_ilen == $past(
      back_len_code, BackLatency
  ));

  a_length_restart :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) dump_retire && $past(
      back_length, BackLatency
  ) |-> retire_n <= WinCountW'(1));

  c_length_restart_open_window :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) back_length && (back_n != '0));

  c_width_to_two_bit :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) back_switch && back_two_bit);
  c_width_to_one_bit :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) back_switch && !back_two_bit);
  c_cn0_step_skipped :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) back_waiting && back_complete);
  c_width_switch_on_boundary :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) back_switch && back_boundary);

  // Parked latches never overrun their buffer
  int unsigned parked;

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      parked <= 0;
    end else begin
      parked <= parked + 32'(park_push) - 32'(park_pop);
    end
  end

  a_park_space :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) park_push |-> parked < LatchBufDepth);

  a_park_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) park_pop |-> parked > 0 || park_push);

  // Cover points. We keep a copy of both configuration banks from the RAM
  // writes, and note the entry each dump used. The first dump of a channel in
  // the other bank compares its entry with the one noted, because the
  // copy-forward has already overwritten the old bank by then. Entries never
  // written read as the reset values, and a start or restore (an init)
  // begins the channel afresh. An entry's address is {bank, channel}, so bank 1
  // of channel c sits at 2^ChanIdxW + c and not at NumChannels + c.
  localparam int unsigned Entries = 2 << ChanIdxW;

  cfg_a_t [    Entries-1:0] model_a;
  cfg_b_t [    Entries-1:0] model_b;
  cfg_a_t [NumChannels-1:0] used_a_q;
  cfg_b_t [NumChannels-1:0] used_b_q;
  logic   [NumChannels-1:0] dumped_q;
  logic   [NumChannels-1:0] dump_bank_q;
  cfg_a_t                   new_a;
  cfg_b_t                   new_b;
  logic                     issue_dump;
  logic                     bank_change;
  logic                     bandwidth_change;
  logic                     order_change;
  logic                     integ_change;
  logic                     comp_change;

  always_comb begin
    logic [ChanIdxW-1:0] chan;
    chan = ChanIdxW'(issue_chan);
    new_a = model_a[{issue_bank, chan}];
    new_b = model_b[{issue_bank, chan}];
    issue_dump = issue_valid && (issue_kind == LOOP_DUMP) && (32'(issue_chan) < NumChannels);
    bank_change = issue_dump && dumped_q[chan] && (dump_bank_q[chan] != issue_bank);
    bandwidth_change = bank_change && (used_b_q[chan].gain != new_b.gain);
    order_change = bank_change && (used_a_q[chan].loop.order != new_a.loop.order);
    integ_change = bank_change && (used_a_q[chan].loop.int_len != new_a.loop.int_len);
    comp_change = bank_change && (used_a_q[chan].loop.comp != new_a.loop.comp);
  end

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      for (int entry = 0; entry < Entries; entry++) begin
        model_a[entry] <= CfgAReset;
        model_b[entry] <= CfgBReset;
      end
      dumped_q <= '0;
    end else begin
      if (cfg_a_wr_en) model_a[cfg_a_wr_addr] <= cfg_a_wr_data;
      if (cfg_b_wr_en) model_b[cfg_b_wr_addr] <= cfg_b_wr_data;
      if (issue_valid && (32'(issue_chan) < NumChannels) && (issue_kind == LOOP_INIT)) begin
        dumped_q[ChanIdxW'(issue_chan)] <= 1'b0;
      end
      if (issue_dump) begin
        dumped_q[ChanIdxW'(issue_chan)]    <= 1'b1;
        dump_bank_q[ChanIdxW'(issue_chan)] <= issue_bank;
        used_a_q[ChanIdxW'(issue_chan)]    <= new_a;
        used_b_q[ChanIdxW'(issue_chan)]    <= new_b;
      end
    end
  end

  c_change_bandwidth :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) bandwidth_change);
  c_change_order_1 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) order_change && new_a.loop.order == 2'd1);
  c_change_order_2 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) order_change && new_a.loop.order == 2'd2);
  c_change_order_3 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) order_change && new_a.loop.order == 2'd3);
  c_change_integ_1ms :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) integ_change && new_a.loop.int_len == 3'd0);
  c_change_integ_2ms :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) integ_change && new_a.loop.int_len == 3'd1);
  c_change_integ_4ms :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) integ_change && new_a.loop.int_len == 3'd2);
  c_change_integ_5ms :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) integ_change && new_a.loop.int_len == 3'd3);
  c_change_integ_10ms :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) integ_change && new_a.loop.int_len == 3'd4);
  c_change_integ_20ms :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) integ_change && new_a.loop.int_len == 3'd5);
  c_change_component :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) comp_change);
  c_change_several_loop :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) 32'($countones(
      {bandwidth_change, order_change, integ_change, comp_change}
  )) >= 2);

endmodule
