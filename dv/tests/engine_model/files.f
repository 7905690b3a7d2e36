-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/pkg/lfg_pkg.sv
rtl/if/lfg_bank_if.sv
rtl/if/lfg_code_query_if.sv
rtl/if/lfg_burst_if.sv
rtl/if/lfg_chip_if.sv
rtl/if/lfg_evt_if.sv
rtl/if/lfg_seek_if.sv
rtl/if/lfg_fill_if.sv
rtl/if/lfg_reg_if.sv
-f rtl/code_gen/code_gen_sim.f
-f rtl/corr_engine/corr_engine.f
-f rtl/corr_engine/corr_engine_sim.f
dv/tb/lfg_tb_code_gen_host.sv
dv/tests/engine_model/tb_engine.sv
