rtl/code_gen/lfg_code_gen_pkg.sv
rtl/code_gen/lfg_code_gen_powers.sv
rtl/code_gen/lfg_code_gen_advance.sv
rtl/code_gen/lfg_code_gen_tail.sv
rtl/code_gen/lfg_code_gen_window.sv
rtl/code_gen/lfg_code_gen_seek.sv
rtl/code_gen/lfg_code_gen_fill.sv
rtl/code_gen/lfg_code_gen_regs.sv
rtl/code_gen/lfg_code_gen.sv
