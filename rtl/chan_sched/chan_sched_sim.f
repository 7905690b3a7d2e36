-f rtl/chan_sched/chan_sched.f
rtl/chan_sched/lfg_chan_sched_checker.sv
rtl/chan_sched/lfg_chan_sched_bind.sv
