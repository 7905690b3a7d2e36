-f dv/tb/sample_in_tb.f
dv/tests/sample_in_wrap/lfg_tb_sample_in_wrap.sv
