-f rtl/common/common.f
rtl/pkg/lfg_pkg.sv
rtl/if/lfg_bank_if.sv
rtl/if/lfg_burst_if.sv
rtl/if/lfg_chip_if.sv
rtl/if/lfg_code_query_if.sv
rtl/if/lfg_ctx_if.sv
rtl/if/lfg_epoch_if.sv
rtl/if/lfg_evt_if.sv
rtl/if/lfg_fill_if.sv
rtl/if/lfg_guard_if.sv
rtl/if/lfg_handover_if.sv
rtl/if/lfg_integ_if.sv
rtl/if/lfg_latch_if.sv
rtl/if/lfg_loop_image_if.sv
rtl/if/lfg_loop_init_if.sv
rtl/if/lfg_loop_upd_if.sv
rtl/if/lfg_rcfg_seq_if.sv
rtl/if/lfg_sched_rcfg_if.sv
rtl/if/lfg_rec_if.sv
rtl/if/lfg_reg_if.sv
rtl/if/lfg_ring_rd_if.sv
rtl/if/lfg_ring_status_if.sv
rtl/if/lfg_seek_if.sv
-f rtl/sample_in/sample_in.f
-f rtl/code_gen/code_gen.f
-f rtl/corr_engine/corr_engine.f
-f rtl/chan_sched/chan_sched.f
-f rtl/reconfig/reconfig.f
-f rtl/loop_proc/loop_proc.f
-f rtl/meas/meas.f
-f rtl/dma/dma.f
-f rtl/acq/acq.f
-f rtl/regs/regs.f
-f rtl/time/time.f
-f rtl/top/top.f
