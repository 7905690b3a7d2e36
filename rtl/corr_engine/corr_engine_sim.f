rtl/corr_engine/lfg_corr_engine_checker.sv
rtl/corr_engine/lfg_corr_engine_bind.sv
