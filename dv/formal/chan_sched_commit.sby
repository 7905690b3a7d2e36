# Commit state of the scheduler across bursts at four channels: switch fields
# and bank of every burst, the engine after the switch dump and the bank flip
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 30
timeout 2400

[engines]
smtbmc yices

[script]
read_slang -D LFG_FORMAL lfg_pkg.sv lfg_ram_pkg.sv lfg_ram_2p.sv lfg_chan_sched_pkg.sv lfg_chan_sched_pick.sv lfg_chan_sched_ctrl.sv lfg_chan_sched_commit.sv lfg_chan_sched_formal_loop.sv lfg_chan_sched_commit_formal.sv --top lfg_chan_sched_commit_formal
prep -top lfg_chan_sched_commit_formal

[files]
../../rtl/pkg/lfg_pkg.sv
../../rtl/common/lfg_ram_pkg.sv
../../rtl/common/lfg_ram_2p.sv
../../rtl/chan_sched/lfg_chan_sched_pkg.sv
../../rtl/chan_sched/lfg_chan_sched_pick.sv
../../rtl/chan_sched/lfg_chan_sched_ctrl.sv
../../rtl/chan_sched/lfg_chan_sched_commit.sv
lfg_chan_sched_formal_loop.sv
lfg_chan_sched_commit_formal.sv
