-f rtl/code_gen/code_gen.f
rtl/code_gen/lfg_code_gen_checker.sv
rtl/code_gen/lfg_code_gen_window_checker.sv
rtl/code_gen/lfg_code_gen_bind.sv
