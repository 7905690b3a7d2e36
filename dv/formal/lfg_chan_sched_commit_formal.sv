// Proof harness: commit state of the scheduler across bursts at four channels
module lfg_chan_sched_commit_formal
  import lfg_pkg::*;
  import lfg_chan_sched_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_in,
    input logic        [           7:0]              engine_choice,
    input logic                                      shadow_write,
    input logic        [     ChanW-1:0]              shadow_chan,
    input logic                                      shadow_engine,
    input logic                                      blk_done,
    input logic                                      time_lost,
    input logic                                      stop_valid,
    input logic        [     ChanW-1:0]              stop_chan,
    input logic                                      stamp_req,
    input stamp_kind_e                               stamp_kind,
    input logic        [     ChanW-1:0]              stamp_chan,
    input logic                                      start_valid,
    input logic        [     ChanW-1:0]              start_chan,
    input logic                                      release_valid,
    input logic        [     ChanW-1:0]              release_chan,
    input logic                                      commit_req,
    input logic        [     ChanW-1:0]              commit_chan,
    input logic                                      commit_guarded,
    input logic                                      commit_band_ok,
    input logic                                      slot_free,
    input logic        [           3:0]              refuse_other,
    input logic                                      arm_valid,
    input logic        [     ChanW-1:0]              arm_chan,
    input logic        [   PeriodW-1:0]              arm_period,
    input logic        [   SecIdxW-1:0]              arm_sec,
    input logic                                      guard_end,
    input logic        [     ChanW-1:0]              guard_chan,
    input logic                                      rb_hold_valid,
    input logic        [     ChanW-1:0]              rb_hold_chan,
    input logic                                      rb_release_valid,
    input logic        [     ChanW-1:0]              rb_release_chan,
    input logic        [NumEngines-1:0]              handover_go,
    input logic        [NumEngines-1:0]              wb_go,
    input logic        [NumEngines-1:0][PeriodW-1:0] wb_period,
    input logic        [NumEngines-1:0]              wb_sw_dump,
    input logic        [NumEngines-1:0][EventsW-1:0] burst_events,
    input logic                                      retire_now
);

  localparam int unsigned Channels = 4;
  localparam int unsigned RetireMax = 3;
  localparam int unsigned TargetMax = 21;
  localparam int unsigned AdvanceMax = 3;

  // Resets come at any time after the first cycle
  logic started_q = 1'b0;
  logic rst_n;
  logic running_q;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q && rst_in;

  always_ff @(posedge clk) running_q <= rst_n;

  function automatic logic in_range(input logic [ChanW-1:0] chan);
    return chan < ChanW'(Channels);
  endfunction

  function automatic logic at_least(input logic [PeriodW-1:0] value,
                                    input logic [PeriodW-1:0] floor);
    logic [PeriodW-1:0] diff;
    diff = value - floor;
    return !diff[PeriodW-1];
  endfunction

  // Scheduler side
  logic [NumEngines-1:0] pick_valid;
  logic [NumEngines-1:0][ChanW-1:0] pick_chan;
  logic [NumEngines-1:0] issue;
  logic [NumEngines-1:0][LagSW-1:0] issue_lag;
  logic [NumEngines-1:0][Channels-1:0] ready;
  logic [NumEngines-1:0][Channels-1:0] inflight;
  logic [NumEngines-1:0] take;
  logic [Channels-1:0] engine_sel;
  logic [Channels-1:0] active;
  logic [Channels-1:0] parked;
  logic [Channels-1:0] commit_parked;
  logic [Channels-1:0] complete;
  logic [Channels-1:0] halt;
  logic [Channels-1:0] switched;
  logic [Channels-1:0] halt_keep;
  logic [Channels-1:0] halt_end;
  logic [Channels-1:0][EvtCountW-1:0] evt_count;
  logic accept_valid;
  logic [ChanW-1:0] accept_chan;
  logic accept_guarded;
  logic [NumEngines-1:0] complete_valid;
  logic [NumEngines-1:0][ChanW-1:0] complete_chan;
  logic [NumEngines-1:0][PeriodW-1:0] sw_period;
  logic [NumEngines-1:0][SecIdxW-1:0] sw_sec;
  logic [NumEngines-1:0] handover;
  burst_desc_t [NumEngines-1:0] desc;
  logic [NumEngines-1:0] wb_valid;
  burst_wb_t [NumEngines-1:0] wb;
  logic [NumEngines-1:0][ChanW-1:0] wb_chan;
  logic [NumEngines-1:0][EventsW-1:0] wb_events;
  logic [NumEngines-1:0] wb_land;
  logic [NumEngines-1:0][ChanW-1:0] wb_land_chan;
  logic retire_valid;
  logic [ChanW-1:0] retire_chan;

  // Reconfiguration unit as the link sees it
  logic [Channels-1:0] pending_q;
  logic [Channels-1:0] armed_q;
  logic [Channels-1:0] guarded_q;
  logic [Channels-1:0] window_q;
  logic [Channels-1:0] rollback_q;
  logic [Channels-1:0] kept_q;
  logic [Channels-1:0] armed;
  logic [Channels-1:0] refuse;

  // Our view of each commit
  logic [Channels-1:0] old_bank_q;
  logic [Channels-1:0][PeriodW-1:0] target_q;
  logic [Channels-1:0][SecIdxW-1:0] target_sec_q;
  logic [Channels-1:0] dumped_q;
  logic [Channels-1:0] done_q;
  logic [Channels-1:0] scope_q;
  logic [Channels-1:0][PeriodW-1:0] base_q;
  logic [Channels-1:0] completing;
  logic [Channels-1:0] completing_q;
  logic [Channels-1:0] flip_due;
  logic [Channels-1:0] flip_due_q;
  logic [Channels-1:0] active_q;
  logic [Channels-1:0] switch_out;

  // Bank engine choices, free at reset, and the shadow's free while unlocked
  logic [Channels-1:0][1:0] bank_engine_q;

  always_comb begin
    for (int chan = 0; chan < Channels; chan++) begin
      armed[chan] = armed_q[chan] && pending_q[chan];
      refuse[chan] = pending_q[chan] || window_q[chan] || rollback_q[chan];
      engine_sel[chan] = (active[chan] != switched[chan]) ? bank_engine_q[chan][1] :
          bank_engine_q[chan][0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_engine_q <= engine_choice;
    end else begin
      for (int chan = 0; chan < Channels; chan++) begin
        if (shadow_write && (shadow_chan == ChanW'(chan)) && !refuse[chan]) begin
          bank_engine_q[chan][!active[chan]] <= shadow_engine;
        end
      end
    end
  end

  // Abstract prefetch per engine: it takes the bank and the switch at the
  // issue and the switch table's answer in the next cycle, as the real one
  // does, and hands the descriptor over when the engine has room
  logic [NumEngines-1:0] pf_busy_q;
  logic [NumEngines-1:0] pf_read_q;
  logic [NumEngines-1:0][ChanW-1:0] pf_chan_q;
  logic [NumEngines-1:0] pf_bank_q;
  logic [NumEngines-1:0] pf_sw_q;
  logic [NumEngines-1:0] pf_check_q;
  logic [NumEngines-1:0][PeriodW-1:0] pf_period_q;
  logic [NumEngines-1:0][SecIdxW-1:0] pf_sec_q;

  // Abstract engine per engine: one burst running and one taken ahead
  logic [NumEngines-1:0][1:0] burst_valid_q;
  logic [NumEngines-1:0][1:0][ChanW-1:0] burst_chan_q;
  logic [NumEngines-1:0][1:0] burst_bank_q;
  logic [NumEngines-1:0][1:0] burst_sw_q;
  logic [NumEngines-1:0][1:0] burst_sw_bank_q;
  logic [NumEngines-1:0][1:0][PeriodW-1:0] burst_period_q;
  logic [NumEngines-1:0][1:0] burst_check_q;
  logic [NumEngines-1:0] land_q;
  logic [NumEngines-1:0][ChanW-1:0] land_chan_q;

  always_comb begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      take[engine] = !pf_busy_q[engine] && !pick_valid[engine] && !issue[engine];
      handover[engine] = pf_busy_q[engine] && pf_read_q[engine] && !burst_valid_q[engine][1] &&
          handover_go[engine];
      desc[engine] = '0;
      desc[engine].chan = pf_chan_q[engine];
      desc[engine].bank = pf_bank_q[engine];
      if (pf_sw_q[engine]) begin
        desc[engine].sw.valid  = 1'b1;
        desc[engine].sw.bank   = !pf_bank_q[engine];
        desc[engine].sw.period = pf_period_q[engine];
        desc[engine].sw.sec    = pf_sec_q[engine];
      end
      wb_valid[engine] = burst_valid_q[engine][0] && wb_go[engine];
      wb[engine] = '0;
      wb[engine].chan = burst_chan_q[engine][0];
      wb[engine].st.code.period = wb_period[engine];
      wb[engine].sw_dump = wb_sw_dump[engine];
      wb[engine].events = (burst_events[engine] == 2'd3) ? 2'd2 : burst_events[engine];
      wb_chan[engine] = wb[engine].chan;
      wb_events[engine] = wb[engine].events;
      wb_land[engine] = land_q[engine];
      wb_land_chan[engine] = land_chan_q[engine];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pf_busy_q     <= '0;
      pf_read_q     <= '0;
      burst_valid_q <= '0;
      land_q        <= '0;
    end else begin
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (issue[engine]) begin
          pf_busy_q[engine] <= 1'b1;
          pf_read_q[engine] <= 1'b0;
        end else if (handover[engine]) begin
          pf_busy_q[engine] <= 1'b0;
          pf_read_q[engine] <= 1'b0;
        end else if (pf_busy_q[engine]) begin
          pf_read_q[engine] <= 1'b1;
        end

        // Queue of bursts, oldest first
        if (wb_valid[engine]) begin
          burst_valid_q[engine][0] <= burst_valid_q[engine][1] || handover[engine];
          burst_valid_q[engine][1] <= burst_valid_q[engine][1] && handover[engine];
        end else if (handover[engine]) begin
          burst_valid_q[engine][burst_valid_q[engine][0]] <= 1'b1;
        end

        // The context write lands in the next cycle
        land_q[engine] <= wb_valid[engine];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (issue[engine]) begin
        pf_chan_q[engine] <= pick_chan[engine];
        pf_bank_q[engine] <= active[pick_chan[engine][1:0]];
        pf_sw_q[engine] <= armed[pick_chan[engine][1:0]];
        pf_check_q[engine] <= scope_q[pick_chan[engine][1:0]] &&
            (armed_q[pick_chan[engine][1:0]] || done_q[pick_chan[engine][1:0]]);
      end
      if (pf_busy_q[engine] && !pf_read_q[engine]) begin
        pf_period_q[engine] <= sw_period[engine];
        pf_sec_q[engine]    <= sw_sec[engine];
      end
      land_chan_q[engine] <= wb_chan[engine];

      if (wb_valid[engine]) begin
        burst_chan_q[engine][0]    <= burst_chan_q[engine][1];
        burst_bank_q[engine][0]    <= burst_bank_q[engine][1];
        burst_sw_q[engine][0]      <= burst_sw_q[engine][1];
        burst_sw_bank_q[engine][0] <= burst_sw_bank_q[engine][1];
        burst_period_q[engine][0]  <= burst_period_q[engine][1];
        burst_check_q[engine][0]   <= burst_check_q[engine][1];
      end
      if (handover[engine]) begin
        for (int slot = 0; slot < 2; slot++) begin
          if ((wb_valid[engine] ? (burst_valid_q[engine][1] ? 1 : 0) :
                                  (burst_valid_q[engine][0] ? 1 : 0)) == slot) begin
            burst_chan_q[engine][slot]    <= desc[engine].chan;
            burst_bank_q[engine][slot]    <= desc[engine].bank;
            burst_sw_q[engine][slot]      <= desc[engine].sw.valid;
            burst_sw_bank_q[engine][slot] <= desc[engine].sw.bank;
            burst_period_q[engine][slot]  <= desc[engine].sw.period;
            burst_check_q[engine][slot]   <= pf_check_q[engine];
          end
        end
      end
    end
  end

  // Abstract loop processor
  logic [Channels-1:0][2:0] owed;
  logic [2:0] retire_wait;

  lfg_chan_sched_formal_loop #(
      .Channels (Channels),
      .RetireMax(RetireMax)
  ) u_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .retire_now  (retire_now),
      .wb_valid    (wb_valid),
      .wb_chan     (wb_chan),
      .wb_events   (wb_events),
      .retire_valid(retire_valid),
      .retire_chan (retire_chan),
      .owed        (owed),
      .retire_wait (retire_wait)
  );

  // Write-back that completes a commit, from our own view of the target
  always_comb begin
    for (int chan = 0; chan < Channels; chan++) begin
      completing[chan] = 1'b0;
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (wb_valid[engine] && (wb_chan[engine] == ChanW'(chan)) &&
            burst_sw_q[engine][0] && at_least(
                wb_period[engine], target_q[chan]
            )) begin
          completing[chan] = 1'b1;
        end
      end
      // A halt after the switch burst's issue keeps the commit, which then
      // completes once no burst with the switch is out and the switch dump
      // has been written back
      switch_out[chan] = 1'b0;
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (pf_busy_q[engine] && (pf_chan_q[engine] == ChanW'(chan)) && pf_sw_q[engine]) begin
          switch_out[chan] = 1'b1;
        end
        for (int slot = 0; slot < 2; slot++) begin
          if (burst_valid_q[engine][slot] && (burst_chan_q[engine][slot] == ChanW'(chan)) &&
              burst_sw_q[engine][slot]) begin
            switch_out[chan] = 1'b1;
          end
        end
      end
      flip_due[chan] = (completing_q[chan] && armed[chan]) ||
          (kept_q[chan] && !complete[chan] && !switch_out[chan] && dumped_q[chan] &&
           armed[chan]) ||
          (rb_release_valid && (rb_release_chan == ChanW'(chan))) || u_ctrl.start_hit[chan];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q    <= '0;
      armed_q      <= '0;
      guarded_q    <= '0;
      window_q     <= '0;
      rollback_q   <= '0;
      kept_q       <= '0;
      dumped_q     <= '0;
      done_q       <= '0;
      scope_q      <= '0;
      completing_q <= '0;
      flip_due_q   <= '0;
    end else begin
      completing_q <= completing;
      flip_due_q   <= flip_due;
      for (int chan = 0; chan < Channels; chan++) begin
        // The view ends with the first write-back after completion
        for (int engine = 0; engine < NumEngines; engine++) begin
          if (wb_valid[engine] && (wb_chan[engine] == ChanW'(chan)) && done_q[chan]) begin
            scope_q[chan] <= 1'b0;
          end
        end

        if (accept_valid && (accept_chan == ChanW'(chan))) begin
          pending_q[chan]  <= 1'b1;
          armed_q[chan]    <= 1'b0;
          guarded_q[chan]  <= accept_guarded;
          old_bank_q[chan] <= active[chan];
          dumped_q[chan]   <= 1'b0;
          done_q[chan]     <= 1'b0;
          scope_q[chan]    <= 1'b1;
        end
        if (arm_valid && (arm_chan == ChanW'(chan))) begin
          armed_q[chan]      <= 1'b1;
          target_q[chan]     <= arm_period;
          target_sec_q[chan] <= arm_sec;
        end
        for (int engine = 0; engine < NumEngines; engine++) begin
          if (wb_valid[engine] && (wb_chan[engine] == ChanW'(chan))) begin
            base_q[chan] <= wb_period[engine];
            if (burst_sw_q[engine][0] && wb_sw_dump[engine]) begin
              dumped_q[chan] <= 1'b1;
            end
          end
        end
        if (completing[chan] && armed[chan]) begin
          done_q[chan] <= 1'b1;
        end
        if (complete[chan] && pending_q[chan]) begin
          pending_q[chan] <= 1'b0;
          armed_q[chan]   <= 1'b0;
          kept_q[chan]    <= 1'b0;
          window_q[chan]  <= guarded_q[chan] && !kept_q[chan] && !halt[chan];
          if (kept_q[chan] || halt[chan]) begin
            scope_q[chan] <= 1'b0;
          end
        end
        if (guard_end && (guard_chan == ChanW'(chan))) begin
          window_q[chan] <= 1'b0;
        end
        if (rb_hold_valid && (rb_hold_chan == ChanW'(chan))) begin
          rollback_q[chan] <= 1'b1;
          window_q[chan]   <= 1'b0;
          scope_q[chan]    <= 1'b0;
        end
        if (rb_release_valid && (rb_release_chan == ChanW'(chan))) begin
          rollback_q[chan] <= 1'b0;
        end
        if (halt[chan] && !rollback_q[chan] && !(complete[chan] && pending_q[chan]) &&
            !kept_q[chan]) begin
          if (pending_q[chan] && halt_keep[chan]) begin
            kept_q[chan] <= 1'b1;
          end else begin
            pending_q[chan] <= 1'b0;
            armed_q[chan]   <= 1'b0;
            window_q[chan]  <= 1'b0;
            scope_q[chan]   <= 1'b0;
          end
        end
        if (halt_end[chan] && kept_q[chan]) begin
          kept_q[chan]    <= 1'b0;
          pending_q[chan] <= 1'b0;
          armed_q[chan]   <= 1'b0;
          scope_q[chan]   <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) active_q <= active;

  lfg_chan_sched_ctrl #(
      .Channels(Channels)
  ) u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .blk_done         (blk_done),
      .blk_num          ('0),
      .blk_slot         ('0),
      .time_lost        (time_lost),
      .band_lost        ('0),
      .blk_last         (),
      .slot_last        (),
      .engine_sel       (engine_sel),
      .band_sel         ('0),
      .pick_valid       (pick_valid),
      .pick_chan        (pick_chan),
      .issue            (issue),
      .issue_lag        (issue_lag),
      .ready            (ready),
      .wb_valid         (wb_valid),
      .wb_chan          (wb_chan),
      .wb_events        (wb_events),
      .wb_land          (wb_land),
      .wb_land_chan     (wb_land_chan),
      .retire_valid     (retire_valid),
      .retire_chan      (retire_chan),
      .stamp_req        (stamp_req),
      .stamp_kind       (stamp_kind),
      .stamp_chan       (stamp_chan),
      .stamp_ack        (),
      .stamp_err        (),
      .stamp_block      (),
      .ctx_lock         ('0),
      .parked           (parked),
      .start_valid      (start_valid),
      .start_chan       (start_chan),
      .release_valid    (release_valid),
      .release_chan     (release_chan),
      .commit_req       (commit_req),
      .commit_chan      (commit_chan),
      .commit_guarded   (commit_guarded),
      .commit_band_ok   (commit_band_ok),
      .commit_ack       (),
      .commit_err       (),
      .refuse_commit    (refuse | refuse_other),
      .refuse_restore   (refuse | refuse_other),
      .slot_free        (slot_free),
      .armed            (armed),
      .switched         (switched),
      .accept_valid     (accept_valid),
      .accept_chan      (accept_chan),
      .accept_guarded   (accept_guarded),
      .accept_block     (),
      .commit_parked    (commit_parked),
      .arm_valid        (arm_valid),
      .arm_chan         (arm_chan),
      .complete_valid   (complete_valid),
      .complete_chan    (complete_chan),
      .complete         (complete),
      .rb_hold_valid    (rb_hold_valid),
      .rb_hold_chan     (rb_hold_chan),
      .rb_block_valid   (),
      .rb_block_chan    (),
      .rb_block         (),
      .rb_release_valid (rb_release_valid),
      .rb_release_chan  (rb_release_chan),
      .halt_out         (halt),
      .halt_cause       (),
      .halt_keep        (halt_keep),
      .halt_end         (halt_end),
      .commit_cause_set ('0),
      .stop_valid       (stop_valid),
      .stop_chan        (stop_chan),
      .lock_lost_valid  (1'b0),
      .lock_lost_chan   ('0),
      .cause_clear_valid(1'b0),
      .cause_clear_chan ('0),
      .cause_clear_bits ('0),
      .state            (),
      .lag              (),
      .causes           (),
      .active           (active),
      .inflight         (inflight),
      .evt_count        (evt_count),
      .overrun_any      (),
      .member           (),
      .halt_valid       (),
      .halt_chan        (),
      .irq_set          (),
      .flip_valid       (),
      .flip_chan        (),
      .flip_copy        ()
  );

  lfg_chan_sched_commit #(
      .Channels(Channels)
  ) u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .arm_valid     (arm_valid),
      .arm_chan      (arm_chan),
      .arm_period    (arm_period),
      .arm_sec       (arm_sec),
      .armed         (armed),
      .issue         (issue),
      .issue_chan    (pick_chan),
      .sw_period     (sw_period),
      .sw_sec        (sw_sec),
      .handover      (handover),
      .desc          (desc),
      .wb_valid      (wb_valid),
      .wb            (wb),
      .complete_valid(complete_valid),
      .complete_chan (complete_chan),
      .switched      (switched)
  );

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_pick
    lfg_chan_sched_pick #(
        .Channels(Channels)
    ) u_pick (
        .clk       (clk),
        .rst_n     (rst_n),
        .take      (take[engine]),
        .ready     (ready[engine]),
        .issued    (issue[engine]),
        .pick_valid(pick_valid[engine]),
        .pick_chan (pick_chan[engine])
    );
  end

  // Inputs within the specification. The sequencer writes a context and
  // releases only its own holds, the reconfiguration unit arms a channel
  // standing at B_eff and rolls back only in a guard window, and the target
  // lies 1 to 21 periods past the window base at B_eff.
  always_comb begin
    if (rst_n) begin
      assume (!start_valid || (in_range(start_chan) && parked[start_chan[1:0]]));
      assume (!release_valid || !in_range(
          release_chan
      ) || (u_ctrl.hold_q[release_chan[1:0]] &&
            (u_ctrl.hold_kind_q[release_chan[1:0]] != HOLD_COMMIT)) ||
          (u_ctrl.state_q[release_chan[1:0]] != 3'(CHAN_TRACKING)));
      assume (stamp_kind != STAMP_COMMIT);
      assume (!stamp_req || !in_range(stamp_chan) || !rollback_q[stamp_chan[1:0]]);
      assume (!start_valid || !rollback_q[start_chan[1:0]]);
      if (arm_valid) begin
        assume (in_range(arm_chan));
        assume (pending_q[arm_chan[1:0]] && !armed_q[arm_chan[1:0]] &&
                commit_parked[arm_chan[1:0]]);
        assume (at_least(arm_period, base_q[arm_chan[1:0]] + 1'b1));
        assume (at_least(base_q[arm_chan[1:0]] + PeriodW'(TargetMax), arm_period));
      end
      assume (!guard_end || (in_range(guard_chan) && window_q[guard_chan[1:0]]));
      assume (!rb_hold_valid || (in_range(rb_hold_chan) && window_q[rb_hold_chan[1:0]]));
      assume (!rb_release_valid || (in_range(
          rb_release_chan
      ) && rollback_q[rb_release_chan[1:0]] && parked[rb_release_chan[1:0]]));
      assume (!(rb_hold_valid && rb_release_valid));
    end
  end

  // Write-backs within a commit. The window base moves on by at most a few
  // periods, and the engine marks the switch dump once, in the burst whose
  // prompt reaches the target period.
  always_comb begin
    if (rst_n) begin
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (wb_valid[engine]) begin
          assume (!wb_sw_dump[engine] || burst_sw_q[engine][0]);
          if (scope_q[wb_chan[engine][1:0]]) begin
            assume (at_least(wb_period[engine], base_q[wb_chan[engine][1:0]]));
            assume (at_least(
                base_q[wb_chan[engine][1:0]] + PeriodW'(AdvanceMax), wb_period[engine]
            ));
          end
          if (burst_sw_q[engine][0]) begin
            if (wb_sw_dump[engine]) begin
              assume (!dumped_q[wb_chan[engine][1:0]]);
              assume (!at_least(base_q[wb_chan[engine][1:0]], burst_period_q[engine][0]));
              assume (at_least(wb_period[engine] + 1'b1, burst_period_q[engine][0]));
            end
            if (!dumped_q[wb_chan[engine][1:0]] && at_least(
                    wb_period[engine], burst_period_q[engine][0]
                )) begin
              assume (wb_sw_dump[engine]);
            end
          end
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      assert ((inflight[0] & inflight[1]) == '0);
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (issue[engine]) begin
          for (int chan = 0; chan < Channels; chan++) begin
            if (pick_chan[engine] == ChanW'(chan)) begin
              // Switch exactly while armed and not complete, old bank until
              // the flip
              if (pending_q[chan]) begin
                assert (armed[chan] == (armed_q[chan] && !done_q[chan]));
                assert (active[chan] == (old_bank_q[chan] != done_q[chan]));
              end else begin
                assert (!armed[chan]);
              end

              // Old bank's engine up to the switch dump, the new one after it
              if (scope_q[chan] && (pending_q[chan] || done_q[chan])) begin
                assert ((engine != 0) ==
                        bank_engine_q[chan][old_bank_q[chan] != (dumped_q[chan] || done_q[chan])]);
              end
            end
          end
        end

        // Switch table read of an armed channel
        if (pf_busy_q[engine] && !pf_read_q[engine] && pf_sw_q[engine]) begin
          assert (sw_period[engine] == target_q[pf_chan_q[engine][1:0]]);
          assert (sw_sec[engine] == target_sec_q[pf_chan_q[engine][1:0]]);
        end

        // Every dump of a burst under the commit carries the bank of its
        // period: the switch to the new bank at p_t, or one bank throughout
        if (wb_valid[engine] && burst_check_q[engine][0]) begin
          for (int chan = 0; chan < Channels; chan++) begin
            if (wb_chan[engine] == ChanW'(chan)) begin
              if (burst_sw_q[engine][0]) begin
                assert (burst_bank_q[engine][0] == old_bank_q[chan]);
                assert (burst_sw_bank_q[engine][0] == !old_bank_q[chan]);
                assert (burst_period_q[engine][0] == target_q[chan]);
              end else if (scope_q[chan] && done_q[chan]) begin
                assert (burst_bank_q[engine][0] != old_bank_q[chan]);
                assert (at_least(base_q[chan], target_q[chan]));
              end
            end
          end
        end
      end

      for (int chan = 0; chan < Channels; chan++) begin
        // The active bank flips at the completing write-back, at a
        // rollback's release or at a start, and nowhere else
        if (running_q) begin
          assert ((active[chan] != active_q[chan]) == flip_due_q[chan]);
        end
        assert (!completing[chan] || !done_q[chan] || !pending_q[chan]);
        assert (!u_ctrl.start_hit[chan] || !refuse[chan]);
      end
    end
  end

  // Invariants that close the induction: the abstract bursts against the
  // control fields and the commit tracker, and our view of each commit
  // against the scheduler's
  logic [NumEngines-1:0][Channels-1:0] holds;
  logic [NumEngines-1:0][Channels-1:0] running;
  logic [NumEngines-1:0][2:0] queued;
  logic [NumEngines-1:0][1:0] head;
  logic [NumEngines-1:0][ChanW-1:0] pointer;

  assign pointer[0] = g_pick[0].u_pick.pointer_q;
  assign pointer[1] = g_pick[1].u_pick.pointer_q;

  always_comb begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      head[engine]   = u_commit.head_q[engine];
      queued[engine] = 3'(burst_valid_q[engine][0]) + 3'(burst_valid_q[engine][1]);
      for (int chan = 0; chan < Channels; chan++) begin
        running[engine][chan] =
            (pf_busy_q[engine] && (pf_chan_q[engine] == ChanW'(chan))) ||
            (burst_valid_q[engine][0] && (burst_chan_q[engine][0] == ChanW'(chan))) ||
            (burst_valid_q[engine][1] && (burst_chan_q[engine][1] == ChanW'(chan)));
        holds[engine][chan] =
            (pf_busy_q[engine] && (pf_chan_q[engine] == ChanW'(chan))) ||
            (burst_valid_q[engine][0] && (burst_chan_q[engine][0] == ChanW'(chan))) ||
            (burst_valid_q[engine][1] && (burst_chan_q[engine][1] == ChanW'(chan))) ||
            (land_q[engine] && (land_chan_q[engine] == ChanW'(chan)));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (retire_wait <= 3'(RetireMax));
      for (int engine = 0; engine < NumEngines; engine++) begin
        assert (inflight[engine] == holds[engine]);
        assert (pick_chan[engine] < ChanW'(Channels));
        assert (pointer[engine] < ChanW'(Channels));
        assert (!pick_valid[engine] || !pf_busy_q[engine]);
        assert (!burst_valid_q[engine][1] || burst_valid_q[engine][0]);
        assert (!pf_busy_q[engine] || (pf_chan_q[engine] < ChanW'(Channels)));
        assert (!pf_read_q[engine] || pf_busy_q[engine]);
        assert (!land_q[engine] || (land_chan_q[engine] < ChanW'(Channels)));

        // One burst of a channel at a time
        for (int slot = 0; slot < 2; slot++) begin
          assert (!burst_valid_q[engine][slot] || (burst_chan_q[engine][slot] < ChanW'(Channels)));
          assert (!burst_valid_q[engine][slot] || !pf_busy_q[engine] ||
                  (burst_chan_q[engine][slot] != pf_chan_q[engine]));
          assert (!burst_valid_q[engine][slot] || !land_q[engine] ||
                  (burst_chan_q[engine][slot] != land_chan_q[engine]));
        end
        assert (!burst_valid_q[engine][1] || (burst_chan_q[engine][0] != burst_chan_q[engine][1]));
        assert (!pf_busy_q[engine] || !land_q[engine] || (pf_chan_q[engine] != land_chan_q[engine]));

        // Commit tracker queue against the bursts
        assert (2'(u_commit.tail_q[engine] - u_commit.head_q[engine]) == 2'(queued[engine]));
        for (int slot = 0; slot < 2; slot++) begin
          if (burst_valid_q[engine][slot]) begin
            assert (u_commit.fifo_chan_q[engine][2'(head[engine] + slot)] ==
                    burst_chan_q[engine][slot]);
            assert (u_commit.fifo_sw_q[engine][2'(head[engine]+slot)] == burst_sw_q[engine][slot]);
            assert (!burst_sw_q[engine][slot] ||
                    (u_commit.fifo_period_q[engine][2'(head[engine] + slot)] ==
                     burst_period_q[engine][slot]));
          end
        end

        // Fields of every burst in flight against its commit
        for (int chan = 0; chan < Channels; chan++) begin
          if (pf_busy_q[engine] && (pf_chan_q[engine] == ChanW'(chan))) begin
            if (pf_sw_q[engine]) begin
              assert (!pf_read_q[engine] || (pf_period_q[engine] == target_q[chan]));
              assert (!pf_read_q[engine] || (pf_sec_q[engine] == target_sec_q[chan]));
              assert ((scope_q[chan] && pending_q[chan] && armed_q[chan] && !done_q[chan]) ||
                      (!scope_q[chan] && (u_ctrl.state_q[chan] == 3'(CHAN_HALTED))));
              assert (!scope_q[chan] || pf_check_q[engine]);
              assert (pf_bank_q[engine] == old_bank_q[chan]);
            end else begin
              assert (!pending_q[chan] || !armed_q[chan]);
              assert (!pending_q[chan] || (pf_bank_q[engine] == old_bank_q[chan]));
              assert ((u_ctrl.state_q[chan] == 3'(CHAN_HALTED)) ||
                      (pf_bank_q[engine] == active[chan]));
              assert (!(scope_q[chan] && done_q[chan]) || pf_check_q[engine]);
              assert (!(pf_check_q[engine] && scope_q[chan] && done_q[chan]) ||
                      (pf_bank_q[engine] != old_bank_q[chan]));
            end
          end
          for (int slot = 0; slot < 2; slot++) begin
            if (burst_valid_q[engine][slot] && (burst_chan_q[engine][slot] == ChanW'(chan))) begin
              if (burst_sw_q[engine][slot]) begin
                assert (burst_period_q[engine][slot] == target_q[chan]);
                assert (burst_sw_bank_q[engine][slot] != burst_bank_q[engine][slot]);
                assert ((scope_q[chan] && pending_q[chan] && armed_q[chan] && !done_q[chan]) ||
                      (!scope_q[chan] && (u_ctrl.state_q[chan] == 3'(CHAN_HALTED))));
                assert (!scope_q[chan] || burst_check_q[engine][slot]);
                assert (burst_bank_q[engine][slot] == old_bank_q[chan]);
              end else begin
                assert (!pending_q[chan] || !armed_q[chan]);
                assert (!pending_q[chan] || (burst_bank_q[engine][slot] == old_bank_q[chan]));
                assert ((u_ctrl.state_q[chan] == 3'(CHAN_HALTED)) ||
                        (burst_bank_q[engine][slot] == active[chan]));
                assert (!(scope_q[chan] && done_q[chan]) || burst_check_q[engine][slot]);
                assert (!(burst_check_q[engine][slot] && scope_q[chan] && done_q[chan]) ||
                        (burst_bank_q[engine][slot] != old_bank_q[chan]));
              end
            end
          end
        end
      end

      for (int chan = 0; chan < Channels; chan++) begin
        assert (evt_count[chan] == owed[chan]);
        assert (owed[chan] <= 3'd2);
        for (int engine = 0; engine < NumEngines; engine++) begin
          assert (!running[engine][chan] || (owed[chan] == '0));
        end
        assert (u_ctrl.state_q[chan] <= 3'(CHAN_HALTED));
        assert (!u_ctrl.armed_q[chan] || (u_ctrl.state_q[chan] == 3'(CHAN_IDLE)) ||
                (u_ctrl.state_q[chan] == 3'(CHAN_HALTED)));
        assert (($signed(
            u_ctrl.lag_q[chan]
        ) >= -1) && ($signed(
            u_ctrl.lag_q[chan]
        ) < $signed(
            LagSW'(LagOverrun)
        )));
        for (int engine = 0; engine < NumEngines; engine++) begin
          assert (!running[engine][chan] || (u_ctrl.state_q[chan] == 3'(CHAN_HALTED)) ||
                  (engine_sel[chan] == (engine != 0)));
        end

        // Our view of the commit
        assert (!armed_q[chan] || pending_q[chan]);
        assert (!(pending_q[chan] && window_q[chan]));
        assert (!(pending_q[chan] && rollback_q[chan]));
        assert (!(window_q[chan] && rollback_q[chan]));
        assert (!(scope_q[chan] && rollback_q[chan]));
        assert (!scope_q[chan] || pending_q[chan] || done_q[chan]);
        assert (!pending_q[chan] || scope_q[chan]);
        assert (!scope_q[chan] || (u_ctrl.state_q[chan] == 3'(CHAN_TRACKING)) || kept_q[chan]);
        assert (!window_q[chan] || (u_ctrl.state_q[chan] == 3'(CHAN_TRACKING)));
        assert (!(pending_q[chan] && !armed_q[chan]) ||
                (u_ctrl.hold_q[chan] && (u_ctrl.hold_kind_q[chan] == HOLD_COMMIT)));
        assert (!done_q[chan] || !pending_q[chan] || armed_q[chan]);
        assert (!(done_q[chan] && pending_q[chan]) || completing_q[chan] || complete[chan]);
        assert (!(completing_q[chan] && complete[chan]));
        assert (!pending_q[chan] || !armed_q[chan] || done_q[chan] || !at_least(
            base_q[chan], target_q[chan]
        ));
        assert (!pending_q[chan] || !armed_q[chan] || done_q[chan] || at_least(
            base_q[chan] + PeriodW'(TargetMax), target_q[chan]
        ));
        assert (!dumped_q[chan] || !scope_q[chan] || done_q[chan] || at_least(
            base_q[chan] + 1'b1, target_q[chan]
        ));
        assert (!dumped_q[chan] || armed_q[chan] || !pending_q[chan]);
        assert (!(scope_q[chan] && done_q[chan]) || (at_least(
            base_q[chan], target_q[chan]
        ) && at_least(
            target_q[chan] + PeriodW'(AdvanceMax), base_q[chan]
        )));
        assert (!completing_q[chan] || done_q[chan] || !pending_q[chan]);
        assert (!(pending_q[chan] || (scope_q[chan] && done_q[chan])) ||
                (active[chan] == (old_bank_q[chan] != ((done_q[chan] &&
                                                        !(completing_q[chan] && pending_q[chan])) ||
                                                       (complete[chan] && kept_q[chan])))));
        assert (switched[chan] == (dumped_q[chan] && !done_q[chan] && pending_q[chan] &&
                                   armed_q[chan]) ||
                (switched[chan] && !pending_q[chan]));
        assert (!switched[chan] || (dumped_q[chan] && !done_q[chan]));
        assert (u_ctrl.complete_q[chan] == complete[chan]);
        assert (!complete[chan] || !scope_q[chan] || (done_q[chan] && pending_q[chan]) ||
                (kept_q[chan] && pending_q[chan]));

        // A kept halt against the scheduler's own view of it
        assert (u_ctrl.switch_flight_q[chan] == switch_out[chan]);
        assert (u_ctrl.kept_q[chan] == (kept_q[chan] && !complete[chan]));
        assert (!kept_q[chan] || (pending_q[chan] && armed_q[chan] && scope_q[chan]));
        assert (!kept_q[chan] || (u_ctrl.state_q[chan] == 3'(CHAN_HALTED)));
        assert (!kept_q[chan] || !window_q[chan]);
        assert (!u_ctrl.armed_q[chan] || !refuse[chan]);
        assert (completing_q[chan] ==
                ((complete_valid[0] && (complete_chan[0] == ChanW'(chan))) ||
                 (complete_valid[1] && (complete_chan[1] == ChanW'(chan)))));
        if (armed[chan]) begin
          assert (u_commit.g_table[0].u_table.g_flops.mem[chan] ==
                  {target_q[chan], target_sec_q[chan]});
          assert (u_commit.g_table[1].u_table.g_flops.mem[chan] ==
                  {target_q[chan], target_sec_q[chan]});
        end
      end
      if (accept_valid) begin
        assert (accept_chan < ChanW'(Channels));
        assert (!refuse[accept_chan[1:0]]);
        assert (u_ctrl.hold_q[accept_chan[1:0]] &&
                (u_ctrl.hold_kind_q[accept_chan[1:0]] == HOLD_COMMIT));
        assert (u_ctrl.state_q[accept_chan[1:0]] == 3'(CHAN_TRACKING));
      end
    end
  end

  // Reach a completed commit, with and without a burst between the switch
  // dump and the completing write-back
  always_comb begin
    if (rst_n) begin
      cover (completing_q[0] && armed[0] && !halt[0]);
      cover (complete[0] && kept_q[0] && !done_q[0]);
      cover (halt_end[0] && kept_q[0]);
      cover (issue[1] && (pick_chan[1] == '0) && armed[0] && dumped_q[0] &&
            !bank_engine_q[0][old_bank_q[0]]);
    end
  end

endmodule
