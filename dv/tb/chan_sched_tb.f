rtl/pkg/lfg_pkg.sv
-f rtl/common/common.f
-f rtl/common/checkers.f
-f rtl/macros/macros.f
rtl/if/lfg_bank_if.sv
rtl/if/lfg_burst_if.sv
rtl/if/lfg_chip_if.sv
rtl/if/lfg_ctx_if.sv
rtl/if/lfg_epoch_if.sv
rtl/if/lfg_loop_upd_if.sv
rtl/if/lfg_reg_if.sv
rtl/if/lfg_ring_rd_if.sv
rtl/if/lfg_ring_status_if.sv
rtl/if/lfg_sched_rcfg_if.sv
rtl/if/lfg_guard_if.sv
rtl/if/lfg_integ_if.sv
rtl/if/lfg_code_query_if.sv
rtl/if/lfg_rcfg_seq_if.sv
-f rtl/chan_sched/chan_sched_sim.f
-f rtl/reconfig/reconfig_sim.f
+incdir+dv/tb
dv/tb/lfg_tb_sched_ring.sv
dv/tb/lfg_tb_sched_codegen.sv
dv/tb/lfg_tb_sched_engine.sv
dv/tb/lfg_tb_sched_loop.sv
dv/tb/lfg_tb_chan_sched.sv
