rtl/loop_proc/lfg_loop_tables_pkg.sv
rtl/loop_proc/lfg_loop_pkg.sv
rtl/loop_proc/lfg_loop_delay.sv
rtl/loop_proc/lfg_loop_evt_fifo.sv
rtl/loop_proc/lfg_loop_cfg.sv
rtl/loop_proc/lfg_loop_front.sv
rtl/loop_proc/lfg_loop_cordic.sv
rtl/loop_proc/lfg_loop_recip.sv
rtl/loop_proc/lfg_loop_filter.sv
rtl/loop_proc/lfg_loop_status.sv
rtl/loop_proc/lfg_loop_proc.sv
