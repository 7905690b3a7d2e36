# Width mode of one band with free block completions, time lost, stamps and
# writes, unbounded by k-induction of depth 4.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang lfg_pkg.sv lfg_sample_width.sv lfg_sample_width_prop.sv --top lfg_sample_width_prop
prep -top lfg_sample_width_prop

[files]
../../rtl/pkg/lfg_pkg.sv
../../rtl/sample_in/lfg_sample_width.sv
lfg_sample_width_prop.sv
