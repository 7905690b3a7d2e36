-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/pkg/lfg_pkg.sv
rtl/if/lfg_bank_if.sv
rtl/if/lfg_code_query_if.sv
rtl/if/lfg_chip_if.sv
rtl/if/lfg_seek_if.sv
rtl/if/lfg_fill_if.sv
rtl/if/lfg_reg_if.sv
-f rtl/code_gen/code_gen_sim.f
dv/tb/lfg_tb_code_gen_host.sv
dv/tests/code_gen_model/tb_code_gen.sv
