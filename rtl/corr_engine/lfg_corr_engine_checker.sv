// Bound checker of the correlator engine's burst and event ports
//
// We keep the accepted descriptors that are not yet written back (two at
// most) and work out, from each descriptor alone, whether its burst must dump
// and at which sample. Events are matched to their burst by channel.
module lfg_corr_engine_checker
  import lfg_pkg::*;
  import lfg_corr_pkg::*;
#(
    parameter int unsigned EngineId = 0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    desc_valid,
    input logic                    desc_ready,
    input burst_desc_t             desc,
    input logic                    wb_valid,
    input burst_wb_t               wb,
    input logic                    busy,
    input logic                    evt_valid,
    input evt_t                    evt,
    input logic                    acc_load,
    input logic                    acc_step,
    input logic                    acc_step_last,
    input logic                    run,
    input logic        [FreqW-1:0] run_car_fw,
    input logic        [FreqW-1:0] run_code_fw,
    input logic        [FreqW-1:0] slot_car_fw,
    input logic        [FreqW-1:0] slot_code_fw,
    input logic                    group_valid,
    input logic                    group_first,
    input logic                    group_switched,
    input logic                    group_armed,
    input logic        [      7:0] group_new,
    input logic        [      7:0] group_dump_side,

    // Code word, spacing and replica of the samples of the running burst:
    // lane offsets and group step in stage 1, tap fractions in stage 3,
    // tap chips and replicas in stage 4
    input logic [SamplesPerCycle-1:0][ CodeFracW-1:0]              lane_lo,
    input logic [SamplesPerCycle-1:0][      MulHiW:0]              lane_hi,
    input logic [      CodeFracW-1:0]                              step_lo,
    input logic [         MulHiW-1:0]                              step_hi,
    input logic                                                    tap_valid,
    input logic [SamplesPerCycle-1:0][ CodeFracW-1:0]              tap_code,
    input logic [SamplesPerCycle-1:0][NumOffsets-1:0][PosIntW-1:0] tap_hi,
    input logic [SamplesPerCycle-1:0][NumOffsets-1:0]              tap_carry,
    input logic [SamplesPerCycle-1:0][   NumTaps-1:0]              tap_half,
    input logic [SamplesPerCycle-1:0][   PosIntW-1:0]              chip_prompt,
    input logic [SamplesPerCycle-1:0][NumOffsets-1:0][PosIntW-1:0] chip_tap_hi,
    input logic [SamplesPerCycle-1:0][NumOffsets-1:0]              chip_tap_carry,
    input logic [SamplesPerCycle-1:0][   NumTaps-1:0]              chip_half,
    input logic [SamplesPerCycle-1:0][   NumTaps-1:0]              replica,

    // Samples, wiped parts in stage 5 and group sums in stage 7
    input burst_samples_t                                                 samples,
    input logic                                                           wipe_valid,
    input logic                                                           wipe_first,
    input logic                                                           wipe_two_bit,
    input logic           [SamplesPerCycle-1:0][          1:0][ProdW-1:0] wiped,
    input logic                                                           sum_two_bit,
    input logic           [        NumSums-1:0][     AccW-1:0]            sum_start_acc,
    input logic           [        NumSums-1:0][GroupSumW-1:0]            old_sum,
    input logic           [        NumSums-1:0][GroupSumW-1:0]            new_sum,
    input logic           [        NumSums-1:0]                           overflow
);

  localparam int unsigned Depth = 2;
  localparam int unsigned BurstCycles = GroupsPerBurst;
  localparam int unsigned MaxIdle = 4;
  localparam int unsigned MaxWbAge = 2 * GroupsPerBurst + 32;
  localparam int unsigned AgeW = 9;
  localparam int unsigned RunW = 8;
  localparam int unsigned FracShift = 32;
  localparam int unsigned ProdMaxOneBit = 68;
  localparam int unsigned ProdMaxTwoBit = 204;
  localparam int unsigned GroupSumMaxOneBit = SamplesPerCycle * ProdMaxOneBit;
  localparam int unsigned GroupSumMaxTwoBit = SamplesPerCycle * ProdMaxTwoBit;
  localparam int OneBitBurstReach = SamplesPerBlock * ProdMaxOneBit;
  localparam int TwoBitBurstReach = SamplesPerBlock * ProdMaxTwoBit;
  localparam int AccLimit = (1 << (AccW - 1)) - 1;

  // Sample whose prompt chip reaches the flagged period start while the
  // previous sample's did not, with P(-1) = P(0) - code_fw
  function automatic logic [SampleInBlockW:0] dump_sample(input burst_desc_t d);
    logic [63:0] position;
    logic [63:0] previous;
    dump_sample = (SampleInBlockW + 1)'(SamplesPerBlock);
    if (d.window.wrap) begin
      for (int n = 0; n < SamplesPerBlock; n++) begin
        position = (64'(WindowLead) << FracShift) + 64'(d.st.code_frac)
            + 64'(n) * 64'(d.words.code_fw);
        previous = position - 64'(d.words.code_fw);
        if (((previous >> FracShift) < 64'(d.window.wrap_off))
            && ((position >> FracShift) >= 64'(d.window.wrap_off))) begin
          dump_sample = (SampleInBlockW + 1)'(n);
        end
      end
    end
  endfunction

  // First sample whose prompt reaches a switch at the window offset, at the burst's own code word
  function automatic logic [SampleInBlockW:0] switch_sample(input burst_desc_t d);
    logic [63:0] position;
    switch_sample = (SampleInBlockW + 1)'(SamplesPerBlock);
    for (int n = SamplesPerBlock - 1; n >= 0; n--) begin
      position = (64'(WindowLead) << FracShift) + 64'(d.st.code_frac)
          + 64'(n) * 64'(d.words.code_fw);
      if ((position >> FracShift) >= 64'(d.window.wrap_off)) begin
        switch_sample = (SampleInBlockW + 1)'(n);
      end
    end
  endfunction

  // Chips the prompt moves in the burst, with the second code word from the
  // switch dump on at a chip-rate change
  function automatic logic [WinOffW-1:0] burst_advance(input burst_desc_t d);
    logic [63:0] total;
    logic [SampleInBlockW:0] at;
    at = switch_sample(d);
    if (d.window.switched && (d.sw_rate != RATE_SAME) && !at[SampleInBlockW] && (dump_sample(
            d
        ) == at)) begin
      total = 64'(d.st.code_frac) + 64'(at) * 64'(d.words.code_fw)
          + 64'(SamplesPerBlock - int'(at)) * 64'(d.sw_code_fw);
    end else begin
      total = 64'(d.st.code_frac) + 64'(SamplesPerBlock) * 64'(d.words.code_fw);
    end
    return WinOffW'(total >> FracShift);
  endfunction

  logic accept;
  assign accept = desc_valid && desc_ready;

  // Outstanding bursts
  logic [       Depth-1:0]                     used_q;
  logic [       Depth-1:0]                     started_q;
  logic [       Depth-1:0][         ChanW-1:0] chan_q;
  logic [       Depth-1:0]                     want_dump_q;
  logic [       Depth-1:0][  SampleInBlockW:0] dump_at_q;
  logic [       Depth-1:0]                     want_latch_q;
  logic [       Depth-1:0][SampleInBlockW-1:0] latch_at_q;
  logic [       Depth-1:0]                     seen_dump_q;
  logic [       Depth-1:0]                     seen_latch_q;
  logic [       Depth-1:0]                     switched_q;
  logic [       Depth-1:0][  SampleInBlockW:0] switch_at_q;
  logic [       Depth-1:0]                     rate_q;
  logic [       Depth-1:0][         FreqW-1:0] word_q;
  logic [       Depth-1:0][         FreqW-1:0] sw_word_q;
  logic [       Depth-1:0][      SpacingW-1:0] spacing_q;
  logic [       Depth-1:0][      SpacingW-1:0] sw_spacing_q;
  logic [       Depth-1:0]                     boc_q;
  logic [       Depth-1:0]                     sw_boc_q;
  logic [       Depth-1:0][   WindowChips-1:0] chips_q;
  logic [       Depth-1:0][       WinOffW-1:0] wrap_off_q;
  logic [       Depth-1:0]                     old_next_q;
  logic [       Depth-1:0]                     new_prev_q;
  logic [       Depth-1:0][          AgeW-1:0] age_q;
  logic [       Depth-1:0]                     two_bit_q;
  logic                                        head_q;
  logic                                        tail_q;
  logic [        RunW-1:0]                     busy_run_q;
  logic                                        busy_q;

  logic                                        second;
  logic                                        owned;
  logic                                        owner;
  logic [             1:0]                     unstarted;
  logic [SampleInBlockW:0]                     incoming_dump;

  always_comb begin
    second = !head_q;
    owner  = head_q;
    owned  = 1'b0;
    if (used_q[head_q] && chan_q[head_q] == evt.chan) begin
      owner = head_q;
      owned = 1'b1;
    end else if (used_q[second] && chan_q[second] == evt.chan) begin
      owner = second;
      owned = 1'b1;
    end
    unstarted = 2'(used_q[0] && !started_q[0]) + 2'(used_q[1] && !started_q[1]);
    incoming_dump = dump_sample(desc);
  end

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      used_q <= '0;
      started_q <= '0;
      seen_dump_q <= '0;
      seen_latch_q <= '0;
      head_q <= 1'b0;
      tail_q <= 1'b0;
      busy_run_q <= '0;
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy;
      busy_run_q <= busy ? busy_run_q + RunW'(1) : '0;
      for (int slot = 0; slot < Depth; slot++) begin
        age_q[slot] <= used_q[slot] ? age_q[slot] + AgeW'(1) : '0;
      end
      if (busy && !busy_q) begin
        started_q[(used_q[head_q]&&!started_q[head_q])?head_q : second] <= 1'b1;
      end
      if (evt_valid && owned) begin
        if (evt.kind == EVT_DUMP) begin
          seen_dump_q[owner] <= 1'b1;
        end else begin
          seen_latch_q[owner] <= 1'b1;
        end
      end
      if (wb_valid) begin
        used_q[head_q] <= 1'b0;
        head_q <= !head_q;
      end
      if (accept) begin
        used_q[tail_q] <= 1'b1;
        started_q[tail_q] <= 1'b0;
        chan_q[tail_q] <= desc.chan;
        want_dump_q[tail_q] <= incoming_dump < (SampleInBlockW + 1)'(SamplesPerBlock);
        dump_at_q[tail_q] <= incoming_dump;
        want_latch_q[tail_q] <= desc.latch;
        switched_q[tail_q] <= desc.window.switched;
        switch_at_q[tail_q] <= desc.window.switched ? desc.window.sw_sample :
            (SampleInBlockW + 1)'(SamplesPerBlock);
        rate_q[tail_q] <= desc.window.switched && (desc.sw_rate != RATE_SAME)
            && !desc.window.sw_sample[SampleInBlockW];
        word_q[tail_q] <= desc.words.code_fw;
        sw_word_q[tail_q] <= desc.sw_code_fw;
        spacing_q[tail_q] <= desc.spacing;
        sw_spacing_q[tail_q] <= desc.sw_spacing;
        boc_q[tail_q] <= desc.boc;
        sw_boc_q[tail_q] <= desc.sw_boc;
        chips_q[tail_q] <= desc.window.chips;
        wrap_off_q[tail_q] <= desc.window.wrap_off;
        old_next_q[tail_q] <= desc.window.old_next;
        new_prev_q[tail_q] <= desc.window.new_prev;
        latch_at_q[tail_q] <= desc.latch_off;
        two_bit_q[tail_q] <= desc.two_bit;
        seen_dump_q[tail_q] <= 1'b0;
        seen_latch_q[tail_q] <= 1'b0;
        age_q[tail_q] <= '0;
        tail_q <= !tail_q;
      end
    end
  end

  // Descriptor handshake
  a_desc_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      desc_valid && !desc_ready |=> desc_valid && $stable(
      desc
  ))
  else $error("engine %0d: descriptor dropped or changed before it was taken", EngineId);

  // The ready is a register, so it may still be high in the first cycle of a
  // reset. The initial value is for simulation only.
  logic reset_seen_q = 1'b0;

  // An unknown reset from the synchronizer at start-up is not yet a reset
  always_ff @(posedge clk) reset_seen_q <= (rst_n === 1'b0);

  a_no_accept_in_reset :
  assert property (@(posedge clk) rst_n === 1'b0 && reset_seen_q |-> !desc_ready)
  else $error("engine %0d: desc_ready after the first cycle of a reset", EngineId);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) accept |-> !used_q[tail_q])
  else $error("engine %0d: third descriptor taken", EngineId);

  a_code_word :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) accept |-> desc.words.code_fw <= CodeWordMax)
  else $error("engine %0d: code word above the specification's limit", EngineId);

  a_distinct_chan :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      accept |-> !(used_q[head_q] && chan_q[head_q] == desc.chan)
              && !(used_q[second] && chan_q[second] == desc.chan))
  else $error("engine %0d: channel %0d issued while in flight", EngineId, desc.chan);

  // Bank switch. A switched window has its period start inside, the switch
  // sample the generator found, and the window moved by what the engine moves.
  a_switch_window :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      accept && desc.window.switched |-> desc.window.wrap && (desc.window.wrap_off != '0)
          && (desc.window.sw_sample == switch_sample(
      desc
  )))
  else $error("engine %0d: switched window without its period start or switch sample", EngineId);

  a_window_advance :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      accept |-> desc.window.advance == burst_advance(
      desc
  ))
  else
    $error(
        "engine %0d: window advance %0d differs from the burst's %0d",
        EngineId,
        desc.window.advance,
        burst_advance(
            desc
        )
    );

  a_switch_dump_mark :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      wb_valid |-> wb.sw_dump == (switched_q[head_q] && want_dump_q[head_q]))
  else $error("engine %0d: switch dump mark of channel %0d wrong", EngineId, wb.chan);

  a_switch_dump_event :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      evt_valid && owned && evt.kind == EVT_DUMP |-> evt.p.dump.sw == switched_q[owner])
  else $error("engine %0d: dump switch flag wrong", EngineId);

  // Bank of each sample in the tap stage. The new bank starts at the switch
  // sample and holds to the end of the burst, and when the burst makes the
  // switch dump, exactly the samples after it are summed past the dump.
  logic last_new_q;

  always_ff @(posedge clk) begin
    if (group_valid) begin
      last_new_q <= group_new[7];
    end
  end

  a_bank_split :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      group_valid && group_switched && group_armed |-> group_new == group_dump_side)
  else $error("engine %0d: switch dump mixes samples of the old and new bank", EngineId);

  a_bank_unswitched :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      group_valid && !group_switched |-> group_new == '0)
  else $error("engine %0d: new bank in a burst without a switch", EngineId);

  a_bank_monotonic :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      group_valid |-> ((8'(group_new << 1) & ~group_new) == '0)
          && (group_first || !last_new_q || group_new[0]))
  else $error("engine %0d: a sample returns to the old bank after the switch", EngineId);

  // Write-back, exactly one per descriptor and after its events
  a_wb_owner :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      wb_valid |-> used_q[head_q] && wb.chan == chan_q[head_q])
  else $error("engine %0d: write-back with no matching descriptor", EngineId);

  a_wb_complete :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      wb_valid |-> seen_dump_q[head_q] == want_dump_q[head_q]
              && seen_latch_q[head_q] == want_latch_q[head_q]
              && wb.events == 2'(want_dump_q[head_q]) + 2'(want_latch_q[head_q]))
  else
    $error("engine %0d: write-back of channel %0d before or without its events", EngineId, wb.chan);

  a_wb_after_events :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      wb_valid && evt_valid |-> !(owned && owner == head_q))
  else $error("engine %0d: event in the write-back cycle", EngineId);

  a_wb_latency :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      used_q[head_q] |-> age_q[head_q] <= AgeW'(MaxWbAge))
  else $error("engine %0d: burst not written back in %0d cycles", EngineId, MaxWbAge);

  a_known_control :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(
      {desc_ready, wb_valid, busy, evt_valid}
  ))
  else $error("engine %0d: unknown value on a control port", EngineId);

  a_known_wb :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) wb_valid |-> !$isunknown(wb))
  else $error("engine %0d: unknown write-back field", EngineId);

  a_known_evt :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) evt_valid |-> !$isunknown(evt))
  else $error("engine %0d: unknown event field", EngineId);

  // Events: owned, in burst order, at most one dump and one latch, and in sample order
  a_evt_owner :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) evt_valid |-> owned)
  else $error("engine %0d: event of channel %0d with no burst in flight", EngineId, evt.chan);

  a_evt_later_burst :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      evt_valid && owned && owner == second |-> seen_dump_q[head_q] == want_dump_q[head_q]
                                             && seen_latch_q[head_q] == want_latch_q[head_q])
  else $error("engine %0d: event of the next burst before the current one finished", EngineId);

  a_one_dump :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      evt_valid && owned && evt.kind == EVT_DUMP |-> want_dump_q[owner] && !seen_dump_q[owner])
  else $error("engine %0d: unexpected or second dump", EngineId);

  a_one_latch :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      evt_valid && owned && evt.kind == EVT_LATCH |-> want_latch_q[owner] && !seen_latch_q[owner])
  else $error("engine %0d: unexpected or second latch", EngineId);

  a_dump_before_latch :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      evt_valid && owned && evt.kind == EVT_LATCH && want_dump_q[owner]
          && dump_at_q[owner] <= {1'b0, latch_at_q[owner]} |-> seen_dump_q[owner])
  else $error("engine %0d: latch ahead of a dump at or before its sample", EngineId);

  a_latch_before_dump :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      evt_valid && owned && evt.kind == EVT_DUMP && want_latch_q[owner]
          && {1'b0, latch_at_q[owner]} < dump_at_q[owner] |-> seen_latch_q[owner])
  else $error("engine %0d: dump ahead of an earlier latch", EngineId);

  // Sample width. A one-bit block has no magnitude set, and every wiped part
  // of a group belongs to its burst's width.
  logic accept_magnitudes;
  logic burst_two_bit_q;

  always_comb begin
    accept_magnitudes = 1'b0;
    for (int word = 0; word < WordsPerBlock; word++) begin
      accept_magnitudes |= |samples[word][WordW-1:SignWordW];
    end
  end

  // A wiped part is a x c(r) + b x c(7 - r) for the cosines c of the first
  // quarter, with a and b of +1 or -1, and also of +3 or -3 on two-bit blocks.
  // The parts each width allows are marked by their 9-bit code.
  localparam int unsigned PartCodes = 2 ** ProdW;
  localparam int FirstQuarterCos[8] = '{48, 46, 43, 37, 31, 22, 14, 5};
  localparam int Weights[4] = '{1, -1, 3, -3};

  function automatic logic [PartCodes-1:0] wiped_parts(input logic two_bit);
    logic [PartCodes-1:0] parts;
    logic [    ProdW-1:0] code;
    parts = '0;
    for (int entry = 0; entry < 8; entry++) begin
      for (int first = 0; first < 4; first++) begin
        for (int second = 0; second < 4; second++) begin
          code = ProdW'(Weights[first] * FirstQuarterCos[entry]
              + Weights[second] * FirstQuarterCos[7-entry]);
          if (two_bit || (first < 2 && second < 2)) begin
            parts[code] = 1'b1;
          end
        end
      end
    end
    return parts;
  endfunction

  localparam logic [PartCodes-1:0] PartsOneBit = wiped_parts(1'b0);
  localparam logic [PartCodes-1:0] PartsTwoBit = wiped_parts(1'b1);

  function automatic logic wiped_allowed(input logic [ProdW-1:0] value, input logic two_bit);
    return two_bit ? PartsTwoBit[value] : PartsOneBit[value];
  endfunction

  function automatic logic sum_allowed(input logic [GroupSumW-1:0] value, input logic two_bit);
    int signed_value;
    int limit;
    signed_value = int'($signed(value));
    limit = two_bit ? int'(GroupSumMaxTwoBit) : int'(GroupSumMaxOneBit);
    sum_allowed = (signed_value <= limit) && (signed_value >= -limit);
  endfunction

  logic [SamplesPerCycle-1:0][1:0] wiped_ok;
  logic [        NumSums-1:0]      sums_ok;

  always_comb begin
    for (int lane = 0; lane < SamplesPerCycle; lane++) begin
      for (int part = 0; part < 2; part++) begin
        wiped_ok[lane][part] = wiped_allowed(wiped[lane][part], wipe_two_bit);
      end
    end
    for (int sum = 0; sum < NumSums; sum++) begin
      sums_ok[sum] = sum_allowed(old_sum[sum], sum_two_bit) &&
          sum_allowed(new_sum[sum], sum_two_bit);
    end
  end

  always_ff @(posedge clk) begin
    if (wipe_valid && wipe_first) begin
      burst_two_bit_q <= wipe_two_bit;
    end
  end

  a_one_bit_magnitudes :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      accept && !desc.two_bit |-> !accept_magnitudes)
  else $error("engine %0d: magnitude bits set in a one-bit block", EngineId);

  a_two_bit_burst :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      wipe_valid && !wipe_first |-> wipe_two_bit == burst_two_bit_q)
  else $error("engine %0d: sample width changed inside a burst", EngineId);

  a_wiped_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) wipe_valid |-> &wiped_ok)
  else $error("engine %0d: wiped sample outside the table for its width", EngineId);

  a_group_sum_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) acc_step |-> &sums_ok)
  else $error("engine %0d: group sum beyond eight products of its width", EngineId);

  // A period of either width can reach the limits, but only over many
  // bursts. A sum saturates in a burst only when it started the burst within
  // 512 times the largest wiped part of the burst's width of the limit, since
  // the sums after a dump restart from one group sum.
  logic [NumSums-1:0] start_near_limit;

  always_comb begin
    int reach;
    reach = sum_two_bit ? TwoBitBurstReach : OneBitBurstReach;
    for (int sum = 0; sum < NumSums; sum++) begin
      start_near_limit[sum] = (int'($signed(sum_start_acc[sum])) > AccLimit - reach) ||
          (int'($signed(sum_start_acc[sum])) < reach - AccLimit - 1);
    end
  end

  a_saturate_near_limit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      acc_step && (overflow != '0) |-> (overflow & ~start_near_limit) == '0)
  else $error("engine %0d: accumulator limit reached from a start far from it", EngineId);

  a_dump_two_bit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      evt_valid && owned && evt.kind == EVT_DUMP |-> evt.p.dump.two_bit == two_bit_q[owner])
  else $error("engine %0d: dump width differs from its descriptor's", EngineId);

  // Busy: 64 cycles per burst, and a waiting burst starts within four idle cycles
  a_busy_run :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) busy_run_q <= RunW'(BurstCycles))
  else $error("engine %0d: busy for more than %0d cycles", EngineId, BurstCycles);

  a_busy_whole :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !busy && busy_q |-> busy_run_q == RunW'(BurstCycles))
  else $error("engine %0d: busy run shorter than a burst", EngineId);

  a_idle_gap :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      !busy && busy_q && unstarted != 2'd0 |-> ##[1:MaxIdle] busy)
  else $error("engine %0d: more than %0d idle cycles with a burst waiting", EngineId, MaxIdle);

  // The accumulators load a burst's start sums while its first group is one
  // stage ahead, which is safe only behind the last group of the burst before
  a_acc_load_clear :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) acc_load && acc_step |-> acc_step_last)
  else $error("engine %0d: start sums loaded under a running burst", EngineId);

  // The group adds use copies of the running slot's words made at its start
  a_run_words :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      run |-> run_car_fw == slot_car_fw && run_code_fw == slot_code_fw)
  else $error("engine %0d: burst word copies differ from the running slot", EngineId);

  // Configuration of every sample. We follow the running burst from its
  // first group through the stages, and work out from its descriptor the
  // code word, spacing, BOC flag and boundary chips of each sample's bank.
  localparam int unsigned Lanes = SamplesPerCycle;
  localparam int unsigned PosW = PosIntW + CodeFracW;
  localparam int unsigned MultipleW = MulHiW + CodeFracW;
  localparam int unsigned ViewStages = 4;
  localparam int unsigned TapStage = 3;
  localparam int unsigned ChipStage = 4;

  logic [ViewStages:1]             view_valid;
  logic [ViewStages:1]             view_entry;
  logic [ViewStages:1][GroupW-1:0] view_group;
  logic [ViewStages:2]             view_valid_q;
  logic [ViewStages:2]             view_entry_q;
  logic [ViewStages:2][GroupW-1:0] view_group_q;
  logic                            run_entry_q;
  logic [  GroupW-1:0]             run_group_q;

  always_comb begin
    view_valid[1] = busy;
    view_entry[1] = busy_q ? run_entry_q : ((used_q[head_q] && !started_q[head_q]) ? head_q : second);
    view_group[1] = busy_q ? run_group_q : '0;
    for (int stage = 2; stage <= ViewStages; stage++) begin
      view_valid[stage] = view_valid_q[stage];
      view_entry[stage] = view_entry_q[stage];
      view_group[stage] = view_group_q[stage];
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      view_valid_q <= '0;
    end else begin
      view_valid_q <= view_valid[ViewStages-1:1];
    end
    view_entry_q <= view_entry[ViewStages-1:1];
    view_group_q <= view_group[ViewStages-1:1];
    run_entry_q  <= view_entry[1];
    run_group_q  <= view_group[1] + GroupW'(1);
  end

  function automatic logic sample_new(input logic entry, input logic [GroupW-1:0] group,
                                      input logic [LaneW-1:0] lane);
    return switched_q[entry] && ({1'b0, group, lane} >= switch_at_q[entry]);
  endfunction

  // Lane offsets and group step: the step from sample m to m + 1 is the
  // second code word once m has reached the switch sample of a burst that
  // makes the switch dump of a chip-rate change
  logic [Lanes:0][MultipleW:0] offset_expect;
  logic                        rate_run;

  always_comb begin
    logic [MultipleW:0] total;
    rate_run = rate_q[view_entry[1]] && want_dump_q[view_entry[1]];
    total = '0;
    offset_expect[0] = '0;
    for (int lane = 1; lane <= Lanes; lane++) begin
      total += (MultipleW + 1)'(
          (rate_run && ({1'b0, view_group[1], LaneW'(lane - 1)} >= switch_at_q[view_entry[1]])) ?
          sw_word_q[view_entry[1]] : word_q[view_entry[1]]);
      offset_expect[lane] = total;
    end
  end

  logic [Lanes-1:0][MultipleW:0] lane_offset;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_offset[lane] = {lane_hi[lane], lane_lo[lane]};
    end
  end

  a_sample_code_word :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      view_valid[1] |-> (lane_offset == offset_expect[Lanes-1:0])
          && ({step_hi, step_lo} == MultipleW'(offset_expect[Lanes])))
  else
    $error(
        "engine %0d: a sample of group %0d steps at the other bank's code word",
        EngineId,
        $sampled(
            view_group[1]
        )
    );

  // Tap offsets k x d x 2^16 for k = +2, +1, -1, -2, with d the spacing of
  // the sample's bank, added to its code fraction
  logic [Lanes-1:0][NumOffsets-1:0][PosW-1:0] tap_offset;
  logic [Lanes-1:0][NumOffsets-1:0][CodeFracW:0] tap_sum;
  logic [Lanes-1:0] tap_ok;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic signed [PosW-1:0] unit;
      logic [SpacingW-1:0] spacing;
      spacing = sample_new(view_entry[TapStage], view_group[TapStage], LaneW'(lane)) ?
          sw_spacing_q[view_entry[TapStage]] : spacing_q[view_entry[TapStage]];
      unit = $signed(PosW'({spacing, 16'b0}));
      tap_offset[lane][OffVeryEarly] = unit + unit;
      tap_offset[lane][OffEarly] = unit;
      tap_offset[lane][OffLate] = -unit;
      tap_offset[lane][OffVeryLate] = -(unit + unit);
      tap_ok[lane] = tap_half[lane][TAP_P] == tap_code[lane][CodeFracW-1];
      for (int off = 0; off < NumOffsets; off++) begin
        tap_sum[lane][off] = {1'b0, tap_code[lane]} + {1'b0, tap_offset[lane][off][CodeFracW-1:0]};
        tap_ok[lane] &= (tap_hi[lane][off] == tap_offset[lane][off][PosW-1:CodeFracW])
            && (tap_carry[lane][off] == tap_sum[lane][off][CodeFracW])
            && (tap_half[lane][(off < int'(TAP_P)) ? off : off + 1]
                == tap_sum[lane][off][CodeFracW-1]);
      end
    end
  end

  a_sample_spacing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) tap_valid |-> tap_ok == '1)
  else
    $error(
        "engine %0d: a tap of group %0d takes the other bank's spacing",
        EngineId,
        $sampled(
            view_group[TapStage]
        )
    );

  // Chip of each tap from the window, the boundary chips at the switch and
  // the BOC flag of the sample's bank
  logic [Lanes-1:0][NumTaps-1:0] replica_expect;

  always_comb begin
    logic entry;
    entry = view_entry[ChipStage];
    for (int lane = 0; lane < Lanes; lane++) begin
      logic is_new;
      is_new = sample_new(entry, view_group[ChipStage], LaneW'(lane));
      for (int tap = 0; tap < NumTaps; tap++) begin
        logic [PosIntW-1:0] index;
        logic chip;
        index = chip_prompt[lane];
        if (tap != int'(TAP_P)) begin
          index += chip_tap_hi[lane][(tap < int'(TAP_P)) ? tap : tap - 1]
              + PosIntW'(chip_tap_carry[lane][(tap < int'(TAP_P)) ? tap : tap - 1]);
        end
        chip = (index < PosIntW'(WindowChips)) ? chips_q[entry][index] : 1'b0;
        if (switched_q[entry] && !is_new && (tap < int'(TAP_P)) && (index == wrap_off_q[entry])) begin
          chip = old_next_q[entry];
        end
        if (switched_q[entry] && is_new && (tap > int'(TAP_P))
            && (index == wrap_off_q[entry] - 1'b1)) begin
          chip = new_prev_q[entry];
        end
        replica_expect[lane][tap] = chip
            ^ ((is_new ? sw_boc_q[entry] : boc_q[entry]) & chip_half[lane][tap]);
      end
    end
  end

  a_sample_replica :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      group_valid |-> replica == replica_expect)
  else
    $error(
        "engine %0d: a replica chip of group %0d takes the other bank's BOC flag or chip",
        EngineId,
        $sampled(
            view_group[ChipStage]
        )
    );

  a_sample_view :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      view_valid[TapStage] == tap_valid && view_valid[ChipStage] == group_valid)
  else $error("engine %0d: groups in the stages differ from the running burst's", EngineId);

  // Cover points
  c_period_end_mid_group :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      group_valid && (group_dump_side != '0) && !group_dump_side[0]);
  c_switch_mid_group :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      group_valid && group_switched && (group_new != '0) && !group_new[0]);
  c_rate_switch_mid_group :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      view_valid[1] && rate_run && (view_group[1] == switch_at_q[view_entry[1]][SampleInBlockW-1:LaneW])
          && (switch_at_q[view_entry[1]][LaneW-1:0] != '0)
          && (word_q[view_entry[1]] != sw_word_q[view_entry[1]]));
  c_spacing_boc_switch_mid_group :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      group_valid && group_switched && (group_new != '0) && !group_new[0]
          && (spacing_q[view_entry[ChipStage]] != sw_spacing_q[view_entry[ChipStage]])
          && (boc_q[view_entry[ChipStage]] != sw_boc_q[view_entry[ChipStage]]));
  c_wiped_largest :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      wipe_valid && (wiped[0][0] == ProdW'(ProdMaxTwoBit)));
  c_saturate_high :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      acc_step && overflow[0] && !old_sum[0][GroupSumW-1]);
  c_saturate_low :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      acc_step && overflow[0] && old_sum[0][GroupSumW-1]);

endmodule
