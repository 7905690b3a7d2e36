// Proof harness: scheduler control and picks at four channels, engines abstracted
module lfg_chan_sched_service_formal
  import lfg_pkg::*;
  import lfg_chan_sched_pkg::*;
(
    input logic                                      clk,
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
  localparam int unsigned PrefetchMax = 3;
  localparam int unsigned BurstMax = 4;
  localparam int unsigned RetireMax = 3;
  // One slot is a prefetch, an acceptance and a burst; the latency covers the
  // pick, the write-back and the retires of the channel's own last burst
  localparam int unsigned SlotCycles = PrefetchMax + BurstMax + 2;
  localparam int unsigned LatencyCycles = 2 * SlotCycles + RetireMax * 2 + 4;
  localparam int unsigned Bound = Channels * SlotCycles + LatencyCycles;

  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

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
  logic [NumEngines-1:0][2:0] pf_timer;
  logic [NumEngines-1:0] run_busy;
  logic [NumEngines-1:0][ChanW-1:0] run_chan;
  logic [NumEngines-1:0][2:0] run_timer;
  logic [NumEngines-1:0] pf_done;
  logic [NumEngines-1:0] run_done;

  always_comb begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      take[engine] = !pf_busy[engine] && !pick_valid[engine] && !issue[engine];
      pf_done[engine] = pf_busy[engine] && !run_busy[engine] &&
          (prefetch_end[engine] || (pf_timer[engine] == 3'(PrefetchMax)));
      run_done[engine] = run_busy[engine] &&
          (burst_end[engine] || (run_timer[engine] == 3'(BurstMax)));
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
        end else if (pf_busy[engine] && pf_timer[engine] != 3'(PrefetchMax)) begin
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

  // Abstract loop processor: retires the lowest channel with events due, at
  // the latest RetireMax cycles after they became due
  logic [Channels-1:0][2:0] owed;
  logic [2:0] retire_wait;
  logic any_owed;
  logic [ChanW-1:0] owed_chan;

  always_comb begin
    any_owed  = 1'b0;
    owed_chan = '0;
    for (int chan = Channels - 1; chan >= 0; chan--) begin
      if (owed[chan] != '0) begin
        any_owed  = 1'b1;
        owed_chan = ChanW'(chan);
      end
    end
    retire_valid = any_owed && (retire_now || (retire_wait == 3'(RetireMax)));
    retire_chan  = owed_chan;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
      retire_wait <= '0;
    end else begin
      retire_wait <= (retire_valid || !any_owed) ? '0 : retire_wait + 1'b1;
      for (int chan = 0; chan < Channels; chan++) begin
        owed[chan] <= owed[chan] + ((wb_valid[0] && wb_chan[0] == ChanW'(chan)) ? 3'(wb_events[0]) : 3'd0)
            + ((wb_valid[1] && wb_chan[1] == ChanW'(chan)) ? 3'(wb_events[1]) : 3'd0)
            - 3'(retire_valid && retire_chan == ChanW'(chan));
      end
    end
  end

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
      .snap_done_valid  (1'b0),
      .snap_done_chan   ('0),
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
      .flip_chan        ()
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

  // Properties
  logic [NumEngines-1:0][Channels-1:0][7:0] waited;

  always_ff @(posedge clk) begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      for (int chan = 0; chan < Channels; chan++) begin
        if (!rst_n || !ready[engine][chan] ||
            (issue[engine] && pick_chan[engine] == ChanW'(chan))) begin
          waited[engine][chan] <= '0;
        end else if (waited[engine][chan] != '1) begin
          waited[engine][chan] <= waited[engine][chan] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert ((inflight[0] & inflight[1]) == '0);
      for (int engine = 0; engine < NumEngines; engine++) begin
        for (int chan = 0; chan < Channels; chan++) begin
          assert (waited[engine][chan] <= 8'(Bound));
        end
      end
    end
  end

endmodule
