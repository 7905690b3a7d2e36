rtl/chan_sched/lfg_chan_sched_pkg.sv
rtl/chan_sched/lfg_chan_sched_pick.sv
rtl/chan_sched/lfg_chan_sched_ctrl.sv
rtl/chan_sched/lfg_chan_sched_prefetch.sv
rtl/chan_sched/lfg_chan_sched_ctx.sv
rtl/chan_sched/lfg_chan_sched_commit.sv
rtl/chan_sched/lfg_chan_sched_regs.sv
rtl/chan_sched/lfg_chan_sched.sv
