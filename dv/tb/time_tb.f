rtl/pkg/lfg_pkg.sv
rtl/if/lfg_ring_status_if.sv
rtl/if/lfg_reg_if.sv
-f rtl/common/common.f
-f rtl/common/checkers.f
-f rtl/time/time_sim.f
dv/tb/lfg_tb_reg_master.sv
dv/tb/lfg_tb_watchdog.sv
dv/tb/lfg_tb_time.sv
