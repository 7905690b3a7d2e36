-f dv/tb/chan_sched_tb.f
