-f rtl/loop_proc/loop_proc.f
rtl/loop_proc/lfg_loop_proc_checker.sv
rtl/loop_proc/lfg_loop_proc_bind.sv
rtl/loop_proc/lfg_loop_prompt_checker.sv
rtl/loop_proc/lfg_loop_prompt_bind.sv
