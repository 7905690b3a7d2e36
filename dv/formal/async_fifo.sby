# Async FIFO at width 4 with free clocks of any ratio, bounded to 32 steps of
# the formal clock. A clock takes two steps a cycle and a round at least two,
# so the power-up reset and the shortest interval before a second reset take
# at least 8 steps each.
[options]
mode bmc
depth 32
multiclock on

[engines]
abc bmc3

[script]
read_slang lfg_async_fifo.sv lfg_sync2.sv lfg_async_fifo_prop.sv --top lfg_async_fifo_prop
prep -top lfg_async_fifo_prop

[files]
../../rtl/common/lfg_async_fifo.sv
../../rtl/common/lfg_sync2.sv
lfg_async_fifo_prop.sv
