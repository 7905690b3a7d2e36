rtl/pkg/lfg_pkg.sv
rtl/if/lfg_reg_if.sv
-f rtl/common/common.f
-f rtl/common/checkers.f
rtl/sample_in/lfg_sample_gain_pkg.sv
rtl/sample_in/lfg_sample_gain_count.sv
rtl/sample_in/lfg_sample_gain_regs.sv
rtl/sample_in/lfg_sample_gain_loop.sv
rtl/sample_in/lfg_sample_gain_out.sv
rtl/sample_in/lfg_sample_gain.sv
rtl/sample_in/lfg_sample_gain_checker.sv
rtl/sample_in/lfg_sample_gain_bind.sv
dv/tb/lfg_tb_watchdog.sv
dv/tb/lfg_tb_gain.sv
