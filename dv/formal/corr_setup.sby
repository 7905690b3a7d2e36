# Per-burst constants of the correlator engine: each bank's taps, lane offsets
# and steps come from that bank's fields alone, and the taps and dump flag
# have their values
[tasks]
prove

[options]
prove: mode prove
prove: depth 2
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang lfg_pkg.sv lfg_corr_pkg.sv lfg_corr_setup.sv lfg_corr_setup_formal.sv --top lfg_corr_setup_formal
prep -top lfg_corr_setup_formal

[files]
../../rtl/pkg/lfg_pkg.sv
../../rtl/corr_engine/lfg_corr_pkg.sv
../../rtl/corr_engine/lfg_corr_setup.sv
lfg_corr_setup_formal.sv
