# Epoch latch of the measurement unit at four channels. The latch and stream
# tasks are unbounded proofs by k-induction. The latch_halt task is a bounded
# run of the port checks alone, without the invariants that close the
# induction.
[tasks]
latch
stream
latch_halt

[options]
latch: mode prove
latch: depth 1
stream: mode prove
stream: depth 2
latch_halt: mode bmc
latch_halt: depth 12
timeout 1200

[engines]
latch: smtbmc yices
stream: smtbmc bitwuzla
latch_halt: abc bmc3

[script]
latch: read_slang lfg_pkg.sv lfg_meas_pkg.sv lfg_meas_slots.sv lfg_meas_latch_formal.sv --top lfg_meas_latch_formal
stream: read_slang -D STREAM_CHECKS lfg_pkg.sv lfg_meas_pkg.sv lfg_meas_slots.sv lfg_meas_latch_formal.sv --top lfg_meas_latch_formal
latch_halt: read_slang -D LATCH_WITH_HALT lfg_pkg.sv lfg_meas_pkg.sv lfg_meas_slots.sv lfg_meas_latch_formal.sv --top lfg_meas_latch_formal
prep -top lfg_meas_latch_formal

[files]
../../rtl/pkg/lfg_pkg.sv
../../rtl/meas/lfg_meas_pkg.sv
../../rtl/meas/lfg_meas_slots.sv
lfg_meas_latch_formal.sv
