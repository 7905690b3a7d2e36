// Proof harness: scheduler control and picks at four channels, engines abstracted
module lfg_chan_sched_service_formal
  import lfg_pkg::*;
  import lfg_chan_sched_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_in,
    input logic        [           3:0]              engine_choice,
    input logic                                      blk_done,
    input logic        [NumEngines-1:0]              prefetch_end,
    input logic        [NumEngines-1:0]              burst_end,
    input logic        [NumEngines-1:0][EventsW-1:0] burst_events,
    input logic                                      retire_now,
    input logic                                      stamp_req,
    input stamp_kind_e                               stamp_kind,
    input logic        [     ChanW-1:0]              stamp_chan,
    input logic                                      start_valid,
    input logic        [     ChanW-1:0]              start_chan,
    input logic                                      release_valid,
    input logic        [     ChanW-1:0]              release_chan
);

  localparam int unsigned Channels = 4;
  // A burst takes at most 64 cycles and a prefetch at most 51, and either
  // may end early
  localparam int unsigned PrefetchMax = 50;
  localparam int unsigned BurstMax = 63;
  localparam int unsigned TimerW = 7;
  localparam int unsigned RetireMax = 3;

  // Resets come at any time after the first cycle
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q && rst_in;

  // Engine choice is free but fixed after reset
  logic [Channels-1:0] engine_sel;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_sel <= engine_choice;
    end
  end

  logic [NumEngines-1:0] pick_valid;
  logic [NumEngines-1:0][ChanW-1:0] pick_chan;
  logic [NumEngines-1:0] issue;
  logic [NumEngines-1:0][LagSW-1:0] issue_lag;
  logic [NumEngines-1:0][Channels-1:0] ready;
  logic [NumEngines-1:0][Channels-1:0] inflight;
  logic [NumEngines-1:0] take;
  logic [NumEngines-1:0] wb_valid;
  logic [NumEngines-1:0][ChanW-1:0] wb_chan;
  logic [NumEngines-1:0][EventsW-1:0] wb_events;
  logic retire_valid;
  logic [ChanW-1:0] retire_chan;
  logic [Channels-1:0][EvtCountW-1:0] evt_count;

  // Abstract prefetch and engine per engine
  logic [NumEngines-1:0] pf_busy;
  logic [NumEngines-1:0][ChanW-1:0] pf_chan;
  logic [NumEngines-1:0][TimerW-1:0] pf_timer;
  logic [NumEngines-1:0] run_busy;
  logic [NumEngines-1:0][ChanW-1:0] run_chan;
  logic [NumEngines-1:0][TimerW-1:0] run_timer;
  logic [NumEngines-1:0] pf_done;
  logic [NumEngines-1:0] run_done;

  always_comb begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      take[engine] = !pf_busy[engine] && !pick_valid[engine] && !issue[engine];
      pf_done[engine] = pf_busy[engine] && !run_busy[engine] &&
          (prefetch_end[engine] || (pf_timer[engine] == TimerW'(PrefetchMax)));
      run_done[engine] = run_busy[engine] &&
          (burst_end[engine] || (run_timer[engine] == TimerW'(BurstMax)));
      wb_valid[engine] = run_done[engine];
      wb_chan[engine] = run_chan[engine];
      wb_events[engine] = (burst_events[engine] == 2'd3) ? 2'd2 : burst_events[engine];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pf_busy   <= '0;
      run_busy  <= '0;
      pf_timer  <= '0;
      run_timer <= '0;
    end else begin
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (issue[engine]) begin
          pf_busy[engine]  <= 1'b1;
          pf_chan[engine]  <= pick_chan[engine];
          pf_timer[engine] <= '0;
        end else if (pf_done[engine]) begin
          pf_busy[engine] <= 1'b0;
        end else if (pf_busy[engine] && pf_timer[engine] != TimerW'(PrefetchMax)) begin
          pf_timer[engine] <= pf_timer[engine] + 1'b1;
        end
        if (pf_done[engine]) begin
          run_busy[engine]  <= 1'b1;
          run_chan[engine]  <= pf_chan[engine];
          run_timer[engine] <= '0;
        end else if (run_done[engine]) begin
          run_busy[engine] <= 1'b0;
        end else if (run_busy[engine]) begin
          run_timer[engine] <= run_timer[engine] + 1'b1;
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

  lfg_chan_sched_ctrl #(
      .Channels(Channels)
  ) u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .blk_done         (blk_done),
      .blk_num          ('0),
      .blk_slot         ('0),
      .time_lost        (1'b0),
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
      .wb_land          (wb_valid),
      .wb_land_chan     (wb_chan),
      .retire_valid     (retire_valid),
      .retire_chan      (retire_chan),
      .stamp_req        (stamp_req),
      .stamp_kind       (stamp_kind),
      .stamp_chan       (stamp_chan),
      .stamp_ack        (),
      .stamp_err        (),
      .stamp_block      (),
      .ctx_lock         ('0),
      .parked           (),
      .start_valid      (start_valid),
      .start_chan       (start_chan),
      .release_valid    (release_valid),
      .release_chan     (release_chan),
      .commit_req       (1'b0),
      .commit_chan      ('0),
      .commit_guarded   (1'b0),
      .commit_band_ok   (1'b0),
      .commit_ack       (),
      .commit_err       (),
      .refuse_commit    ('0),
      .refuse_restore   ('0),
      .slot_free        (1'b0),
      .armed            ('0),
      .switched         ('0),
      .accept_valid     (),
      .accept_chan      (),
      .accept_guarded   (),
      .accept_block     (),
      .commit_parked    (),
      .arm_valid        (1'b0),
      .arm_chan         ('0),
      .complete_valid   ('0),
      .complete_chan    ('0),
      .complete         (),
      .rb_hold_valid    (1'b0),
      .rb_hold_chan     ('0),
      .rb_block_valid   (),
      .rb_block_chan    (),
      .rb_block         (),
      .rb_release_valid (1'b0),
      .rb_release_chan  ('0),
      .halt_out         (),
      .halt_cause       (),
      .halt_keep        (),
      .halt_end         (),
      .commit_cause_set ('0),
      .stop_valid       (1'b0),
      .stop_chan        ('0),
      .lock_lost_valid  (1'b0),
      .lock_lost_chan   ('0),
      .cause_clear_valid(1'b0),
      .cause_clear_chan ('0),
      .cause_clear_bits ('0),
      .state            (),
      .lag              (),
      .causes           (),
      .active           (),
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

  // Service bound. Per engine, the gap counts cycles without an issue while
  // any channel is ready, and for every channel, passed counts the other
  // channels issued and waited the cycles since it became ready. Round robin
  // lets at most the other channels of the engine pass, so the wait stays
  // below one gap per channel on the engine. A pick whose channel has just
  // halted for overrun is cancelled and costs two cycles, and each channel
  // can do that at most once in a gap, since it comes back with a lag far
  // below the overrun lag.
  localparam int unsigned CountW = 10;
  localparam int unsigned WideW = 2 * CountW;
  localparam int unsigned BaseGap = BurstMax + 3;
  localparam int unsigned CancelCost = 2;
  localparam int unsigned SpecSlot = 68;
  localparam int unsigned SpecLatency = 200;

  logic [NumEngines-1:0][  CountW-1:0]             gap;
  logic [NumEngines-1:0][  CountW-1:0]             gap_max;
  logic [NumEngines-1:0][  CountW-1:0]             remaining;
  logic [NumEngines-1:0][Channels-1:0]             cancelled;
  logic [NumEngines-1:0][  CountW-1:0]             cancels;
  logic [NumEngines-1:0][Channels-1:0][CountW-1:0] waited;
  logic [NumEngines-1:0][Channels-1:0][CountW-1:0] passed;
  logic [NumEngines-1:0][  CountW-1:0]             on_engine;
  logic [NumEngines-1:0][   WideW-1:0]             bound;
  logic [NumEngines-1:0][   ChanW-1:0]             pointer;

  assign pointer[0] = g_pick[0].u_pick.pointer_q;
  assign pointer[1] = g_pick[1].u_pick.pointer_q;

  // Channels of the engine that the pointer reaches before the given one
  function automatic logic [CountW-1:0] ahead(input logic engine, input logic [ChanW-1:0] from,
                                              input int unsigned chan);
    logic [CountW-1:0] count;
    logic [1:0] target;
    count  = '0;
    target = 2'(ChanW'(chan) - from);
    for (int other = 0; other < Channels; other++) begin
      if ((other != chan) && (engine_sel[other] == engine) &&
          (2'(ChanW'(other) - from) < target)) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  // Cycles until the next pick at the latest, from the engine's state
  always_comb begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      remaining[engine] = '0;
      if (!pick_valid[engine]) begin
        remaining[engine] = CountW'(1);
        if (pf_busy[engine]) begin
          remaining[engine] = CountW'(PrefetchMax) - CountW'(pf_timer[engine]) + CountW'(2);
          if (run_busy[engine] && (CountW'(BurstMax) - CountW'(run_timer[engine]) + CountW'(3) >
                                   remaining[engine])) begin
            remaining[engine] = CountW'(BurstMax) - CountW'(run_timer[engine]) + CountW'(3);
          end
        end
      end
    end
  end

  always_comb begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      on_engine[engine] = '0;
      cancels[engine]   = '0;
      for (int chan = 0; chan < Channels; chan++) begin
        on_engine[engine] = on_engine[engine] + CountW'(engine_sel[chan] == (engine != 0));
        cancels[engine]   = cancels[engine] + CountW'(cancelled[engine][chan]);
      end
      gap_max[engine] = CountW'(BaseGap) + CountW'(CancelCost) * on_engine[engine];
      bound[engine]   = WideW'(on_engine[engine]) * (WideW'(gap_max[engine]) + 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (!rst_n || issue[engine] || (ready[engine] == '0)) begin
        gap[engine]       <= '0;
        cancelled[engine] <= '0;
      end else begin
        if (gap[engine] != '1) begin
          gap[engine] <= gap[engine] + 1'b1;
        end
        if (pick_valid[engine] && (pick_chan[engine] < ChanW'(Channels))) begin
          cancelled[engine][pick_chan[engine][1:0]] <= 1'b1;
        end
      end
      for (int chan = 0; chan < Channels; chan++) begin
        if (!rst_n || !ready[engine][chan] ||
            (issue[engine] && pick_chan[engine] == ChanW'(chan))) begin
          waited[engine][chan] <= '0;
          passed[engine][chan] <= '0;
        end else begin
          if (waited[engine][chan] != '1) begin
            waited[engine][chan] <= waited[engine][chan] + 1'b1;
          end
          if (issue[engine] && (passed[engine][chan] != '1)) begin
            passed[engine][chan] <= passed[engine][chan] + 1'b1;
          end
        end
      end
    end
  end

  // Invariants of the control fields and of the abstract engines, which
  // close the induction
  always_comb begin
    if (rst_n) begin
      for (int engine = 0; engine < NumEngines; engine++) begin
        assert (pf_timer[engine] <= TimerW'(PrefetchMax));
        assert (run_timer[engine] <= TimerW'(BurstMax));
        assert (pick_chan[engine] < ChanW'(Channels));
        assert (pointer[engine] < ChanW'(Channels));
        assert (!pick_valid[engine] || !pf_busy[engine]);
        assert (!(pf_busy[engine] && run_busy[engine]) || (pf_chan[engine] != run_chan[engine]));
        for (int chan = 0; chan < Channels; chan++) begin
          assert (inflight[engine][chan] ==
                  ((pf_busy[engine] && (pf_chan[engine] == ChanW'(chan))) ||
                   (run_busy[engine] && (run_chan[engine] == ChanW'(chan)))));
          assert (!inflight[engine][chan] || (engine_sel[chan] == (engine != 0)));
          assert (!inflight[engine][chan] || (owed[chan] == '0));
          assert (!ready[engine][chan] || (engine_sel[chan] == (engine != 0)));
          if (cancelled[engine][chan]) begin
            assert (engine_sel[chan] == (engine != 0));
            assert ($signed(u_ctrl.lag_q[chan]) <= $signed({2'b00, gap[engine]}));
          end
        end
      end
      assert (retire_wait <= 3'(RetireMax));
      for (int chan = 0; chan < Channels; chan++) begin
        assert (evt_count[chan] == owed[chan]);
        assert (owed[chan] <= 3'd2);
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
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert ((inflight[0] & inflight[1]) == '0);
      for (int engine = 0; engine < NumEngines; engine++) begin
        assert (gap[engine] <= gap_max[engine]);
        assert (WideW'(gap[engine]) + WideW'(remaining[engine]) <=
                WideW'(BaseGap) + WideW'(CancelCost) * WideW'(cancels[engine]));
        for (int chan = 0; chan < Channels; chan++) begin
          if (engine_sel[chan] == (engine != 0)) begin
            // The bound itself, and the specification's bound
            assert (WideW'(waited[engine][chan]) < bound[engine]);
            assert (WideW'(waited[engine][chan]) <
                    WideW'(on_engine[engine]) * WideW'(SpecSlot) + WideW'(SpecLatency));

            // Steps to it, which close the induction
            assert (WideW'(waited[engine][chan]) <=
                    WideW'(passed[engine][chan]) * (WideW'(gap_max[engine]) + 1'b1) +
                    WideW'(gap[engine]));
            assert (WideW'(passed[engine][chan]) + WideW'(ahead(
                engine != 0, pointer[engine], chan
            )) < WideW'(on_engine[engine]));
          end else begin
            assert (waited[engine][chan] == '0);
          end
        end
      end
    end
  end

endmodule
