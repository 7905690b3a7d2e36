-f rtl/common/common.f
-f rtl/common/checkers.f
dv/tests/common_hs_sync/lfg_common_hs_sync_tb.sv
