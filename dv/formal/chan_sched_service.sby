# Service bound and single flight of the scheduler at four channels, proved
# unbounded by k-induction
[options]
mode prove
depth 6
timeout 1200

[engines]
smtbmc yices

[script]
read_slang -D LFG_FORMAL lfg_pkg.sv lfg_chan_sched_pkg.sv lfg_chan_sched_pick.sv lfg_chan_sched_ctrl.sv lfg_chan_sched_formal_loop.sv lfg_chan_sched_service_formal.sv --top lfg_chan_sched_service_formal
prep -top lfg_chan_sched_service_formal

[files]
../../rtl/pkg/lfg_pkg.sv
../../rtl/chan_sched/lfg_chan_sched_pkg.sv
../../rtl/chan_sched/lfg_chan_sched_pick.sv
../../rtl/chan_sched/lfg_chan_sched_ctrl.sv
lfg_chan_sched_formal_loop.sv
lfg_chan_sched_service_formal.sv
