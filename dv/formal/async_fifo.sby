# Async FIFO at width 4, bounded to 48 steps of the formal clock. That covers
# the power-up reset, traffic, and a second reset of either side or both up
# to its release.
[options]
mode bmc
depth 48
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
