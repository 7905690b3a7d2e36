// Llanfyllin-GNSS top level: two sample ports, two correlator engines under one
// scheduler, the shared loop processor, the measurement unit, reconfiguration,
// the acquisition unit and the DMA, with APB control and an AXI4 write master.
// Units talk through interfaces; the ports here are flat.
module lfg_top #(
    parameter logic [lfg_pkg::TickW-1:0] TickStart = '0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           smp_clk,
    input  logic                           smp_rst_n,
    input  logic                           l1_i,
    input  logic                           l1_q,
    input  logic                           l5_i,
    input  logic                           l5_q,
    input  logic                           l1_i_mag,
    input  logic                           l1_q_mag,
    input  logic                           l5_i_mag,
    input  logic                           l5_q_mag,
    output logic [                    7:0] l1_gain,
    output logic [                    7:0] l5_gain,
    input  logic                           pps_in,
    output logic                           pps_out,
    input  logic [  lfg_pkg::ApbAddrW-1:0] paddr,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic [      lfg_pkg::RegW-1:0] pwdata,
    input  logic [    lfg_pkg::RegW/8-1:0] pstrb,
    input  logic [                    2:0] pprot,
    output logic [      lfg_pkg::RegW-1:0] prdata,
    output logic                           pready,
    output logic                           pslverr,
    output logic [    lfg_pkg::AxiIdW-1:0] awid,
    output logic [  lfg_pkg::AxiAddrW-1:0] awaddr,
    output logic [   lfg_pkg::AxiLenW-1:0] awlen,
    output logic [                    2:0] awsize,
    output logic [                    1:0] awburst,
    output logic [                    3:0] awcache,
    output logic [                    2:0] awprot,
    output logic                           awvalid,
    input  logic                           awready,
    output logic [  lfg_pkg::AxiDataW-1:0] wdata,
    output logic [lfg_pkg::AxiDataW/8-1:0] wstrb,
    output logic                           wlast,
    output logic                           wvalid,
    input  logic                           wready,
    input  logic [    lfg_pkg::AxiIdW-1:0] bid,
    input  logic [                    1:0] bresp,
    input  logic                           bvalid,
    output logic                           bready,
    output logic                           irq_epoch,
    output logic                           irq_snapshot,
    output logic                           irq_acq,
    output logic                           irq_channel,
    output logic                           irq_time,
    output logic                           irq_error
);
  import lfg_pkg::*;

  logic core_rst_n;

  // Core reset
  lfg_rst_sync u_core_rst (
      .clk      (clk),
      .raw_rst_n(rst_n),
      .rst_n    (core_rst_n)
  );

  // Unit interfaces
  lfg_ring_rd_if ring_rd0 ();
  lfg_ring_rd_if ring_rd1 ();
  lfg_ring_status_if ring_status ();
  lfg_chip_if chip0 ();
  lfg_chip_if chip1 ();
  lfg_burst_if burst0 ();
  lfg_burst_if burst1 ();
  lfg_evt_if evt0 ();
  lfg_evt_if evt1 ();
  lfg_loop_upd_if loop_upd ();
  lfg_latch_if latch ();
  lfg_epoch_if epoch ();
  lfg_ctx_if ctx ();
  lfg_seek_if seek ();
  lfg_fill_if fill ();
  lfg_handover_if handover ();
  lfg_loop_init_if loop_init ();
  lfg_loop_image_if loop_image ();
  lfg_guard_if guard ();
  lfg_integ_if integ ();
  lfg_rcfg_seq_if rcfg_seq ();
  lfg_bank_if bank ();
  lfg_rec_if rec_obs ();
  lfg_rec_if rec_snap ();
  lfg_rec_if rec_acq ();
  lfg_reg_if sample_reg ();
  lfg_reg_if dma_reg ();
  lfg_reg_if meas_reg ();
  lfg_reg_if time_reg ();
  lfg_reg_if acq_reg ();
  lfg_reg_if sched_reg ();
  lfg_reg_if code_reg ();
  lfg_reg_if loop_reg ();
  lfg_reg_if rcfg_reg ();
  lfg_sched_rcfg_if sched_rcfg ();
  lfg_code_query_if code_query ();

  logic [            4:0]                sample_err_set;
  logic [      TickW-1:0]                smp_tick;
  logic [NumChannels-1:0]                chan_irq_set;
  logic                                  lock_lost_valid;
  logic [      ChanW-1:0]                lock_lost_chan;
  logic [           31:0]                epoch_irq_set;
  logic [           31:0]                snap_irq_set;
  logic [   NumRings-1:0]                ring_published;
  logic [   NumRings-1:0]                ring_threshold;
  logic [   NumRings-1:0]                ring_dropped;
  logic [   NumRings-1:0]                ring_axi_err;
  logic [           31:0]                epoch_set;
  logic [           31:0]                snap_set;
  logic [           31:0]                acq_set;
  logic [           31:0]                time_set;
  logic [           31:0]                err_set;
  logic                                  epoch_fix_valid;
  logic [     EpochW-1:0]                epoch_fix_index;
  logic [      TickW-1:0]                epoch_fix_tick;
  logic [           31:0]                time_irq_set;
  logic                                  tap_valid;
  logic [   NumBands-1:0][SignWordW-1:0] tap_words;
  logic [           31:0]                acq_irq_set;

  // Sample input and rings
  lfg_sample_in #(
      .TickStart(TickStart)
  ) u_sample_in (
      .clk      (clk),
      .rst_n    (core_rst_n),
      .smp_clk  (smp_clk),
      .smp_rst_n(smp_rst_n),
      .l1_i     (l1_i),
      .l1_q     (l1_q),
      .l5_i     (l5_i),
      .l5_q     (l5_q),
      .l1_i_mag (l1_i_mag),
      .l1_q_mag (l1_q_mag),
      .l5_i_mag (l5_i_mag),
      .l5_q_mag (l5_q_mag),
      .rd0      (ring_rd0),
      .rd1      (ring_rd1),
      .status   (ring_status),
      .reg_bus  (sample_reg),
      .err_set  (sample_err_set),
      .smp_tick (smp_tick),
      .l1_gain  (l1_gain),
      .l5_gain  (l5_gain),
      .tap_valid(tap_valid),
      .tap_words(tap_words)
  );

  // Code generator
  lfg_code_gen u_code_gen (
      .clk    (clk),
      .rst_n  (core_rst_n),
      .chip0  (chip0),
      .chip1  (chip1),
      .seek   (seek),
      .fill   (fill),
      .bank   (bank),
      .reg_bus(code_reg),
      .query  (code_query)
  );

  // Correlator engines
  lfg_corr_engine #(
      .EngineId(0)
  ) u_engine0 (
      .clk  (clk),
      .rst_n(core_rst_n),
      .burst(burst0),
      .evt  (evt0)
  );

  lfg_corr_engine #(
      .EngineId(1)
  ) u_engine1 (
      .clk  (clk),
      .rst_n(core_rst_n),
      .burst(burst1),
      .evt  (evt1)
  );

  // Scheduler
  lfg_chan_sched u_chan_sched (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .rd0            (ring_rd0),
      .rd1            (ring_rd1),
      .status         (ring_status),
      .chip0          (chip0),
      .chip1          (chip1),
      .burst0         (burst0),
      .burst1         (burst1),
      .upd            (loop_upd),
      .epoch          (epoch),
      .ctx            (ctx),
      .bank           (bank),
      .reg_bus        (sched_reg),
      .rcfg           (sched_rcfg),
      .chan_irq_set   (chan_irq_set),
      .lock_lost_valid(lock_lost_valid),
      .lock_lost_chan (lock_lost_chan)
  );

  // Loop processor
  lfg_loop_proc u_loop_proc (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .evt0           (evt0),
      .evt1           (evt1),
      .upd            (loop_upd),
      .latch          (latch),
      .init           (loop_init),
      .image          (loop_image),
      .guard          (guard),
      .integ          (integ),
      .bank           (bank),
      .reg_bus        (loop_reg),
      .lock_lost_valid(lock_lost_valid),
      .lock_lost_chan (lock_lost_chan)
  );

  // Measurements
  lfg_meas u_meas (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .status         (ring_status),
      .latch          (latch),
      .epoch          (epoch),
      .ctx            (ctx),
      .seek           (seek),
      .init           (loop_init),
      .image          (loop_image),
      .rcfg           (rcfg_seq),
      .handover       (handover),
      .bank           (bank),
      .obs_rec        (rec_obs),
      .snap_rec       (rec_snap),
      .reg_bus        (meas_reg),
      .epoch_irq_set  (epoch_irq_set),
      .snap_irq_set   (snap_irq_set),
      .epoch_fix_valid(epoch_fix_valid),
      .epoch_fix_index(epoch_fix_index),
      .epoch_fix_tick (epoch_fix_tick)
  );

  // PPS input and output
  lfg_time u_time (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .smp_clk        (smp_clk),
      .smp_rst_n      (smp_rst_n),
      .smp_tick       (smp_tick),
      .pps_in         (pps_in),
      .pps_out        (pps_out),
      .status         (ring_status),
      .epoch_fix_valid(epoch_fix_valid),
      .epoch_fix_index(epoch_fix_index),
      .epoch_fix_tick (epoch_fix_tick),
      .reg_bus        (time_reg),
      .time_irq_set   (time_irq_set)
  );

  // Acquisition
  lfg_acq u_acq (
      .clk      (clk),
      .rst_n    (core_rst_n),
      .tap_valid(tap_valid),
      .tap_words(tap_words),
      .status   (ring_status),
      .fill     (fill),
      .rec      (rec_acq),
      .reg_bus  (acq_reg),
      .handover (handover),
      .irq_set  (acq_irq_set)
  );

  // Reconfiguration
  lfg_reconfig u_reconfig (
      .clk    (clk),
      .rst_n  (core_rst_n),
      .sched  (sched_rcfg),
      .bank   (bank),
      .guard  (guard),
      .integ  (integ),
      .query  (code_query),
      .seq    (rcfg_seq),
      .reg_bus(rcfg_reg)
  );

  // DMA
  lfg_dma u_dma (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .rec_obs       (rec_obs),
      .rec_snap      (rec_snap),
      .rec_acq       (rec_acq),
      .awid          (awid),
      .awaddr        (awaddr),
      .awlen         (awlen),
      .awsize        (awsize),
      .awburst       (awburst),
      .awcache       (awcache),
      .awprot        (awprot),
      .awvalid       (awvalid),
      .awready       (awready),
      .wdata         (wdata),
      .wstrb         (wstrb),
      .wlast         (wlast),
      .wvalid        (wvalid),
      .wready        (wready),
      .bid           (bid),
      .bresp         (bresp),
      .bvalid        (bvalid),
      .bready        (bready),
      .reg_bus       (dma_reg),
      .ring_published(ring_published),
      .ring_threshold(ring_threshold),
      .ring_dropped  (ring_dropped),
      .ring_axi_err  (ring_axi_err)
  );

  // Interrupt sources
  always_comb begin
    epoch_set    = epoch_irq_set;
    epoch_set[1] = epoch_irq_set[1] | ring_dropped[RING_OBS];
    epoch_set[2] = epoch_irq_set[2] | ring_threshold[RING_OBS];
    snap_set     = snap_irq_set;
    snap_set[0]  = snap_irq_set[0] | ring_published[RING_SNAP];
    snap_set[1]  = snap_irq_set[1] | ring_dropped[RING_SNAP];
    snap_set[2]  = snap_irq_set[2] | ring_threshold[RING_SNAP];
    acq_set      = acq_irq_set;
    acq_set[1]   = acq_irq_set[1] | ring_dropped[RING_ACQ];
    acq_set[2]   = acq_irq_set[2] | ring_threshold[RING_ACQ];
    time_set     = time_irq_set;
    err_set      = '0;
    err_set[2:0] = sample_err_set[2:0];
    err_set[5:3] = ring_axi_err;
    err_set[7:6] = sample_err_set[4:3];
  end

  // The observable and acquisition rings report their records from the
  // producers, so the DMA's publish pulses for them are not used
  logic unused_published;
  assign unused_published = ^{ring_published[RING_OBS], ring_published[RING_ACQ]};

  // Registers and interrupts
  lfg_regs u_regs (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .sample_reg  (sample_reg),
      .dma_reg     (dma_reg),
      .meas_reg    (meas_reg),
      .time_reg    (time_reg),
      .acq_reg     (acq_reg),
      .sched_reg   (sched_reg),
      .code_reg    (code_reg),
      .loop_reg    (loop_reg),
      .rcfg_reg    (rcfg_reg),
      .epoch_set   (epoch_set),
      .snap_set    (snap_set),
      .acq_set     (acq_set),
      .time_set    (time_set),
      .err_set     (err_set),
      .chan_set    (chan_irq_set),
      .wr_tick     (ring_status.wr_tick),
      .time_valid  (ring_status.time_valid),
      .time_lost   (ring_status.time_lost),
      .irq_epoch   (irq_epoch),
      .irq_snapshot(irq_snapshot),
      .irq_acq     (irq_acq),
      .irq_channel (irq_channel),
      .irq_time    (irq_time),
      .irq_error   (irq_error)
  );

endmodule
