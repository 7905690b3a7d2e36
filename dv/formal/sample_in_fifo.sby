# The sample FIFOs are lfg_async_fifo at depth 8, which async_fifo.sby proves
# at that depth (the data width does not enter the control logic). Here the
# ring writer behind them is proved with free FIFO heads, unbounded by
# k-induction of depth 12.
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang lfg_pkg.sv lfg_sample_writer.sv lfg_sample_writer_prop.sv --top lfg_sample_writer_prop
prep -top lfg_sample_writer_prop

[files]
../../rtl/pkg/lfg_pkg.sv
../../rtl/sample_in/lfg_sample_writer.sv
lfg_sample_writer_prop.sv
