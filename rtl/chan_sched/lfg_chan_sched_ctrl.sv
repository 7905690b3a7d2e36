// Per-channel control fields of the scheduler
//
// Every small per-channel field lives here in flops: state, lag, hold, the
// in-flight flags, the signed event count and the sticky causes. Stamps,
// halts, starts, releases, commit acceptance and holds, bank flips and epoch
// membership are decided here too, since they all act on the same fields.
module lfg_chan_sched_ctrl
  import lfg_pkg::*;
  import lfg_chan_sched_pkg::*;
#(
    parameter int unsigned Channels = NumChannels
) (
    input logic clk,
    input logic rst_n,

    // Ring writer
    input  logic                 blk_done,
    input  logic [   BlockW-1:0] blk_num,
    input  logic [RingSlotW-1:0] blk_slot,
    input  logic                 time_lost,
    input  logic [ NumBands-1:0] band_lost,
    output logic [   BlockW-1:0] blk_last,
    output logic [RingSlotW-1:0] slot_last,

    // Active configuration
    input logic [Channels-1:0] engine_sel,
    input logic [Channels-1:0] band_sel,

    // Picks and issues
    input  logic [NumEngines-1:0]               pick_valid,
    input  logic [NumEngines-1:0][   ChanW-1:0] pick_chan,
    output logic [NumEngines-1:0]               issue,
    output logic [NumEngines-1:0][   LagSW-1:0] issue_lag,
    output logic [NumEngines-1:0][Channels-1:0] ready,

    // Write-back and retire
    input logic [NumEngines-1:0]              wb_valid,
    input logic [NumEngines-1:0][  ChanW-1:0] wb_chan,
    input logic [NumEngines-1:0][EventsW-1:0] wb_events,
    input logic [NumEngines-1:0]              wb_land,
    input logic [NumEngines-1:0][  ChanW-1:0] wb_land_chan,
    input logic                               retire_valid,
    input logic [     ChanW-1:0]              retire_chan,

    // Stamps
    input  logic                     stamp_req,
    input  stamp_kind_e              stamp_kind,
    input  logic        [ ChanW-1:0] stamp_chan,
    output logic                     stamp_ack,
    output logic                     stamp_err,
    output logic        [BlockW-1:0] stamp_block,

    // Sequencer context access
    input  logic [Channels-1:0] ctx_lock,
    output logic [Channels-1:0] parked,
    input  logic                start_valid,
    input  logic [   ChanW-1:0] start_chan,
    input  logic                release_valid,
    input  logic [   ChanW-1:0] release_chan,

    // Commits from the registers
    input  logic             commit_req,
    input  logic [ChanW-1:0] commit_chan,
    input  logic             commit_guarded,
    input  logic             commit_band_ok,
    output logic             commit_ack,
    output logic             commit_err,

    // Reconfiguration
    input  logic [  Channels-1:0]                   refuse_commit,
    input  logic [  Channels-1:0]                   refuse_restore,
    input  logic                                    slot_free,
    input  logic [  Channels-1:0]                   armed,
    input  logic [  Channels-1:0]                   switched,
    output logic                                    accept_valid,
    output logic [     ChanW-1:0]                   accept_chan,
    output logic                                    accept_guarded,
    output logic [    BlockW-1:0]                   accept_block,
    output logic [  Channels-1:0]                   commit_parked,
    input  logic                                    arm_valid,
    input  logic [     ChanW-1:0]                   arm_chan,
    input  logic [NumEngines-1:0]                   complete_valid,
    input  logic [NumEngines-1:0][       ChanW-1:0] complete_chan,
    output logic [  Channels-1:0]                   complete,
    input  logic                                    rb_hold_valid,
    input  logic [     ChanW-1:0]                   rb_hold_chan,
    output logic                                    rb_block_valid,
    output logic [     ChanW-1:0]                   rb_block_chan,
    output logic [    BlockW-1:0]                   rb_block,
    input  logic                                    rb_release_valid,
    input  logic [     ChanW-1:0]                   rb_release_chan,
    output logic [  Channels-1:0]                   halt_out,
    output logic [  Channels-1:0][             2:0] halt_cause,
    output logic [  Channels-1:0]                   halt_keep,
    output logic [  Channels-1:0]                   halt_end,
    input  logic [  Channels-1:0][CommitCauses-1:0] commit_cause_set,

    // Software and loop processor
    input logic              stop_valid,
    input logic [ ChanW-1:0] stop_chan,
    input logic              lock_lost_valid,
    input logic [ ChanW-1:0] lock_lost_chan,
    input logic              cause_clear_valid,
    input logic [ ChanW-1:0] cause_clear_chan,
    input logic [CauseW-1:0] cause_clear_bits,

    // Views for registers and checks
    output logic [  Channels-1:0][          2:0] state,
    output logic [  Channels-1:0][    LagSW-1:0] lag,
    output logic [  Channels-1:0][   CauseW-1:0] causes,
    output logic [  Channels-1:0]                active,
    output logic [NumEngines-1:0][ Channels-1:0] inflight,
    output logic [  Channels-1:0][EvtCountW-1:0] evt_count,
    output logic                                 overrun_any,

    // Measurement unit, interrupts and banks
    output logic [Channels-1:0] member,
    output logic                halt_valid,
    output logic [   ChanW-1:0] halt_chan,
    output logic [Channels-1:0] irq_set,
    output logic                flip_valid,
    output logic [   ChanW-1:0] flip_chan,
    output logic                flip_copy
);

  localparam int unsigned AddrW = (Channels > 1) ? $clog2(Channels) : 1;
  localparam logic [LagSW-1:0] LagOverrunS = LagSW'(LagOverrun);
  localparam logic [LagSW-1:0] LagMinusOne = '1;

  // Channel fields
  logic [             Channels-1:0][          2:0] state_q;
  logic [             Channels-1:0]                armed_q;
  logic [             Channels-1:0][    LagSW-1:0] lag_q;
  logic [             Channels-1:0]                hold_q;
  logic [             Channels-1:0]                rb_hold_q;
  logic [             Channels-1:0]                flip_pend_q;
  logic [             Channels-1:0]                flip_copy_q;
  logic [             Channels-1:0]                complete_q;
  logic [             Channels-1:0][          1:0] hold_kind_q;
  logic [             Channels-1:0][HoldDistW-1:0] dist_q;
  logic [           NumEngines-1:0][ Channels-1:0] inflight_q;
  logic [             Channels-1:0][EvtCountW-1:0] evc_q;
  logic [             Channels-1:0][   CauseW-1:0] causes_q;
  logic [             Channels-1:0]                active_q;
  logic [             Channels-1:0]                halt_pend_q;
  logic [             Channels-1:0]                member_q;
  logic [             Channels-1:0]                irq_q;
  logic [           NumEngines-1:0][ Channels-1:0] ready_q;
  logic [             Channels-1:0]                switch_flight_q;
  logic [             Channels-1:0]                kept_q;

  // Ring position
  logic                                            blk_seen_q;
  logic [               BlockW-1:0]                blk_last_q;
  logic [               BlockW-1:0]                beff_q;
  logic [            RingSlotW-1:0]                slot_last_q;

  // Per-channel events of this cycle
  logic [           NumEngines-1:0][ Channels-1:0] ready_live;
  logic [           NumEngines-1:0][ Channels-1:0] pick_hit;
  logic [           NumEngines-1:0][ Channels-1:0] issue_hit;
  logic [           NumEngines-1:0][ Channels-1:0] land_hit;
  logic [             Channels-1:0]                issue_any;
  logic [             Channels-1:0]                picked_now;
  logic [             Channels-1:0]                counting;
  logic [             Channels-1:0]                lag_inc;
  logic [             Channels-1:0][    LagSW-1:0] lag_up;
  logic [             Channels-1:0][    LagSW-1:0] lag_down;
  logic [             Channels-1:0][    LagSW-1:0] lag_step;
  logic [             Channels-1:0][EvtCountW-1:0] evc_next;
  logic [             Channels-1:0]                overrun;
  logic [             Channels-1:0]                halt;
  logic [             Channels-1:0][   CauseW-1:0] cause_set;
  logic [             Channels-1:0]                abandon;
  logic [             Channels-1:0]                start_hit;
  logic [             Channels-1:0]                complete_hit;
  logic [             Channels-1:0]                complete_seen;
  logic [             Channels-1:0]                wb_hit;
  logic [             Channels-1:0]                keep;
  logic [             Channels-1:0]                kept_due;
  logic [             Channels-1:0]                kept_end;
  logic [             Channels-1:0]                flip_hit;
  logic [             Channels-1:0]                arm_hit;
  logic [             Channels-1:0]                rb_hold_hit;
  logic [             Channels-1:0]                rb_release_hit;
  logic [             Channels-1:0]                commit_hit;
  logic [             Channels-1:0][          2:0] halt_code;

  // Stamp decision
  logic                                            stamp_ack_q;
  logic                                            stamp_err_q;
  logic [               BlockW-1:0]                stamp_block_q;
  logic                                            stamp_clash;
  logic                                            stamp_take;
  logic                                            stamp_bad;
  logic                                            stamp_ok;
  logic                                            stamp_in_range;
  logic [                AddrW-1:0]                stamp_index;

  // Commit decision
  logic                                            commit_ack_q;
  logic                                            commit_err_q;
  logic                                            commit_clash;
  logic                                            commit_take;
  logic                                            commit_bad;
  logic                                            commit_ok;
  logic                                            accept_valid_q;
  logic [                ChanW-1:0]                accept_chan_q;
  logic                                            accept_guarded_q;
  logic [               BlockW-1:0]                accept_block_q;

  // Block after the deciding dump of a rollback
  logic                                            rb1_q;
  logic [                ChanW-1:0]                rb1_chan_q;
  logic [                LagSW-2:0]                rb1_lag_q;
  logic [               BlockW-1:0]                rb1_last_q;
  logic [       SampleInBlockW+1:0]                rb1_low;
  logic                                            rb2_q;
  logic [                ChanW-1:0]                rb2_chan_q;
  logic [       SampleInBlockW+1:0]                rb2_low_q;
  logic [BlockW-SampleInBlockW-1:0]                rb2_last_q;
  logic [               BlockW-1:0]                rb_block_q;
  logic                                            rb_block_valid_q;
  logic [                ChanW-1:0]                rb_block_chan_q;

  // Halt report
  logic                                            halt_valid_q;
  logic [                ChanW-1:0]                halt_chan_q;
  logic [                ChanW-1:0]                halt_first;
  logic [             Channels-1:0]                halt_pending;
  logic                                            flip_valid_q;
  logic [                ChanW-1:0]                flip_chan_q;
  logic                                            flip_copy_out_q;
  logic [             Channels-1:0]                flip_pending;
  logic [                ChanW-1:0]                flip_first;
  logic [             ChanSpan-1:0]                flip_copy_pad;
  logic                                            overrun_any_q;

  function automatic logic [ChanW-1:0] lowest(input logic [Channels-1:0] vector);
    return lowest_set(ChanSpan'(vector));
  endfunction

  function automatic logic lag_positive(input logic [LagSW-1:0] value);
    return !value[LagSW-1] && (value != '0);
  endfunction

  // Selects by channel number that stay inside their arrays
  function automatic logic bit_at(input logic [Channels-1:0] vector, input logic [ChanW-1:0] chan);
    logic value;
    value = 1'b0;
    for (int index = 0; index < Channels; index++) begin
      if (chan == ChanW'(index)) begin
        value = vector[index];
      end
    end
    return value;
  endfunction

  function automatic logic [2:0] state_at(input logic [Channels-1:0][2:0] states,
                                          input logic [ChanW-1:0] chan);
    logic [2:0] value;
    value = '0;
    for (int index = 0; index < Channels; index++) begin
      if (chan == ChanW'(index)) begin
        value = states[index];
      end
    end
    return value;
  endfunction

  function automatic logic [LagSW-1:0] lag_at(input logic [Channels-1:0][LagSW-1:0] lags,
                                              input logic [ChanW-1:0] chan);
    logic [LagSW-1:0] value;
    value = lags[0];
    for (int index = 1; index < Channels; index++) begin
      if (chan == ChanW'(index)) begin
        value = lags[index];
      end
    end
    return value;
  endfunction

  // Counting and ready. Each engine's ready vector is registered for the
  // picker, and a pick is confirmed against the live ready bit before it issues.
  always_comb begin
    for (int chan = 0; chan < Channels; chan++) begin
      counting[chan] = armed_q[chan] || (state_q[chan] == CHAN_STARTING) ||
          (state_q[chan] == CHAN_TRACKING);
      for (int engine = 0; engine < NumEngines; engine++) begin
        ready_live[engine][chan] = ((state_q[chan] == CHAN_STARTING) ||
                                    (state_q[chan] == CHAN_TRACKING)) &&
            lag_positive(lag_q[chan]) && !inflight_q[0][chan] && !inflight_q[1][chan] &&
            (evc_q[chan] == '0) && !(hold_q[chan] && (dist_q[chan] == '0)) && !ctx_lock[chan] &&
            !rb_hold_q[chan] && (engine_sel[chan] == (engine != 0));
      end
    end
  end

  // Issue confirmation. Each channel matches the picks against its own ready
  // bit, so the wide select by channel number stays off the per-channel paths.
  always_comb begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      issue_lag[engine] = lag_at(lag_q, pick_chan[engine]);
      for (int chan = 0; chan < Channels; chan++) begin
        pick_hit[engine][chan]  = pick_valid[engine] && (pick_chan[engine] == ChanW'(chan));
        issue_hit[engine][chan] = pick_hit[engine][chan] && ready_live[engine][chan];
        land_hit[engine][chan]  = wb_land[engine] && (wb_land_chan[engine] == ChanW'(chan));
      end
      issue[engine] = |issue_hit[engine];
    end
  end

  always_comb begin
    for (int chan = 0; chan < Channels; chan++) begin
      picked_now[chan] = pick_hit[0][chan] || pick_hit[1][chan];
      issue_any[chan]  = issue_hit[0][chan] || issue_hit[1][chan];
    end
  end

  // Lag, overrun and halts. Both lag steps and the overrun compares come from
  // the registers, and the late issue bit only selects among them.
  always_comb begin
    for (int chan = 0; chan < Channels; chan++) begin
      lag_inc[chan]  = blk_done && counting[chan];
      lag_up[chan]   = lag_q[chan] + 1'b1;
      lag_down[chan] = lag_q[chan] - 1'b1;
      if (lag_inc[chan] && !issue_any[chan]) begin
        lag_step[chan] = lag_up[chan];
        overrun[chan]  = counting[chan] && (lag_q[chan] == LagOverrunS - 1'b1);
      end else if (!lag_inc[chan] && issue_any[chan]) begin
        lag_step[chan] = lag_down[chan];
        overrun[chan]  = counting[chan] && (lag_q[chan] == LagOverrunS + 1'b1);
      end else begin
        lag_step[chan] = lag_q[chan];
        overrun[chan]  = counting[chan] && (lag_q[chan] == LagOverrunS);
      end

      cause_set[chan] = '0;
      cause_set[chan][CauseOverrun] = overrun[chan];
      cause_set[chan][CauseTimeLost] = counting[chan] && time_lost;
      cause_set[chan][CauseBandLost] = counting[chan] && band_lost[band_sel[chan]];
      cause_set[chan][CauseLockLost] = lock_lost_valid && (lock_lost_chan == ChanW'(chan));
      cause_set[chan][CauseCommitLsb+:CommitCauses] = commit_cause_set[chan];

      halt[chan] = counting[chan] && ((stop_valid && (stop_chan == ChanW'(chan))) ||
                                      overrun[chan] || time_lost || band_lost[band_sel[chan]]);
      if (time_lost) begin
        halt_code[chan] = HaltTimeLost;
      end else if (band_lost[band_sel[chan]]) begin
        halt_code[chan] = HaltBandLost;
      end else if (overrun[chan]) begin
        halt_code[chan] = HaltOverrun;
      end else begin
        halt_code[chan] = HaltStop;
      end

      // A release without a start write drops the start
      abandon[chan] = release_valid && (release_chan == ChanW'(chan)) && armed_q[chan] &&
          !halt[chan];
      start_hit[chan] = start_valid && (start_chan == ChanW'(chan)) && armed_q[chan] && !halt[chan];
    end
  end

  // Commit events of each channel
  always_comb begin
    for (int chan = 0; chan < Channels; chan++) begin
      commit_hit[chan] = commit_ok && (commit_chan == ChanW'(chan));
      arm_hit[chan] = arm_valid && (arm_chan == ChanW'(chan));
      rb_hold_hit[chan] = rb_hold_valid && (rb_hold_chan == ChanW'(chan));
      rb_release_hit[chan] = rb_release_valid && (rb_release_chan == ChanW'(chan));
      complete_seen[chan] = 1'b0;
      wb_hit[chan] = 1'b0;
      for (int engine = 0; engine < NumEngines; engine++) begin
        complete_seen[chan] = complete_seen[chan] ||
            (complete_valid[engine] && (complete_chan[engine] == ChanW'(chan)));
        wb_hit[chan] = wb_hit[chan] || (wb_valid[engine] && (wb_chan[engine] == ChanW'(chan)));
      end

      // Once the burst with the switch dump has issued, a halt no longer
      // aborts the commit. A halt while a burst with the switch is in flight
      // waits for its write-back, which shows whether it held the switch dump.
      keep[chan] = armed[chan] &&
          (switched[chan] || switch_flight_q[chan] || issue_any[chan] || complete_seen[chan]);
      kept_due[chan] = kept_q[chan] && !switch_flight_q[chan];
      complete_hit[chan] = armed[chan] &&
          ((complete_seen[chan] && (counting[chan] || kept_due[chan])) ||
           (kept_due[chan] && switched[chan]));
      kept_end[chan] = kept_due[chan] && !complete_hit[chan];
    end
  end

  // Event count
  always_comb begin
    for (int chan = 0; chan < Channels; chan++) begin
      evc_next[chan] = evc_q[chan];
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (wb_valid[engine] && (wb_chan[engine] == ChanW'(chan))) begin
          evc_next[chan] = evc_next[chan] + EvtCountW'(wb_events[engine]);
        end
      end
      if (retire_valid && (retire_chan == ChanW'(chan))) begin
        evc_next[chan] = evc_next[chan] - 1'b1;
      end
    end
  end

  // Parking: no burst in flight, every event retired, and any hold reached
  always_comb begin
    for (int chan = 0; chan < Channels; chan++) begin
      parked[chan] = !inflight_q[0][chan] && !inflight_q[1][chan] && (evc_q[chan] == '0) &&
          !picked_now[chan] && !(hold_q[chan] && counting[chan] && (dist_q[chan] != '0));
      commit_parked[chan] = parked[chan] && hold_q[chan] && counting[chan] &&
          (hold_kind_q[chan] == HOLD_COMMIT);
    end
  end

  // Stamp decision
  assign stamp_in_range = (stamp_chan < ChanW'(Channels));
  assign stamp_index = stamp_in_range ? AddrW'(stamp_chan) : '0;

  always_comb begin
    stamp_clash = 1'b0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      stamp_clash = stamp_clash || (pick_valid[engine] && (pick_chan[engine] == stamp_chan));
    end
  end

  // Commits reach the scheduler only through the register path, so a commit
  // stamp asked by the sequencer is refused.
  always_comb begin
    stamp_bad = !stamp_in_range || !blk_seen_q || time_lost || bit_at(hold_q, stamp_chan) ||
        (stamp_kind == STAMP_COMMIT);
    // A halted channel whose commit is still being decided, or whose rollback
    // is still with the sequencer, is not started until that ends
    if (stamp_kind == STAMP_START) begin
      stamp_bad = stamp_bad || bit_at(armed_q, stamp_chan) || bit_at(refuse_restore, stamp_chan) ||
          !((state_at(state_q, stamp_chan) == CHAN_IDLE) ||
            (state_at(state_q, stamp_chan) == CHAN_HALTED));
    end
    if (stamp_kind == STAMP_RESTORE) begin
      stamp_bad = stamp_bad || (state_at(state_q, stamp_chan) == CHAN_IDLE) ||
          bit_at(refuse_restore, stamp_chan) || bit_at(rb_hold_q, stamp_chan);
    end
  end

  assign stamp_take = stamp_req && !stamp_ack_q && !stamp_clash;
  assign stamp_ok   = stamp_take && !stamp_bad;

  // Commit decision. A commit waits a cycle for a pick of its channel and for a
  // stamp, which shares the stamp RAM's write port.
  always_comb begin
    commit_clash = stamp_take;
    for (int engine = 0; engine < NumEngines; engine++) begin
      commit_clash = commit_clash || (pick_valid[engine] && (pick_chan[engine] == commit_chan));
    end
    commit_bad = !(commit_chan < ChanW'(Channels)) || !blk_seen_q || time_lost ||
        (state_at(state_q, commit_chan) != CHAN_TRACKING) || bit_at(armed_q, commit_chan) ||
        bit_at(hold_q, commit_chan) || bit_at(rb_hold_q, commit_chan) ||
        bit_at(refuse_commit, commit_chan) || bit_at(halt, commit_chan) || !commit_band_ok ||
        (commit_guarded && !slot_free);
  end

  assign commit_take = commit_req && !commit_ack_q && !commit_clash;
  assign commit_ok   = commit_take && !commit_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_ack_q     <= 1'b0;
      commit_err_q     <= 1'b0;
      accept_valid_q   <= 1'b0;
      accept_chan_q    <= '0;
      accept_guarded_q <= 1'b0;
      accept_block_q   <= '0;
    end else begin
      commit_ack_q   <= commit_take;
      commit_err_q   <= commit_take && commit_bad;
      accept_valid_q <= commit_ok;
      if (commit_ok) begin
        accept_chan_q    <= commit_chan;
        accept_guarded_q <= commit_guarded;
        accept_block_q   <= beff_q;
      end
    end
  end

  // Block after the deciding dump: the channel's next block, last completed
  // block + 1 - lag, in two steps
  assign rb1_low = {2'b00, rb1_last_q[SampleInBlockW-1:0]} + (SampleInBlockW + 2)'(1) -
      (SampleInBlockW + 2)'(rb1_lag_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rb1_q            <= 1'b0;
      rb2_q            <= 1'b0;
      rb_block_valid_q <= 1'b0;
    end else begin
      rb1_q            <= rb_hold_valid;
      rb2_q            <= rb1_q;
      rb_block_valid_q <= rb2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rb_hold_valid) begin
      rb1_chan_q <= rb_hold_chan;
      rb1_lag_q  <= lag_at(lag_q, rb_hold_chan) [LagSW-2:0];
      rb1_last_q <= blk_last_q;
    end
    if (rb1_q) begin
      rb2_chan_q <= rb1_chan_q;
      rb2_low_q  <= rb1_low;
      rb2_last_q <= rb1_last_q[BlockW-1:SampleInBlockW];
    end
    if (rb2_q) begin
      rb_block_chan_q <= rb2_chan_q;
      rb_block_q <= {
        rb2_last_q + (BlockW - SampleInBlockW)'($signed(
            rb2_low_q[SampleInBlockW+1:SampleInBlockW]
        )),
        rb2_low_q[SampleInBlockW-1:0]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp_ack_q   <= 1'b0;
      stamp_err_q   <= 1'b0;
      stamp_block_q <= '0;
    end else begin
      stamp_ack_q <= stamp_take;
      stamp_err_q <= stamp_take && stamp_bad;
      if (stamp_take) begin
        stamp_block_q <= beff_q;
      end
    end
  end

  // Ring position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blk_seen_q  <= 1'b0;
      blk_last_q  <= '0;
      beff_q      <= '0;
      slot_last_q <= '0;
    end else begin
      if (time_lost) begin
        blk_seen_q <= 1'b0;
      end else if (blk_done) begin
        blk_seen_q <= 1'b1;
      end
      if (blk_done) begin
        blk_last_q  <= blk_num;
        beff_q      <= blk_num + BlockW'(2);
        slot_last_q <= blk_slot;
      end
    end
  end

  // Channel fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= '0;
      armed_q         <= '0;
      lag_q           <= '0;
      hold_q          <= '0;
      rb_hold_q       <= '0;
      flip_pend_q     <= '0;
      flip_copy_q     <= '0;
      complete_q      <= '0;
      hold_kind_q     <= '0;
      dist_q          <= '0;
      inflight_q      <= '0;
      evc_q           <= '0;
      causes_q        <= '0;
      active_q        <= '0;
      halt_pend_q     <= '0;
      member_q        <= '0;
      irq_q           <= '0;
      ready_q         <= '0;
      switch_flight_q <= '0;
      kept_q          <= '0;
    end else begin
      ready_q <= ready_live;
      for (int chan = 0; chan < Channels; chan++) begin
        // In flight and events
        for (int engine = 0; engine < NumEngines; engine++) begin
          if (issue_hit[engine][chan]) begin
            inflight_q[engine][chan] <= 1'b1;
          end else if (land_hit[engine][chan]) begin
            inflight_q[engine][chan] <= 1'b0;
          end
        end
        evc_q[chan] <= evc_next[chan];

        // Bursts with the switch and halts that keep the commit
        if (issue_any[chan] && armed[chan]) begin
          switch_flight_q[chan] <= 1'b1;
        end else if (wb_hit[chan]) begin
          switch_flight_q[chan] <= 1'b0;
        end
        if (halt[chan] && keep[chan] && !complete_hit[chan]) begin
          kept_q[chan] <= 1'b1;
        end else if (kept_due[chan]) begin
          kept_q[chan] <= 1'b0;
        end

        // State
        if (halt[chan]) begin
          state_q[chan] <= CHAN_HALTED;
        end else if (start_hit[chan]) begin
          state_q[chan] <= CHAN_STARTING;
        end else if (issue_any[chan] && (state_q[chan] == CHAN_STARTING)) begin
          state_q[chan] <= CHAN_TRACKING;
        end

        // Lag
        if (halt[chan] || abandon[chan]) begin
          lag_q[chan] <= '0;
        end else if (stamp_ok && (stamp_kind == STAMP_START) && (stamp_index == AddrW'(chan))) begin
          lag_q[chan] <= LagMinusOne + LagSW'(blk_done);
        end else if (counting[chan]) begin
          lag_q[chan] <= lag_step[chan];
        end

        // Start arming
        if (halt[chan] || start_hit[chan] || abandon[chan]) begin
          armed_q[chan] <= 1'b0;
        end else if (stamp_ok && (stamp_kind == STAMP_START) && (stamp_index == AddrW'(chan))) begin
          armed_q[chan] <= 1'b1;
        end

        // Hold of block B_eff
        if (halt[chan]) begin
          hold_q[chan] <= 1'b0;
        end else if (stamp_ok && (stamp_index == AddrW'(chan))) begin
          hold_kind_q[chan] <= stamp_kind[1:0];
          dist_q[chan] <= '0;
          if (stamp_kind == STAMP_START) begin
            hold_q[chan] <= 1'b1;
          end else if (counting[chan]) begin
            hold_q[chan] <= 1'b1;
            dist_q[chan] <= lag_q[chan][HoldDistW-1:0] + 1'b1;
          end else begin
            hold_q[chan] <= (stamp_kind == STAMP_RESTORE);
          end
        end else if (release_valid && (release_chan == ChanW'(chan))) begin
          hold_q[chan] <= 1'b0;
        end else if (commit_hit[chan]) begin
          hold_q[chan] <= 1'b1;
          hold_kind_q[chan] <= HOLD_COMMIT;
          dist_q[chan] <= lag_q[chan][HoldDistW-1:0] + 1'b1;
        end else if (arm_hit[chan] && (hold_kind_q[chan] == HOLD_COMMIT)) begin
          hold_q[chan] <= 1'b0;
        end else if (issue_any[chan] && (dist_q[chan] != '0)) begin
          dist_q[chan] <= dist_q[chan] - 1'b1;
        end

        // Rollback hold, raised before the deciding dump retires
        if (halt[chan] || rb_release_hit[chan]) begin
          rb_hold_q[chan] <= 1'b0;
        end else if (rb_hold_hit[chan]) begin
          rb_hold_q[chan] <= 1'b1;
        end

        // Sticky causes, a hardware set wins over a clear
        if (cause_clear_valid && (cause_clear_chan == ChanW'(chan))) begin
          causes_q[chan] <= (causes_q[chan] & ~cause_clear_bits) | cause_set[chan];
        end else begin
          causes_q[chan] <= causes_q[chan] | cause_set[chan];
        end
        irq_q[chan] <= |cause_set[chan];

        // Active bank, flipped by a start, a completed commit or a rollback
        if (flip_hit[chan]) begin
          active_q[chan] <= !active_q[chan];
        end
        complete_q[chan] <= complete_hit[chan];
        if (flip_hit[chan]) begin
          flip_pend_q[chan] <= 1'b1;
          flip_copy_q[chan] <= start_hit[chan];
        end else if (flip_valid_q && (flip_chan_q == ChanW'(chan))) begin
          flip_pend_q[chan] <= 1'b0;
        end

        // Membership and halt report
        member_q[chan] <= counting[chan] && !lag_q[chan][LagSW-1] && !halt[chan] && !abandon[chan];
        if (halt[chan] || abandon[chan]) begin
          halt_pend_q[chan] <= 1'b1;
        end else if (halt_valid_q && (halt_chan_q == ChanW'(chan))) begin
          halt_pend_q[chan] <= 1'b0;
        end
      end
    end
  end

  // Halt report, one channel per cycle. A bit reported in this cycle is
  // cleared next cycle, so the encoder skips it now to avoid a double report.
  always_comb begin
    for (int chan = 0; chan < Channels; chan++) begin
      halt_pending[chan] = halt_pend_q[chan] && !(halt_valid_q && (halt_chan_q == ChanW'(chan)));
      flip_pending[chan] = flip_pend_q[chan] && !(flip_valid_q && (flip_chan_q == ChanW'(chan)));
      flip_hit[chan] = start_hit[chan] || complete_hit[chan] || rb_release_hit[chan];
    end
    flip_copy_pad = ChanSpan'(flip_copy_q);
    halt_first = lowest(halt_pending);
    flip_first = lowest(flip_pending);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halt_valid_q <= 1'b0;
      halt_chan_q <= '0;
      flip_valid_q <= 1'b0;
      flip_chan_q <= '0;
      flip_copy_out_q <= 1'b0;
      overrun_any_q <= 1'b0;
    end else begin
      halt_valid_q <= (halt_pending != '0);
      halt_chan_q <= halt_first;
      flip_valid_q <= (flip_pending != '0);
      flip_chan_q <= flip_first;
      flip_copy_out_q <= flip_copy_pad[flip_first];
      overrun_any_q <= |overrun;
    end
  end

  assign blk_last       = blk_last_q;
  assign slot_last      = slot_last_q;
  assign ready          = ready_q;
  assign stamp_ack      = stamp_ack_q;
  assign stamp_err      = stamp_err_q;
  assign stamp_block    = stamp_block_q;
  assign state          = state_q;
  assign lag            = lag_q;
  assign causes         = causes_q;
  assign active         = active_q;
  assign inflight       = inflight_q;
  assign evt_count      = evc_q;
  assign overrun_any    = overrun_any_q;
  assign member         = member_q;
  assign halt_valid     = halt_valid_q;
  assign halt_chan      = halt_chan_q;
  assign irq_set        = irq_q;
  assign flip_valid     = flip_valid_q;
  assign flip_chan      = flip_chan_q;
  assign flip_copy      = flip_copy_out_q;
  assign commit_ack     = commit_ack_q;
  assign commit_err     = commit_err_q;
  assign accept_valid   = accept_valid_q;
  assign accept_chan    = accept_chan_q;
  assign accept_guarded = accept_guarded_q;
  assign accept_block   = accept_block_q;
  assign complete       = complete_q;
  assign rb_block_valid = rb_block_valid_q;
  assign rb_block_chan  = rb_block_chan_q;
  assign rb_block       = rb_block_q;
  assign halt_out       = halt;
  assign halt_cause     = halt_code;
  assign halt_keep      = keep;
  assign halt_end       = kept_end;

endmodule
