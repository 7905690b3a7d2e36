#!/bin/sh
# Equivalence of the correlator engine with and without fault m85, by
# induction over every matched signal, with the faulty register left unmatched
set -e
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$root/build/equiv_m85
mkdir -p "$work"
cd "$work"

# Faulty copy of the front
front=$root/rtl/corr_engine/lfg_corr_front.sv
sed "187s/code_carry_q <= 1'b0;/code_carry_q <= 1'b1;/" "$front" > lfg_corr_front_m85.sv
if cmp -s "$front" lfg_corr_front_m85.sv; then
  echo "equiv_m85: line 187 of the front no longer holds the fault's old text" >&2
  exit 1
fi

printf 'u_engine.u_front.code_carry_q\n' > blacklist.txt
head="$root/rtl/pkg/lfg_pkg.sv $root/rtl/if/lfg_burst_if.sv $root/rtl/if/lfg_evt_if.sv $root/rtl/corr_engine/lfg_corr_pkg.sv $root/rtl/corr_engine/lfg_corr_setup.sv"
tail="$root/rtl/corr_engine/lfg_corr_accum.sv $root/rtl/corr_engine/lfg_corr_events.sv $root/rtl/corr_engine/lfg_corr_engine.sv $root/dv/mutants/lfg_corr_engine_open.sv --top lfg_corr_engine_open"

cat > equiv.ys <<SCRIPT
read_slang $head $front $tail
prep -flatten -top lfg_corr_engine_open
rename lfg_corr_engine_open gold
design -stash gold
read_slang $head $work/lfg_corr_front_m85.sv $tail
prep -flatten -top lfg_corr_engine_open
rename lfg_corr_engine_open gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
opt_clean
equiv_make -blacklist blacklist.txt gold gate equiv
hierarchy -top equiv
equiv_induct -seq 2
equiv_status -assert
SCRIPT

yosys -ql equiv.log equiv.ys
echo "equiv_m85: proved, see $work/equiv.log"
