rtl/corr_engine/lfg_corr_pkg.sv
rtl/corr_engine/lfg_corr_setup.sv
rtl/corr_engine/lfg_corr_front.sv
rtl/corr_engine/lfg_corr_accum.sv
rtl/corr_engine/lfg_corr_events.sv
rtl/corr_engine/lfg_corr_engine.sv
