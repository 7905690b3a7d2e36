rtl/pkg/lfg_pkg.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/if/lfg_evt_if.sv
rtl/if/lfg_loop_upd_if.sv
rtl/if/lfg_latch_if.sv
rtl/if/lfg_loop_init_if.sv
rtl/if/lfg_loop_image_if.sv
rtl/if/lfg_guard_if.sv
rtl/if/lfg_integ_if.sv
rtl/if/lfg_bank_if.sv
rtl/if/lfg_reg_if.sv
-f rtl/loop_proc/loop_proc_sim.f
dv/tests/loop_model_exact/lfg_tb_loop_replay.sv
