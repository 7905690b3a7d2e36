-f dv/tb/top_tb.f
dv/tests/top_acq_speed_seek/lfg_tb_fill_seek.sv
