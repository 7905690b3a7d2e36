rtl/pkg/lfg_pkg.sv
rtl/if/lfg_reg_if.sv
-f rtl/regs/regs.f
-f rtl/regs/regs_sim.f
dv/tb/lfg_tb_regs_unit.sv
dv/tb/lfg_tb_regs_bench.sv
