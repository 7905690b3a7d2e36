// Channel scheduler: two engines time-shared over every tracking channel
//
// Per-channel lag counters count complete blocks, and each engine picks its
// next ready channel round robin and prefetches that burst one ahead while the
// current one runs. Requests from the sequencer and commits are stamped with
// B_eff and hold the channel before that block.
module lfg_chan_sched
  import lfg_pkg::*;
  import lfg_chan_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lfg_ring_rd_if.requester rd0,
    lfg_ring_rd_if.requester rd1,
    lfg_ring_status_if.dst   status,
    lfg_chip_if.requester    chip0,
    lfg_chip_if.requester    chip1,
    lfg_burst_if.sched       burst0,
    lfg_burst_if.sched       burst1,
    lfg_loop_upd_if.sched    upd,
    lfg_epoch_if.sched       epoch,
    lfg_ctx_if.sched         ctx,
    lfg_bank_if.sched        bank,
    lfg_reg_if.unit          reg_bus,
    lfg_sched_rcfg_if.sched  rcfg,

    output logic [NumChannels-1:0] chan_irq_set,
    input  logic                   lock_lost_valid,
    input  logic [      ChanW-1:0] lock_lost_chan
);

  // Ring position
  logic         [     BlockW-1:0]                  blk_last;
  logic         [  RingSlotW-1:0]                  slot_last;

  // Picks and issues
  logic         [ NumEngines-1:0][NumChannels-1:0] ready;
  logic         [ NumEngines-1:0]                  take;
  logic         [ NumEngines-1:0]                  pick_valid;
  logic         [ NumEngines-1:0][      ChanW-1:0] pick_chan;
  logic         [ NumEngines-1:0]                  issue;
  logic         [ NumEngines-1:0][      LagSW-1:0] issue_lag;
  chan_cfg_t    [ NumEngines-1:0]                  pick_cfg;
  logic         [ NumEngines-1:0]                  pf_idle;
  logic         [ NumEngines-1:0]                  pick_bank;
  logic         [   ChanSpan-1:0]                  active_pad;
  logic         [   ChanSpan-1:0]                  armed_pad;
  logic         [   ChanSpan-1:0]                  rate_pad;
  chan_status_t [   ChanSpan-1:0]                  status_pad;
  chan_cfg_t    [ NumEngines-1:0]                  pick_new_cfg;
  logic         [ NumEngines-1:0]                  pick_sw;
  rate_change_e [ NumEngines-1:0]                  pick_rate;
  logic         [ NumEngines-1:0][    PeriodW-1:0] sw_period;
  logic         [ NumEngines-1:0][    SecIdxW-1:0] sw_sec;
  logic         [ NumEngines-1:0]                  handover;
  burst_desc_t  [ NumEngines-1:0]                  desc;

  // Engine side
  logic         [ NumEngines-1:0]                  wb_valid;
  burst_wb_t    [ NumEngines-1:0]                  wb;
  logic         [ NumEngines-1:0][      ChanW-1:0] wb_chan;
  logic         [ NumEngines-1:0][    EventsW-1:0] wb_events;
  logic         [ NumEngines-1:0]                  wb_land;
  logic         [ NumEngines-1:0][      ChanW-1:0] wb_land_chan;
  logic         [ NumEngines-1:0]                  engine_busy;

  // Context read port
  logic         [ NumEngines-1:0]                  pf_req;
  logic         [ NumEngines-1:0][      ChanW-1:0] pf_chan;
  logic         [ NumEngines-1:0]                  pf_gnt;
  logic         [ NumEngines-1:0]                  pf_valid;
  eng_state_t                                      rd_state;
  loop_words_t                                     rd_words;
  logic                                            reg_ctx_req;
  logic         [      ChanW-1:0]                  reg_ctx_chan;
  logic                                            reg_ctx_gnt;
  logic                                            reg_ctx_valid;

  // Sequencer and control
  logic         [NumChannels-1:0]                  parked;
  logic         [NumChannels-1:0]                  ctx_lock;
  logic                                            start_valid;
  logic         [      ChanW-1:0]                  start_chan;

  // Write sources, in flight flags and event counts are read only by the
  // bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [ NumEngines-1:0]                  eng_wr_wb;
  logic                                            eng_wr_seq;
  logic                                            loop_wr_upd;
  logic                                            loop_wr_seq;
  logic         [ NumEngines-1:0][NumChannels-1:0] inflight;
  logic         [NumChannels-1:0][  EvtCountW-1:0] evt_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Registers and views
  logic                                            stop_valid;
  logic         [      ChanW-1:0]                  stop_chan;
  logic                                            cause_clear_valid;
  logic         [      ChanW-1:0]                  cause_clear_chan;
  logic         [     CauseW-1:0]                  cause_clear_bits;
  logic         [NumChannels-1:0]                  engine_sel;
  logic         [NumChannels-1:0]                  band_sel;
  logic         [NumChannels-1:0][            2:0] chan_state;
  logic         [NumChannels-1:0][      LagSW-1:0] lag;
  logic         [NumChannels-1:0][     CauseW-1:0] causes;
  logic         [NumChannels-1:0]                  active;
  logic                                            overrun_any;
  logic                                            flip_valid;
  logic         [      ChanW-1:0]                  flip_chan;

  // Commits, armed by the reconfiguration unit over its own link
  logic                                            commit_req;
  logic         [      ChanW-1:0]                  commit_chan;
  logic                                            commit_guarded;
  logic                                            commit_band_ok;
  logic                                            commit_ack;
  logic                                            commit_err;
  logic         [ NumEngines-1:0]                  complete_valid;
  logic         [ NumEngines-1:0][      ChanW-1:0] complete_chan;
  logic         [NumChannels-1:0]                  switched;
  logic         [NumChannels-1:0]                  rate_change;
  logic                                            stamp_write;
  logic         [      ChanW-1:0]                  stamp_write_chan;
  logic         [     BlockW-1:0]                  stamp_write_block;

  // Engine ports as arrays
  assign wb_valid[0]    = burst0.wb_valid;
  assign wb_valid[1]    = burst1.wb_valid;
  assign wb[0]          = burst0.wb;
  assign wb[1]          = burst1.wb;
  assign engine_busy[0] = burst0.busy;
  assign engine_busy[1] = burst1.busy;
  assign handover[0]    = burst0.desc_valid && burst0.desc_ready;
  assign handover[1]    = burst1.desc_valid && burst1.desc_ready;
  assign desc[0]        = burst0.desc;
  assign desc[1]        = burst1.desc;

  // Per-channel bits padded to a power of two, so that a channel number
  // selects through a balanced mux
  always_comb begin
    active_pad = '0;
    armed_pad  = '0;
    rate_pad   = '0;
    status_pad = '0;
    for (int chan = 0; chan < NumChannels; chan++) begin
      active_pad[chan]            = active[chan];
      armed_pad[chan]             = rcfg.armed[chan];
      rate_pad[chan]              = rate_change[chan] && !switched[chan];
      status_pad[chan].state      = chan_state[chan][1:0];
      status_pad[chan].bank       = active[chan];
      status_pad[chan].pending    = rcfg.pending[chan];
      status_pad[chan].guard_open = rcfg.guard_open[chan];
    end
  end

  always_comb begin
    for (int engine = 0; engine < NumEngines; engine++) begin
      wb_chan[engine]   = wb[engine].chan;
      wb_events[engine] = wb[engine].events;
      take[engine]      = pf_idle[engine] && !pick_valid[engine] && !issue[engine];
      pick_bank[engine] = active_pad[pick_chan[engine]];
      pick_sw[engine]   = armed_pad[pick_chan[engine]];
      pick_rate[engine] = RATE_SAME;
      if (rate_pad[pick_chan[engine]]) begin
        pick_rate[engine] = (pick_new_cfg[engine].mode == SIG_BPSK10) ? RATE_UP : RATE_DOWN;
      end
    end
  end

  // Context state seen by the sequencer's read
  assign ctx.rd_status = status_pad[ctx.rd_chan];

  // Channel control
  lfg_chan_sched_ctrl #(
      .Channels(NumChannels)
  ) u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .blk_done         (status.blk_done),
      .blk_num          (status.blk_num),
      .blk_slot         (status.blk_slot),
      .time_lost        (status.time_lost),
      .band_lost        (status.band_lost),
      .blk_last         (blk_last),
      .slot_last        (slot_last),
      .engine_sel       (engine_sel),
      .band_sel         (band_sel),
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
      .retire_valid     (upd.retire_valid),
      .retire_chan      (upd.retire_chan),
      .stamp_req        (ctx.stamp_req),
      .stamp_kind       (ctx.stamp_kind),
      .stamp_chan       (ctx.stamp_chan),
      .stamp_ack        (ctx.stamp_ack),
      .stamp_err        (ctx.stamp_err),
      .stamp_block      (ctx.stamp_block),
      .ctx_lock         (ctx_lock),
      .parked           (parked),
      .start_valid      (start_valid),
      .start_chan       (start_chan),
      .release_valid    (ctx.release_req),
      .release_chan     (ctx.release_chan),
      .stop_valid       (stop_valid),
      .stop_chan        (stop_chan),
      .lock_lost_valid  (lock_lost_valid),
      .lock_lost_chan   (lock_lost_chan),
      .cause_clear_valid(cause_clear_valid),
      .cause_clear_chan (cause_clear_chan),
      .cause_clear_bits (cause_clear_bits),
      .state            (chan_state),
      .lag              (lag),
      .causes           (causes),
      .active           (active),
      .inflight         (inflight),
      .evt_count        (evt_count),
      .overrun_any      (overrun_any),
      .member           (epoch.member),
      .halt_valid       (epoch.halt_valid),
      .halt_chan        (epoch.halt_chan),
      .irq_set          (chan_irq_set),
      .flip_valid       (flip_valid),
      .flip_chan        (flip_chan),
      .flip_copy        (rcfg.flip_copy),
      .commit_req       (commit_req),
      .commit_chan      (commit_chan),
      .commit_guarded   (commit_guarded),
      .commit_band_ok   (commit_band_ok),
      .commit_ack       (commit_ack),
      .commit_err       (commit_err),
      .refuse_commit    (rcfg.refuse_commit),
      .refuse_restore   (rcfg.refuse_restore),
      .slot_free        (rcfg.slot_free),
      .armed            (rcfg.armed),
      .switched         (switched),
      .accept_valid     (rcfg.accept_valid),
      .accept_chan      (rcfg.accept_chan),
      .accept_guarded   (rcfg.accept_guarded),
      .accept_block     (rcfg.accept_block),
      .commit_parked    (rcfg.commit_parked),
      .arm_valid        (rcfg.arm_valid),
      .arm_chan         (rcfg.arm_chan),
      .complete_valid   (complete_valid),
      .complete_chan    (complete_chan),
      .complete         (rcfg.complete),
      .rb_hold_valid    (rcfg.rb_hold_valid),
      .rb_hold_chan     (rcfg.rb_hold_chan),
      .rb_block_valid   (rcfg.rb_block_valid),
      .rb_block_chan    (rcfg.rb_block_chan),
      .rb_block         (rcfg.rb_block),
      .rb_release_valid (rcfg.rb_release_valid),
      .rb_release_chan  (rcfg.rb_release_chan),
      .halt_out         (rcfg.halt),
      .halt_cause       (rcfg.halt_cause),
      .halt_keep        (rcfg.halt_keep),
      .halt_end         (rcfg.halt_end),
      .commit_cause_set (rcfg.cause_set)
  );

  assign bank.active        = active;
  assign bank.flip_valid    = flip_valid;
  assign bank.flip_chan     = flip_chan;
  assign rcfg.switched      = switched;
  assign rcfg.rate_change   = rate_change;
  assign rcfg.retire_valid  = upd.retire_valid;
  assign rcfg.retire_chan   = upd.retire_chan;
  assign rcfg.ctx_code      = rd_state.code;
  assign rcfg.ctx_code_frac = rd_state.code_frac;
  assign rcfg.ctx_code_fw   = rd_words.code_fw;

  // Stamps of the sequencer and of commits never land in one cycle
  always_comb begin
    stamp_write       = ctx.stamp_ack && !ctx.stamp_err;
    stamp_write_chan  = ctx.stamp_chan;
    stamp_write_block = ctx.stamp_block;
    if (rcfg.accept_valid) begin
      stamp_write       = 1'b1;
      stamp_write_chan  = rcfg.accept_chan;
      stamp_write_block = rcfg.accept_block;
    end
  end

  // Switch table, switch dumps and completion
  lfg_chan_sched_commit #(
      .Channels(NumChannels)
  ) u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .arm_valid     (rcfg.arm_valid),
      .arm_chan      (rcfg.arm_chan),
      .arm_period    (rcfg.arm_period),
      .arm_sec       (rcfg.arm_sec),
      .armed         (rcfg.armed),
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

  // Round-robin picks
  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_pick
    lfg_chan_sched_pick #(
        .Channels(NumChannels)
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

  // Prefetch, engine 0
  lfg_chan_sched_prefetch u_prefetch0 (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue           (issue[0]),
      .issue_chan      (pick_chan[0]),
      .issue_lag       (issue_lag[0][LagW-1:0]),
      .blk_last        (blk_last),
      .slot_last       (slot_last),
      .issue_bank      (pick_bank[0]),
      .issue_band      (pick_cfg[0].band),
      .issue_boc       (pick_cfg[0].mode == SIG_BOC11),
      .issue_spacing   (pick_cfg[0].spacing),
      .idle            (pf_idle[0]),
      .issue_sw        (pick_sw[0]),
      .issue_sw_bank   (!pick_bank[0]),
      .issue_sw_rate   (pick_rate[0]),
      .issue_sw_boc    (pick_new_cfg[0].mode == SIG_BOC11),
      .issue_sw_spacing(pick_new_cfg[0].spacing),
      .sw_period       (sw_period[0]),
      .sw_sec          (sw_sec[0]),
      .ctx_req         (pf_req[0]),
      .ctx_chan        (pf_chan[0]),
      .ctx_gnt         (pf_gnt[0]),
      .ctx_valid       (pf_valid[0]),
      .ctx_state       (rd_state),
      .ctx_words       (rd_words),
      .chip_req_valid  (chip0.req_valid),
      .chip_req        (chip0.req),
      .chip_req_ready  (chip0.req_ready),
      .chip_rsp_valid  (chip0.rsp_valid),
      .chip_rsp        (chip0.rsp),
      .ring_req        (rd0.req),
      .ring_band       (rd0.band),
      .ring_addr       (rd0.addr),
      .ring_gnt        (rd0.gnt),
      .ring_rvalid     (rd0.rvalid),
      .ring_rdata      (rd0.rdata),
      .ring_two_bit    (rd0.two_bit),
      .epochs          (epoch.entry),
      .desc_valid      (burst0.desc_valid),
      .desc            (burst0.desc),
      .samples         (burst0.samples),
      .desc_ready      (burst0.desc_ready)
  );

  // Prefetch, engine 1
  lfg_chan_sched_prefetch u_prefetch1 (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue           (issue[1]),
      .issue_chan      (pick_chan[1]),
      .issue_lag       (issue_lag[1][LagW-1:0]),
      .blk_last        (blk_last),
      .slot_last       (slot_last),
      .issue_bank      (pick_bank[1]),
      .issue_band      (pick_cfg[1].band),
      .issue_boc       (pick_cfg[1].mode == SIG_BOC11),
      .issue_spacing   (pick_cfg[1].spacing),
      .idle            (pf_idle[1]),
      .issue_sw        (pick_sw[1]),
      .issue_sw_bank   (!pick_bank[1]),
      .issue_sw_rate   (pick_rate[1]),
      .issue_sw_boc    (pick_new_cfg[1].mode == SIG_BOC11),
      .issue_sw_spacing(pick_new_cfg[1].spacing),
      .sw_period       (sw_period[1]),
      .sw_sec          (sw_sec[1]),
      .ctx_req         (pf_req[1]),
      .ctx_chan        (pf_chan[1]),
      .ctx_gnt         (pf_gnt[1]),
      .ctx_valid       (pf_valid[1]),
      .ctx_state       (rd_state),
      .ctx_words       (rd_words),
      .chip_req_valid  (chip1.req_valid),
      .chip_req        (chip1.req),
      .chip_req_ready  (chip1.req_ready),
      .chip_rsp_valid  (chip1.rsp_valid),
      .chip_rsp        (chip1.rsp),
      .ring_req        (rd1.req),
      .ring_band       (rd1.band),
      .ring_addr       (rd1.addr),
      .ring_gnt        (rd1.gnt),
      .ring_rvalid     (rd1.rvalid),
      .ring_rdata      (rd1.rdata),
      .ring_two_bit    (rd1.two_bit),
      .epochs          (epoch.entry),
      .desc_valid      (burst1.desc_valid),
      .desc            (burst1.desc),
      .samples         (burst1.samples),
      .desc_ready      (burst1.desc_ready)
  );

  // Context RAMs. The context is split by writer into engine state, loop words
  // and control fields, which are merged only at prefetch.
  lfg_chan_sched_ctx #(
      .Channels(NumChannels)
  ) u_ctx (
      .clk         (clk),
      .rst_n       (rst_n),
      .wb_valid    (wb_valid),
      .wb          (wb),
      .wb_land     (wb_land),
      .wb_land_chan(wb_land_chan),
      .upd_valid   (upd.upd_valid),
      .upd         (upd.upd),
      .pf_req      (pf_req),
      .pf_chan     (pf_chan),
      .pf_gnt      (pf_gnt),
      .pf_valid    (pf_valid),
      .rcfg_req    (rcfg.ctx_req),
      .rcfg_chan   (rcfg.ctx_chan),
      .rcfg_valid  (rcfg.ctx_valid),
      .reg_req     (reg_ctx_req),
      .reg_chan    (reg_ctx_chan),
      .reg_gnt     (reg_ctx_gnt),
      .reg_valid   (reg_ctx_valid),
      .rd_state    (rd_state),
      .rd_words    (rd_words),
      .seq_rd_req  (ctx.rd_req),
      .seq_rd_chan (ctx.rd_chan),
      .seq_rd_valid(ctx.rd_valid),
      .seq_rd_state(ctx.rd_state),
      .seq_rd_words(ctx.rd_words),
      .seq_wr_req  (ctx.wr_req),
      .seq_wr_chan (ctx.wr_chan),
      .seq_wr_start(ctx.wr_start),
      .seq_wr_state(ctx.wr_state),
      .seq_wr_words(ctx.wr_words),
      .seq_wr_ack  (ctx.wr_ack),
      .parked      (parked),
      .lock        (ctx_lock),
      .start_valid (start_valid),
      .start_chan  (start_chan),
      .eng_wr_wb   (eng_wr_wb),
      .eng_wr_seq  (eng_wr_seq),
      .loop_wr_upd (loop_wr_upd),
      .loop_wr_seq (loop_wr_seq)
  );

  // Registers
  lfg_chan_sched_regs #(
      .Channels(NumChannels)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .req              (reg_bus.req),
      .write            (reg_bus.write),
      .addr             (reg_bus.addr),
      .wdata            (reg_bus.wdata),
      .wstrb            (reg_bus.wstrb),
      .ack              (reg_bus.ack),
      .rdata            (reg_bus.rdata),
      .err              (reg_bus.err),
      .state            (chan_state),
      .lag              (lag),
      .causes           (causes),
      .active           (active),
      .copy_valid       (bank.copy_valid),
      .copy_chan        (bank.copy_chan),
      .lock             (bank.lock),
      .pending          (rcfg.pending),
      .guard_open       (rcfg.guard_open),
      .switched         (switched),
      .stamp_write      (stamp_write),
      .stamp_write_chan (stamp_write_chan),
      .stamp_write_block(stamp_write_block),
      .ctx_req          (reg_ctx_req),
      .ctx_chan         (reg_ctx_chan),
      .ctx_gnt          (reg_ctx_gnt),
      .ctx_valid        (reg_ctx_valid),
      .ctx_next_epoch   (rd_state.next_epoch),
      .stop_valid       (stop_valid),
      .stop_chan        (stop_chan),
      .cause_clear_valid(cause_clear_valid),
      .cause_clear_chan (cause_clear_chan),
      .cause_clear_bits (cause_clear_bits),
      .commit_req       (commit_req),
      .commit_chan      (commit_chan),
      .commit_guarded   (commit_guarded),
      .commit_band_ok   (commit_band_ok),
      .commit_ack       (commit_ack),
      .commit_err       (commit_err),
      .engine_sel       (engine_sel),
      .band_sel         (band_sel),
      .pick_chan        (pick_chan),
      .pick_cfg         (pick_cfg),
      .pick_new_cfg     (pick_new_cfg),
      .rate_change      (rate_change),
      .issue            (issue),
      .issue_lag        (issue_lag),
      .engine_busy      (engine_busy),
      .overrun_any      (overrun_any)
  );

endmodule
