-f rtl/time/time.f
rtl/time/lfg_time_checker.sv
rtl/time/lfg_time_bind.sv
