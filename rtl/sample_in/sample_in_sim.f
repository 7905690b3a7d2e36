rtl/sample_in/lfg_sample_in_checker.sv
rtl/sample_in/lfg_sample_in_bind.sv
rtl/sample_in/lfg_sample_gain_checker.sv
rtl/sample_in/lfg_sample_gain_bind.sv
