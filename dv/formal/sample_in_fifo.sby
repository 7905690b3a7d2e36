# The sample FIFOs are lfg_async_fifo at depth 8 with 304-bit entries (the
# 256-bit word and its tag). async_fifo.sby proves the FIFO at that depth and
# width 4, since the data width does not enter the control logic. Here the
# ring writer behind them is proved with free 304-bit FIFO heads, unbounded by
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
