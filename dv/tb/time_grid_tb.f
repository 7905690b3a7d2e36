rtl/pkg/lfg_pkg.sv
-f rtl/common/common.f
-f rtl/common/checkers.f
-f rtl/macros/macros.f
rtl/if/lfg_bank_if.sv
rtl/if/lfg_ctx_if.sv
rtl/if/lfg_epoch_if.sv
rtl/if/lfg_latch_if.sv
rtl/if/lfg_loop_init_if.sv
rtl/if/lfg_loop_image_if.sv
rtl/if/lfg_rcfg_seq_if.sv
rtl/if/lfg_handover_if.sv
rtl/if/lfg_rec_if.sv
rtl/if/lfg_reg_if.sv
rtl/if/lfg_ring_status_if.sv
rtl/if/lfg_seek_if.sv
-f rtl/meas/meas_sim.f
-f rtl/time/time_sim.f
dv/tb/lfg_tb_reg_master.sv
dv/tb/lfg_tb_watchdog.sv
dv/tb/lfg_tb_time_grid.sv
