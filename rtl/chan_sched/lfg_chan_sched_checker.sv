// Assertions on the channel scheduler, bound into lfg_chan_sched
module lfg_chan_sched_checker
  import lfg_pkg::*;
  import lfg_chan_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Control and context
    input logic [ NumEngines-1:0][NumChannels-1:0] inflight,
    input logic [ NumEngines-1:0][NumChannels-1:0] ready,
    input logic [ NumEngines-1:0]                  issue,
    input logic [ NumEngines-1:0][      ChanW-1:0] pick_chan,
    input logic [ NumEngines-1:0]                  wb_land,
    input logic [ NumEngines-1:0][      ChanW-1:0] wb_land_chan,
    input logic [NumChannels-1:0][  EvtCountW-1:0] evt_count,
    input logic [NumChannels-1:0][      LagSW-1:0] lag,
    input logic [NumChannels-1:0][            2:0] chan_state,
    input logic [NumChannels-1:0]                  engine_sel,
    input logic [ NumEngines-1:0]                  eng_wr_wb,
    input logic                                    eng_wr_seq,
    input logic                                    loop_wr_upd,
    input logic                                    loop_wr_seq,

    // Engines
    input logic        [NumEngines-1:0]            desc_valid,
    input logic        [NumEngines-1:0]            desc_ready,
    input burst_desc_t [NumEngines-1:0]            desc,
    input logic        [NumEngines-1:0]            engine_busy,
    input logic        [NumEngines-1:0]            wb_valid,
    input logic        [NumEngines-1:0][ChanW-1:0] wb_chan,

    // Window generators and ring ports
    input logic      [NumEngines-1:0]                chip_req_valid,
    input logic      [NumEngines-1:0]                chip_req_ready,
    input chip_req_t [NumEngines-1:0]                chip_req,
    input logic      [NumEngines-1:0]                chip_rsp_valid,
    input logic      [NumEngines-1:0]                ring_req,
    input logic      [NumEngines-1:0]                ring_gnt,
    input logic      [NumEngines-1:0][RingAddrW-1:0] ring_addr,
    input logic      [NumEngines-1:0]                ring_rvalid,
    input logic      [NumEngines-1:0]                ring_two_bit,

    // Sequencer and register bus
    input logic stamp_req,
    input logic stamp_ack,
    input logic wr_req,
    input logic wr_ack,
    input logic rd_req,
    input logic rd_valid,
    input logic reg_req,
    input logic reg_ack,

    // Commit state
    input logic [NumChannels-1:0]                 active,
    input logic [NumChannels-1:0]                 armed,
    input logic [ NumEngines-1:0][3:0][ChanW-1:0] fifo_chan,
    input logic [ NumEngines-1:0][1:0]            fifo_head,
    input logic [ NumEngines-1:0][3:0]            fifo_sw,
    input logic                                   arm_valid,
    input logic [      ChanW-1:0]                 arm_chan,
    input logic [    PeriodW-1:0]                 arm_period,
    input logic [    SecIdxW-1:0]                 arm_sec,
    input logic [ NumEngines-1:0]                 complete_valid,
    input logic [ NumEngines-1:0][ChanW-1:0]      complete_chan,
    input logic                                   rb_release_valid,
    input logic [      ChanW-1:0]                 rb_release_chan,
    input logic                                   start_valid,
    input logic [      ChanW-1:0]                 start_chan,
    input logic [NumChannels-1:0]                 halt,
    input logic [NumChannels-1:0][           2:0] halt_cause,
    input logic [ NumEngines-1:0]                 wb_sw_dump,
    input chan_cfg_t [NumChannels-1:0]            bank0,
    input chan_cfg_t [NumChannels-1:0]            bank1,

    // Cover points only
    input logic [NumEngines-1:0][EventsW-1:0]     wb_events,
    input logic                                   accept_valid,
    input logic [     ChanW-1:0]                  accept_chan,
    input logic [     ChanW-1:0]                  wr_chan,
    input logic                                   wr_start
);

  localparam int unsigned SlotCycles = 68;
  localparam int unsigned LatencyCycles = 200;
  localparam int unsigned WaitW = 20;
  localparam int unsigned RegTimeout = 64;
  localparam logic [LagSW-1:0] LagMax = LagSW'(LagOverrun);

  // The testbench reads this count, so an assertion failure also fails the test
  int unsigned failures = 0;
  logic [NumEngines-1:0] refused;

  // One channel is never in flight on both engines
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (inflight[0] & inflight[1]) == '0)
  else begin
    failures++;
    $error("channel in flight on both engines");
  end

  // One writer per part of the context in any cycle
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0({eng_wr_wb, eng_wr_seq}))
  else begin
    failures++;
    $error("engine-state RAM has two writers in one cycle");
  end

  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0({loop_wr_upd, loop_wr_seq}))
  else begin
    failures++;
    $error("loop-word RAM has two writers in one cycle");
  end

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    // No dump mixes configurations: a descriptor carries the active bank, and
    // the switch exactly while the channel's commit is armed, into the other
    // bank. A halt leaves the commit armed while a burst with the switch is in
    // flight, so this holds for a descriptor that waits in the prefetch slot
    // at the halt too.
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        desc_valid[engine] && desc_ready[engine] |->
        (desc[engine].bank == active[desc[engine].chan]) &&
        (desc[engine].sw.valid == armed[desc[engine].chan]) &&
        (!desc[engine].sw.valid || (desc[engine].sw.bank != desc[engine].bank)) &&
        (desc[engine].sw.valid || ((desc[engine].sw_rate == RATE_SAME) &&
                                   (desc[engine].sw_code_fw == '0) &&
                                   (desc[engine].sw_spacing == '0) && !desc[engine].sw_boc &&
                                   (desc[engine].sw == '0))))
    else begin
      failures++;
      $error("engine %0d descriptor of channel %0d disagrees with its commit state", engine,
             desc[engine].chan);
    end

    // Write-backs come in the order the engine took the descriptors
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        wb_valid[engine] |-> (fifo_chan[engine][fifo_head[engine]] == wb_chan[engine]))
    else begin
      failures++;
      $error("engine %0d write-back of channel %0d out of order", engine, wb_chan[engine]);
    end

    // Write-backs come only for a burst in flight on that engine
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        wb_valid[engine] |-> (wb_chan[engine] < ChanW'(NumChannels)) &&
                             inflight[engine][wb_chan[engine]])
    else begin
      failures++;
      $error("engine %0d write-back for channel %0d not in flight", engine, wb_chan[engine]);
    end

    // An issued channel is not in flight anywhere
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        issue[engine] |-> !inflight[0][pick_chan[engine]] && !inflight[1][pick_chan[engine]])
    else begin
      failures++;
      $error("engine %0d issued channel %0d while in flight", engine, pick_chan[engine]);
    end

    // Descriptor handshake
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        desc_valid[engine] && !desc_ready[engine] |=> desc_valid[engine] && $stable(
        desc[engine]
    ))
    else begin
      failures++;
      $error("engine %0d descriptor dropped or changed before acceptance", engine);
    end

    // Window request handshake and one request outstanding
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        chip_req_valid[engine] && !chip_req_ready[engine] |=>
        chip_req_valid[engine] && $stable(
        chip_req[engine]
    ))
    else begin
      failures++;
      $error("engine %0d window request dropped or changed", engine);
    end

    // Ring reads hold the address until granted
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        ring_req[engine] && !ring_gnt[engine] |=> ring_req[engine] && $stable(
        ring_addr[engine]
    ))
    else begin
      failures++;
      $error("engine %0d ring read dropped or changed", engine);
    end

    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ring_req[engine] |->
        ring_addr[engine] < RingAddrW'(RingWords))
    else begin
      failures++;
      $error("engine %0d ring address out of the ring", engine);
    end

    // Width of a block, shared by its eight words and copied to the descriptor
    logic [WordInBlockW-1:0] ring_word;
    logic                    block_two_bit;
    always_ff @(posedge clk) begin
      if (rst_n !== 1'b1) begin
        ring_word <= '0;
      end else if (ring_rvalid[engine]) begin
        ring_word <= ring_word + 1'b1;
      end
      if (ring_rvalid[engine] && (ring_word == '0)) begin
        block_two_bit <= ring_two_bit[engine];
      end
    end

    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        ring_rvalid[engine] && (ring_word != '0) |-> ring_two_bit[engine] == block_two_bit)
    else begin
      failures++;
      $error("engine %0d ring words of one block differ in width", engine);
    end

    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        desc_valid[engine] |-> desc[engine].two_bit == block_two_bit)
    else begin
      failures++;
      $error("engine %0d descriptor width differs from its block's", engine);
    end

    logic [1:0] chip_outstanding;
    always_ff @(posedge clk) begin
      if (rst_n !== 1'b1) begin
        chip_outstanding <= '0;
      end else begin
        chip_outstanding <= chip_outstanding + 2'(chip_req_valid[engine] && chip_req_ready[engine])
            - 2'(chip_rsp_valid[engine]);
      end
    end

    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        chip_rsp_valid[engine] |-> chip_outstanding != '0)
    else begin
      failures++;
      $error("engine %0d window response without a request", engine);
    end

    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) chip_outstanding <= 2'd1)
    else begin
      failures++;
      $error("engine %0d has more than one window request outstanding", engine);
    end

    // Service bound: a ready channel issues within (channels on its engine) x 68 + 200 cycles.
    // Cycles in which an idle engine refuses a finished descriptor are the engine's
    // doing and are not counted. A channel is owed the largest bound seen while it
    // waits, because a halt of other channels shortens the bound at once but the wait
    // only later. Readiness is the live ready vector, since the registered copy that
    // feeds the picker stays set for a cycle after a halt.
    assign refused[engine] = desc_valid[engine] && !desc_ready[engine] && !engine_busy[engine];

    logic [WaitW-1:0] bound;
    always_comb begin
      bound = WaitW'(LatencyCycles);
      for (int chan = 0; chan < NumChannels; chan++) begin
        if ((engine_sel[chan] == 1'(engine)) && ((chan_state[chan] == CHAN_STARTING) ||
                                                 (chan_state[chan] == CHAN_TRACKING))) begin
          bound = bound + WaitW'(SlotCycles);
        end
      end
    end

    for (genvar chan = 0; chan < NumChannels; chan++) begin : g_chan
      logic [WaitW-1:0] waited;
      logic [WaitW-1:0] owed;
      always_ff @(posedge clk) begin
        if (!rst_n || !ready[engine][chan] ||
            (issue[engine] && (pick_chan[engine] == ChanW'(chan)))) begin
          waited <= '0;
          owed   <= '0;
        end else begin
          if ((waited != '1) && !refused[engine]) begin
            waited <= waited + 1'b1;
          end
          if (bound > owed) begin
            owed <= bound;
          end
        end
      end

      assert property (@(posedge clk) disable iff (rst_n !== 1'b1) waited <= owed)
      else begin
        failures++;
        $error("channel %0d ready on engine %0d for %0d cycles, bound %0d", chan, engine,
               $sampled(waited), $sampled(owed));
      end

      // In-flight flags are set only by an issue and cleared only by a landed write-back
      assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $rose(
          inflight[engine][chan]
      ) |-> $past(
          issue[engine] && (pick_chan[engine] == ChanW'(chan))
      ))
      else begin
        failures++;
        $error("channel %0d in flight without an issue", chan);
      end

      assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $fell(
          inflight[engine][chan]
      ) |-> $past(
          wb_land[engine] && (wb_land_chan[engine] == ChanW'(chan))
      ))
      else begin
        failures++;
        $error("channel %0d left flight without a write-back", chan);
      end
    end
  end

  // Commit state across bursts. Each channel keeps the target of its last
  // arming, whether its switch dump has been written back, and whether its
  // commit has completed with no burst handed over since.
  logic [NumChannels-1:0][PeriodW-1:0] target;
  logic [NumChannels-1:0][SecIdxW-1:0] target_sec;
  logic [NumChannels-1:0]              dumped;
  logic [NumChannels-1:0]              completed;
  logic [NumChannels-1:0]              flip_due;

  // Halts of an armed commit. A burst issued with the switch is outstanding
  // until its write-back. A halt at or after the issue of the burst that holds
  // the switch dump must complete the commit, any other halt must abort it,
  // and the outcome is known once no burst with the switch is outstanding.
  logic [NumChannels-1:0]              switch_out;
  logic [NumChannels-1:0]              halt_wait;
  logic [NumChannels-1:0]              halt_switch;
  logic [NumChannels-1:0]              old_bank;
  logic [NumChannels-1:0]              issued_now;
  logic [NumChannels-1:0]              switch_dump_now;

  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      issued_now[chan] = 1'b0;
      switch_dump_now[chan] = 1'b0;
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (issue[engine] && (pick_chan[engine] == ChanW'(chan))) begin
          issued_now[chan] = 1'b1;
        end
        if (wb_valid[engine] && (wb_chan[engine] == ChanW'(chan)) && wb_sw_dump[engine] &&
            fifo_sw[engine][fifo_head[engine]]) begin
          switch_dump_now[chan] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      switch_out  <= '0;
      halt_wait   <= '0;
      halt_switch <= '0;
      old_bank    <= '0;
    end else begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (arm_valid && (arm_chan == ChanW'(chan))) begin
          old_bank[chan] <= active[chan];
        end
        if (issued_now[chan] && armed[chan]) begin
          switch_out[chan] <= 1'b1;
        end else begin
          for (int engine = 0; engine < NumEngines; engine++) begin
            if (wb_valid[engine] && (wb_chan[engine] == ChanW'(chan))) begin
              switch_out[chan] <= 1'b0;
            end
          end
        end
        if (!armed[chan]) begin
          halt_wait[chan]   <= 1'b0;
          halt_switch[chan] <= 1'b0;
        end else if (halt[chan] && !halt_wait[chan]) begin
          halt_wait[chan]   <= 1'b1;
          halt_switch[chan] <= dumped[chan] || switch_dump_now[chan];
        end else if (halt_wait[chan] && switch_dump_now[chan]) begin
          halt_switch[chan] <= 1'b1;
        end
      end
    end
  end

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_halt
    // The outcome shows when the switch is dropped
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        $fell(armed[chan]) && halt_wait[chan] |->
        ((active[chan] != old_bank[chan]) == halt_switch[chan]))
    else begin
      failures++;
      $error("channel %0d halted commit ended with bank %0d against the switch burst's issue",
             chan, active[chan]);
    end

    // A halt never drops the switch while a burst with it is outstanding
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        $fell(armed[chan]) |-> !$past(switch_out[chan]))
    else begin
      failures++;
      $error("channel %0d switch dropped with a burst of it outstanding", chan);
    end
  end

  always_comb begin
    for (int chan = 0; chan < NumChannels; chan++) begin
      flip_due[chan] = (rb_release_valid && (rb_release_chan == ChanW'(chan))) ||
          (start_valid && (start_chan == ChanW'(chan))) ||
          (halt_wait[chan] && armed[chan] && !switch_out[chan] && halt_switch[chan]);
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (complete_valid[engine] && (complete_chan[engine] == ChanW'(chan)) && armed[chan]) begin
          flip_due[chan] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      dumped    <= '0;
      completed <= '0;
    end else begin
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (arm_valid && (arm_chan == ChanW'(chan))) begin
          target[chan]     <= arm_period;
          target_sec[chan] <= arm_sec;
        end
        for (int engine = 0; engine < NumEngines; engine++) begin
          if (wb_valid[engine] && (wb_chan[engine] == ChanW'(chan)) && wb_sw_dump[engine] &&
              fifo_sw[engine][fifo_head[engine]]) begin
            dumped[chan] <= 1'b1;
          end
          if (desc_valid[engine] && desc_ready[engine] && (desc[engine].chan == ChanW'(chan))) begin
            completed[chan] <= 1'b0;
          end
          if (complete_valid[engine] && (complete_chan[engine] == ChanW'(chan)) && armed[chan] &&
              !halt[chan]) begin
            completed[chan] <= 1'b1;
          end
        end
        if (!armed[chan]) begin
          dumped[chan] <= 1'b0;
        end
        if (halt[chan] || (start_valid && (start_chan == ChanW'(chan)))) begin
          completed[chan] <= 1'b0;
        end
      end
    end
  end

  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_commit
    // The active bank flips only at a completing write-back, a rollback's
    // release or a start
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        $changed(active[chan]) |-> $past(flip_due[chan]))
    else begin
      failures++;
      $error("channel %0d active bank flipped without a completion, rollback or start", chan);
    end

    // Once per commit: the switch is dropped two cycles after the flip
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        $changed(active[chan]) && $past(armed[chan]) |-> ##1 !armed[chan])
    else begin
      failures++;
      $error("channel %0d still armed after its bank flip", chan);
    end
  end

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_commit_engine
    logic [ChanW-1:0] chan;
    logic [ChanW-1:0] issue_chan;
    assign chan       = desc[engine].chan;
    assign issue_chan = pick_chan[engine];

    // Switch fields of the channel's arming, and the burst starts before p_t
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        desc_valid[engine] && desc_ready[engine] && desc[engine].sw.valid |->
        (desc[engine].sw.period == target[chan]) && (desc[engine].sw.sec == target_sec[chan]) &&
        $signed(desc[engine].st.code.period - desc[engine].sw.period) < 0)
    else begin
      failures++;
      $error("engine %0d switch of channel %0d disagrees with its arming", engine, chan);
    end

    // The first burst after a completion starts in p_t or later
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        desc_valid[engine] && desc_ready[engine] && completed[chan] |->
        !desc[engine].sw.valid && ($signed(desc[engine].st.code.period - target[chan]) >= 0))
    else begin
      failures++;
      $error("engine %0d burst of channel %0d after completion starts before p_t", engine, chan);
    end

    // Old bank's engine up to the switch dump, the new bank's after it
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        issue[engine] && armed[issue_chan] |->
        (1'(engine) == ((active[issue_chan] != dumped[issue_chan]) ? bank1[issue_chan].engine :
                                                                      bank0[issue_chan].engine)))
    else begin
      failures++;
      $error("engine %0d issued channel %0d against its commit's engine", engine, issue_chan);
    end
  end

  // Per-channel bounds
  for (genvar chan = 0; chan < NumChannels; chan++) begin : g_bounds
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ($signed(
        evt_count[chan]
    ) >= -2) && ($signed(
        evt_count[chan]
    ) <= 2))
    else begin
      failures++;
      $error("channel %0d event count %0d out of range", chan, $signed(evt_count[chan]));
    end

    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) ($signed(
        lag[chan]
    ) >= -1) && ($signed(
        lag[chan]
    ) <= $signed(
        LagMax
    )))
    else begin
      failures++;
      $error("channel %0d lag %0d out of range", chan, $signed(lag[chan]));
    end
  end

  // Sequencer handshakes
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) stamp_ack |-> stamp_req ##1 !stamp_ack)
  else begin
    failures++;
    $error("stamp answered without a request");
  end

  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) wr_ack |-> wr_req ##1 !wr_ack)
  else begin
    failures++;
    $error("context write answered without a request");
  end

  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) rd_valid |-> rd_req ##1 !rd_valid)
  else begin
    failures++;
    $error("context read answered without a request");
  end

  // Register bus answers within 64 cycles
  logic [6:0] reg_wait;
  always_ff @(posedge clk) begin
    if (!rst_n || !reg_req || reg_ack) begin
      reg_wait <= '0;
    end else begin
      reg_wait <= reg_wait + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) reg_wait < 7'(RegTimeout))
  else begin
    failures++;
    $error("register access not answered in %0d cycles", RegTimeout);
  end

  // Cover points. A commit completes where complete_valid meets an armed
  // channel, and in that cycle the active bank is still the old one. A burst
  // made a dump when it returned more events than its latch accounts for.
  logic      [NumChannels-1:0] burst_latch_q;
  logic      [NumChannels-1:0] accept_in_flight_q;
  logic      [ NumEngines-1:0] commit_done;
  chan_cfg_t [ NumEngines-1:0] cfg_old;
  chan_cfg_t [ NumEngines-1:0] cfg_new;
  logic      [ NumEngines-1:0] dump_wb;
  logic      [ NumEngines-1:0] commit_on_dump;
  logic      [ NumEngines-1:0] commit_in_dump_burst;
  logic      [ NumEngines-1:0] mode_change;
  logic      [ NumEngines-1:0] engine_change;
  logic      [ NumEngines-1:0] spacing_change;
  logic      [NumChannels-1:0] migrating;
  logic      [NumChannels-1:0] overrun;

  always_comb begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      commit_done[engine] = complete_valid[engine] &&
          (complete_chan[engine] < ChanW'(NumChannels)) && armed[complete_chan[engine]];
      cfg_old[engine] = active[complete_chan[engine]] ? bank1[complete_chan[engine]] :
          bank0[complete_chan[engine]];
      cfg_new[engine] = active[complete_chan[engine]] ? bank0[complete_chan[engine]] :
          bank1[complete_chan[engine]];
      mode_change[engine] = commit_done[engine] && (cfg_old[engine].mode != cfg_new[engine].mode);
      engine_change[engine] = commit_done[engine] &&
          (cfg_old[engine].engine != cfg_new[engine].engine);
      spacing_change[engine] = commit_done[engine] &&
          (cfg_old[engine].spacing != cfg_new[engine].spacing);
      dump_wb[engine] = wb_valid[engine] && (wb_chan[engine] < ChanW'(NumChannels)) &&
          (wb_events[engine] > EventsW'(burst_latch_q[wb_chan[engine]]));
      commit_on_dump[engine] = dump_wb[engine] && accept_valid && (accept_chan == wb_chan[engine]);
      commit_in_dump_burst[engine] = dump_wb[engine] && accept_in_flight_q[wb_chan[engine]];
    end
    for (int chan = 0; chan < NumChannels; chan++) begin
      migrating[chan] = armed[chan] && (bank0[chan].engine != bank1[chan].engine);
      overrun[chan]   = halt[chan] && (halt_cause[chan] == HaltOverrun);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      burst_latch_q      <= '0;
      accept_in_flight_q <= '0;
    end else begin
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (desc_valid[engine] && desc_ready[engine]) begin
          burst_latch_q[desc[engine].chan] <= desc[engine].latch;
        end
        if (wb_valid[engine] && (wb_chan[engine] < ChanW'(NumChannels))) begin
          accept_in_flight_q[wb_chan[engine]] <= 1'b0;
        end
      end
      if (accept_valid && (accept_chan < ChanW'(NumChannels)) &&
          (inflight[0][accept_chan] || inflight[1][accept_chan])) begin
        accept_in_flight_q[accept_chan] <= 1'b1;
      end
    end
  end

  c_commit_on_dump :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) commit_on_dump != '0);
  c_commit_in_dump_burst :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) commit_in_dump_burst != '0);
  c_change_mode_bpsk1 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (mode_change[0] && (cfg_new[0].mode == SIG_BPSK1)) ||
      (mode_change[1] && (cfg_new[1].mode == SIG_BPSK1)));
  c_change_mode_boc11 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (mode_change[0] && (cfg_new[0].mode == SIG_BOC11)) ||
      (mode_change[1] && (cfg_new[1].mode == SIG_BOC11)));
  c_change_mode_bpsk10 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (mode_change[0] && (cfg_new[0].mode == SIG_BPSK10)) ||
      (mode_change[1] && (cfg_new[1].mode == SIG_BPSK10)));
  c_change_engine_0_to_1 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (engine_change[0] && cfg_new[0].engine) || (engine_change[1] && cfg_new[1].engine));
  c_change_engine_1_to_0 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (engine_change[0] && !cfg_new[0].engine) || (engine_change[1] && !cfg_new[1].engine));
  c_change_spacing :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) spacing_change != '0);
  c_change_several_sched :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) (32'($countones(
      {mode_change[0], engine_change[0], spacing_change[0]}
  )) >= 2) || (32'($countones(
      {mode_change[1], engine_change[1], spacing_change[1]}
  )) >= 2));
  c_restore_during_migration :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      wr_req && wr_ack && !wr_start && (wr_chan < ChanW'(NumChannels)) &&
      ((migrating & ~(NumChannels'(1) << wr_chan)) != '0));
  // The halt clears the lag in the cycle it reaches the limit, so the lag never
  // reads 158 and we watch for a halt with the overrun cause instead
  c_overrun :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) overrun != '0);

endmodule
