# Configuration of every sample of the correlator engine on its selection
# logic, with the arithmetic cut out. The taps and replica tasks assume what
# the select task proves.
[tasks]
select
taps
replica

[options]
mode prove
select: depth 2
taps: depth 1
replica: depth 1
timeout 1800

[engines]
smtbmc bitwuzla

[script]
select: read_slang -D CHECK_SELECT lfg_pkg.sv lfg_burst_if.sv lfg_evt_if.sv lfg_corr_pkg.sv lfg_corr_setup.sv lfg_corr_front.sv lfg_corr_accum.sv lfg_corr_events.sv lfg_corr_engine.sv lfg_corr_switch_formal.sv --top lfg_corr_switch_formal
taps: read_slang -D CHECK_TAPS lfg_pkg.sv lfg_burst_if.sv lfg_evt_if.sv lfg_corr_pkg.sv lfg_corr_setup.sv lfg_corr_front.sv lfg_corr_accum.sv lfg_corr_events.sv lfg_corr_engine.sv lfg_corr_switch_formal.sv --top lfg_corr_switch_formal
replica: read_slang -D CHECK_REPLICA lfg_pkg.sv lfg_burst_if.sv lfg_evt_if.sv lfg_corr_pkg.sv lfg_corr_setup.sv lfg_corr_front.sv lfg_corr_accum.sv lfg_corr_events.sv lfg_corr_engine.sv lfg_corr_switch_formal.sv --top lfg_corr_switch_formal
prep -top lfg_corr_switch_formal
# Cut the arithmetic: the setup constants and the code and tap positions of
# stages 3 and 4 become free in every cycle. An adder has no select input and
# only combines values already chosen for one sample, so a wrong bank, slot or
# lane still shows up for some free value.
cutpoint w:u_engine.setup_const
cutpoint w:u_engine.u_front.s3_code_q w:u_engine.u_front.s3_int_q w:u_engine.u_front.s3_lane_hi_q w:u_engine.u_front.s3_code_carry_q
cutpoint w:u_engine.u_front.s4_prompt_q w:u_engine.u_front.s4_tap_hi_q w:u_engine.u_front.s4_tap_carry_q w:u_engine.u_front.s4_half_q
opt_clean

[files]
../../rtl/pkg/lfg_pkg.sv
../../rtl/if/lfg_burst_if.sv
../../rtl/if/lfg_evt_if.sv
../../rtl/corr_engine/lfg_corr_pkg.sv
../../rtl/corr_engine/lfg_corr_setup.sv
../../rtl/corr_engine/lfg_corr_front.sv
../../rtl/corr_engine/lfg_corr_accum.sv
../../rtl/corr_engine/lfg_corr_events.sv
../../rtl/corr_engine/lfg_corr_engine.sv
lfg_corr_switch_formal.sv
