rtl/pkg/lfg_pkg.sv
rtl/if/lfg_ring_rd_if.sv
rtl/if/lfg_ring_status_if.sv
rtl/if/lfg_reg_if.sv
-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/common/checkers.f
-f rtl/sample_in/sample_in.f
-f rtl/sample_in/sample_in_sim.f
dv/tb/lfg_tb_sample_in_bench.sv
