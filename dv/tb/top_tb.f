// Top-level testbench with every unit's checkers bound
-f rtl/lfg_full.f
-f rtl/macros/macros.f
-f rtl/common/checkers.f
rtl/sample_in/lfg_sample_in_checker.sv
rtl/sample_in/lfg_sample_in_bind.sv
rtl/sample_in/lfg_sample_gain_checker.sv
rtl/sample_in/lfg_sample_gain_bind.sv
rtl/code_gen/lfg_code_gen_checker.sv
rtl/code_gen/lfg_code_gen_window_checker.sv
rtl/code_gen/lfg_code_gen_bind.sv
rtl/corr_engine/lfg_corr_engine_checker.sv
rtl/corr_engine/lfg_corr_engine_bind.sv
rtl/chan_sched/lfg_chan_sched_checker.sv
rtl/chan_sched/lfg_chan_sched_bind.sv
rtl/reconfig/lfg_reconfig_checker.sv
rtl/reconfig/lfg_reconfig_bind.sv
rtl/loop_proc/lfg_loop_proc_checker.sv
rtl/loop_proc/lfg_loop_proc_bind.sv
rtl/loop_proc/lfg_loop_prompt_checker.sv
rtl/loop_proc/lfg_loop_prompt_bind.sv
rtl/meas/lfg_meas_checker.sv
rtl/meas/lfg_meas_queue_checker.sv
rtl/meas/lfg_meas_bind.sv
rtl/dma/lfg_dma_checker.sv
rtl/dma/lfg_dma_bind.sv
rtl/regs/lfg_regs_checker.sv
rtl/regs/lfg_regs_bind.sv
rtl/time/lfg_time_checker.sv
rtl/time/lfg_time_bind.sv
rtl/acq/lfg_acq_checker.sv
rtl/acq/lfg_acq_bind.sv
dv/tb/lfg_tb_axi_mem.sv
dv/tb/lfg_tb_axi_check.sv
dv/tb/lfg_tb_front_end.sv
dv/tb/lfg_tb_apb_master.sv
dv/tb/lfg_tb_resets.sv
dv/tb/lfg_tb_watchdog.sv
dv/tb/lfg_tb_ring_reader.sv
dv/tb/lfg_tb_rec_check.sv
dv/tb/lfg_tb_snap_check.sv
dv/tb/lfg_tb_scoreboard.sv
dv/tb/lfg_tb_trace.sv
dv/tb/lfg_tb_dump_count.sv
dv/tb/lfg_tb_top.sv
