rtl/time/lfg_time_pkg.sv
rtl/time/lfg_time_regs.sv
rtl/time/lfg_time_sched.sv
rtl/time/lfg_time_pps.sv
rtl/time/lfg_time.sv
