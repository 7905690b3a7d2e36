# Service bound and single flight of the scheduler at four channels
[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 40
prove: mode prove

[engines]
bmc: smtbmc yices
prove: abc pdr

[script]
read_slang -D LFG_FORMAL lfg_pkg.sv lfg_chan_sched_pkg.sv lfg_chan_sched_pick.sv lfg_chan_sched_ctrl.sv lfg_chan_sched_service_formal.sv --top lfg_chan_sched_service_formal
prep -top lfg_chan_sched_service_formal

[files]
../../rtl/pkg/lfg_pkg.sv
../../rtl/chan_sched/lfg_chan_sched_pkg.sv
../../rtl/chan_sched/lfg_chan_sched_pick.sv
../../rtl/chan_sched/lfg_chan_sched_ctrl.sv
lfg_chan_sched_service_formal.sv
