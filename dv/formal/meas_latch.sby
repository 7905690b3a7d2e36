# Epoch latch of the measurement unit at four channels, with latches and halts
# of one channel free to meet in one cycle, proved unbounded by k-induction
[tasks]
latch
stream

[options]
latch: mode prove
latch: depth 2
stream: mode prove
stream: depth 2
timeout 1200

[engines]
latch: smtbmc yices
stream: smtbmc bitwuzla

[script]
latch: read_slang lfg_pkg.sv lfg_meas_pkg.sv lfg_meas_slots.sv lfg_meas_latch_formal.sv --top lfg_meas_latch_formal
stream: read_slang -D STREAM_CHECKS lfg_pkg.sv lfg_meas_pkg.sv lfg_meas_slots.sv lfg_meas_latch_formal.sv --top lfg_meas_latch_formal
prep -top lfg_meas_latch_formal

[files]
../../rtl/pkg/lfg_pkg.sv
../../rtl/meas/lfg_meas_pkg.sv
../../rtl/meas/lfg_meas_slots.sv
lfg_meas_latch_formal.sv
