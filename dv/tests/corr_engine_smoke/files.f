rtl/pkg/lfg_pkg.sv
rtl/if/lfg_burst_if.sv
rtl/if/lfg_evt_if.sv
-f rtl/corr_engine/corr_engine.f
-f rtl/corr_engine/corr_engine_sim.f
dv/tests/corr_engine_smoke/lfg_tb_corr_engine_smoke.sv
