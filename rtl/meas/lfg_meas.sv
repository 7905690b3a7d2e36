// Measurement unit: epoch grid, epoch slots and the snapshot and restore sequencer
//
// The grid fixes each epoch tick one period ahead and tells the scheduler
// through the epoch table. Latch records gather in the epoch slots, and every
// complete epoch goes to the observable ring as one unit.
module lfg_meas
  import lfg_pkg::*;
  import lfg_meas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lfg_ring_status_if.dst status,
    lfg_latch_if.meas      latch,
    lfg_epoch_if.meas      epoch,
    lfg_ctx_if.seq         ctx,
    lfg_seek_if.seq        seek,
    lfg_loop_init_if.seq   init,
    lfg_loop_image_if.seq  image,
    lfg_rcfg_seq_if.seq    rcfg,
    lfg_handover_if.seq    handover,
    lfg_bank_if.unit       bank,
    lfg_rec_if.producer    obs_rec,
    lfg_rec_if.producer    snap_rec,
    lfg_reg_if.unit        reg_bus,

    output logic [31:0] epoch_irq_set,
    output logic [31:0] snap_irq_set,

    // Each newly fixed epoch, for the PPS output
    output logic              epoch_fix_valid,
    output logic [EpochW-1:0] epoch_fix_index,
    output logic [ TickW-1:0] epoch_fix_tick
);

  localparam int unsigned RamDepth = EpochSlots * NumChannels;
  localparam int unsigned RamAddrW = $clog2(RamDepth);

  logic                                enable;
  logic            [   PeriodIntW-1:0] period_int;
  logic            [        FracW-1:0] period_frac;
  logic            [        TickW-1:0] first_tick;
  logic                                enable_clear;
  logic                                arm_refused;
  logic                                lost_stop;
  logic                                step_pend;
  logic            [        StepW-1:0] step_ticks;
  logic                                step_taken;
  logic                                reach;
  logic            [       EpochW-1:0] reach_index;
  logic            [        TickW-1:0] reach_tick;
  logic                                pend_valid;
  logic            [       EpochW-1:0] pend_index;
  logic            [        TickW-1:0] pend_tick;
  logic            [       EpochW-1:0] next_index;
  logic            [   SlotCountW-1:0] slots_used;
  logic            [             31:0] published;
  logic            [             31:0] dropped;
  logic                                publish_pulse;
  logic                                drop_pulse;
  logic                                cmd_valid;
  logic            [        ChanW-1:0] cmd_chan;
  logic                                cmd_restore;
  image_t                              slot_image;
  logic                                cmd_busy;
  logic                                cmd_finish;
  logic                                head_valid;
  seq_req_t                            head;
  logic                                take;
  handover_image_t                     ho_image_in;
  handover_image_t                     ho_image;
  logic                                ho_done;
  logic                                guard_req;
  logic                                guard_we;
  logic            [GuardRamAddrW-1:0] guard_addr;
  logic            [     AxiDataW-1:0] guard_wdata;
  logic            [     AxiDataW-1:0] guard_rdata;
  logic                                guard_ready;
  seq_result_t                         seq_result;
  logic                                seq_done;
  logic                                seq_fail;
  logic                                ram_req;
  logic                                ram_we;
  logic            [     RamAddrW-1:0] ram_addr;
  logic            [      RecordW-1:0] ram_wdata;
  logic            [      RecordW-1:0] ram_rdata;
  logic                                ram_ready;

  lfg_meas_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_bus     (reg_bus),
      .enable      (enable),
      .period_int  (period_int),
      .period_frac (period_frac),
      .first_tick  (first_tick),
      .step_pend   (step_pend),
      .step_ticks  (step_ticks),
      .step_taken  (step_taken),
      .enable_clear(enable_clear),
      .arm_refused (arm_refused),
      .lost_stop   (lost_stop),
      .pend_valid  (pend_valid),
      .pend_tick   (pend_tick),
      .next_index  (next_index),
      .slots_used  (slots_used),
      .published   (published),
      .dropped     (dropped),
      .cmd_valid   (cmd_valid),
      .cmd_chan    (cmd_chan),
      .cmd_restore (cmd_restore),
      .image       (slot_image),
      .seq_busy    (cmd_busy),
      .seq_result  (seq_result)
  );

  lfg_meas_epoch u_epoch (
      .clk         (clk),
      .rst_n       (rst_n),
      .time_valid  (status.time_valid),
      .word_done   (status.word_done),
      .wr_tick     (status.wr_tick),
      .time_lost   (status.time_lost),
      .enable      (enable),
      .period_int  (period_int),
      .period_frac (period_frac),
      .first_tick  (first_tick),
      .step_pend   (step_pend),
      .step_ticks  (step_ticks),
      .reach       (reach),
      .reach_index (reach_index),
      .reach_tick  (reach_tick),
      .pend_valid  (pend_valid),
      .pend_index  (pend_index),
      .pend_tick   (pend_tick),
      .next_index  (next_index),
      .table_entry (epoch.entry),
      .enable_clear(enable_clear),
      .arm_refused (arm_refused),
      .lost_stop   (lost_stop),
      .step_taken  (step_taken),
      .fix_valid   (epoch_fix_valid),
      .fix_index   (epoch_fix_index),
      .fix_tick    (epoch_fix_tick)
  );

  lfg_meas_slots u_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .reach        (reach),
      .reach_index  (reach_index),
      .reach_tick   (reach_tick),
      .member       (epoch.member),
      .halt_valid   (epoch.halt_valid),
      .halt_chan    (epoch.halt_chan),
      .time_lost    (status.time_lost),
      .latch_valid  (latch.valid),
      .latch_obs    (latch.obs),
      .ram_req      (ram_req),
      .ram_we       (ram_we),
      .ram_addr     (ram_addr),
      .ram_wdata    (ram_wdata),
      .ram_rdata    (ram_rdata),
      .ram_ready    (ram_ready),
      .unit_valid   (obs_rec.unit_valid),
      .unit_beats   (obs_rec.unit_beats),
      .unit_ready   (obs_rec.unit_ready),
      .unit_accept  (obs_rec.unit_accept),
      .beat_valid   (obs_rec.beat_valid),
      .beat_ready   (obs_rec.beat_ready),
      .beat_data    (obs_rec.beat_data),
      .beat_last    (obs_rec.beat_last),
      .published    (published),
      .dropped      (dropped),
      .slots_used   (slots_used),
      .publish_pulse(publish_pulse),
      .drop_pulse   (drop_pulse)
  );

  // Records are written whole, so the RAM needs no write mask
  lfg_ram_sp #(
      .DEPTH     (RamDepth),
      .WIDTH     (RecordW),
      .WRITE_MASK(1'b0)
  ) u_slot_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ram_req),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .wmask('1),
      .rdata(ram_rdata),
      .ready(ram_ready)
  );

  assign ho_image_in = '{
          src_tick: handover.src_tick,
          chip: handover.chip,
          code_frac: handover.code_frac,
          period: handover.period,
          words: handover.words
      };

  // Request queue and sequencer, which serve starts, restores, handovers,
  // snapshots and rollbacks and write the snapshot records
  lfg_meas_queue u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (cmd_valid),
      .cmd_chan    (cmd_chan),
      .cmd_restore (cmd_restore),
      .rcfg_req    (rcfg.req),
      .rcfg_kind   (rcfg.kind),
      .rcfg_chan   (rcfg.chan),
      .rcfg_slot   (rcfg.slot),
      .rcfg_to_ring(rcfg.to_ring),
      .rcfg_block  (rcfg.block),
      .rcfg_bank   (rcfg.bank),
      .rcfg_ack    (rcfg.ack),
      .cancel      (rcfg.cancel),
      .cancel_chan (rcfg.cancel_chan),
      .ho_req      (handover.req),
      .ho_chan     (handover.chan),
      .ho_image_in (ho_image_in),
      .ho_ack      (handover.ack),
      .ho_image    (ho_image),
      .ho_finish   (ho_done),
      .head_valid  (head_valid),
      .head        (head),
      .take        (take),
      .cmd_finish  (cmd_finish),
      .cmd_busy    (cmd_busy)
  );

  lfg_meas_seq u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_valid    (head_valid),
      .head          (head),
      .take          (take),
      .slot_image    (slot_image),
      .ho_image      (ho_image),
      .pend_valid    (pend_valid),
      .pend_index    (pend_index),
      .pend_tick     (pend_tick),
      .next_index    (next_index),
      .time_lost     (status.time_lost),
      .bank_active   (bank.active),
      .ctx           (ctx),
      .seek          (seek),
      .init          (init),
      .loop_image    (image),
      .ram_req       (guard_req),
      .ram_we        (guard_we),
      .ram_addr      (guard_addr),
      .ram_wdata     (guard_wdata),
      .ram_rdata     (guard_rdata),
      .ram_ready     (guard_ready),
      .unit_valid    (snap_rec.unit_valid),
      .unit_beats    (snap_rec.unit_beats),
      .unit_ready    (snap_rec.unit_ready),
      .unit_accept   (snap_rec.unit_accept),
      .beat_valid    (snap_rec.beat_valid),
      .beat_ready    (snap_rec.beat_ready),
      .beat_data     (snap_rec.beat_data),
      .beat_last     (snap_rec.beat_last),
      .result        (seq_result),
      .done_pulse    (seq_done),
      .fail_pulse    (seq_fail),
      .cmd_finish    (cmd_finish),
      .ho_done       (ho_done),
      .ho_err        (handover.err),
      .ho_cause      (handover.cause),
      .rcfg_done     (rcfg.done),
      .rcfg_done_kind(rcfg.done_kind),
      .rcfg_done_chan(rcfg.done_chan),
      .rcfg_done_err (rcfg.done_err)
  );

  assign handover.done = ho_done;

  // Guard slots, one image of eight beats each
  lfg_ram_sp #(
      .DEPTH     (GuardRamDepth),
      .WIDTH     (AxiDataW),
      .WRITE_MASK(1'b0)
  ) u_guard_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (guard_req),
      .we   (guard_we),
      .addr (guard_addr),
      .wdata(guard_wdata),
      .wmask('1),
      .rdata(guard_rdata),
      .ready(guard_ready)
  );

  // Class status bits
  always_comb begin
    epoch_irq_set    = '0;
    epoch_irq_set[0] = publish_pulse;
    epoch_irq_set[1] = drop_pulse;
    snap_irq_set     = '0;
    snap_irq_set[3]  = seq_done;
    snap_irq_set[4]  = seq_fail;
  end

endmodule
