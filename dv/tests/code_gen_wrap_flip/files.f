-f rtl/common/common.f
rtl/pkg/lfg_pkg.sv
rtl/if/lfg_bank_if.sv
rtl/if/lfg_code_query_if.sv
rtl/if/lfg_chip_if.sv
rtl/if/lfg_reg_if.sv
rtl/if/lfg_seek_if.sv
rtl/if/lfg_fill_if.sv
-f rtl/code_gen/code_gen_sim.f
-f rtl/macros/macros.f
dv/tb/lfg_tb_code_ref_pkg.sv
dv/tb/lfg_tb_reg_master.sv
dv/tb/lfg_tb_code_gen_bench.sv
dv/tests/code_gen_wrap_flip/lfg_tb_code_gen_wrap_flip.sv
