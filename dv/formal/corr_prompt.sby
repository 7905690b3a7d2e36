# Prompt of every sample of the correlator engine across a bank switch, bounded
# at 11 steps: a reset, then the first group of a burst through every stage,
# the second through the bank flag and the third through the prompt
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 11
timeout 1800

[engines]
bmc: smtbmc yices

[script]
read_slang lfg_pkg.sv lfg_burst_if.sv lfg_evt_if.sv lfg_corr_pkg.sv lfg_corr_setup.sv lfg_corr_front.sv lfg_corr_accum.sv lfg_corr_events.sv lfg_corr_engine.sv lfg_corr_prompt_formal.sv --top lfg_corr_prompt_formal
prep -top lfg_corr_prompt_formal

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
lfg_corr_prompt_formal.sv
