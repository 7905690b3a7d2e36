-f rtl/common/common.f
-f rtl/common/checkers.f
dv/tests/common_async_fifo/lfg_common_async_fifo_tb.sv
