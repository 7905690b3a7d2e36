# Constraints for one unit synthesized on its own, times in ps. The clocks and
# their margins are those of the block.
#
# Budgets at the unit border. A path between two units runs from a register of
# one, through the glue, to a register of the other, and must fit one period
# less the 5% margin. Every port takes half the period as its outside delay, so
# each unit keeps 45% of the period for its side once the margin is taken, and
# the glue and its wires get the last 5%. A path from a top-level port is held
# to 40% outside the block, well inside the same budget.

set core_period 2222
set sample_period 24438
set border_share 0.50

create_clock -name clk -period $core_period [get_ports clk]
set_clock_uncertainty -setup [expr {0.05 * $core_period}] [get_clocks clk]

# The sample clock of the sample input and time units
if {[llength [get_ports -quiet smp_clk]] > 0} {
  create_clock -name smp_clk -period $sample_period [get_ports smp_clk]
  set_clock_uncertainty -setup [expr {0.05 * $sample_period}] [get_clocks smp_clk]

  # Crossings, bounded to one core period as in the block's constraints.
  # Hold is not checked between the clocks, which have no phase relation.
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks clk] -to [get_clocks smp_clk]
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks smp_clk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks smp_clk]
  set_false_path -hold -from [get_clocks smp_clk] -to [get_clocks clk]
}

# Port groups
set async_names {smp_rst_n pps_in}
set sample_names {}
foreach port [get_ports -quiet {l1_i l1_q l5_i l5_q *_mag l1_gain* l5_gain* smp_tick* pps_out}] {
  lappend sample_names [get_name $port]
}
set core_inputs {}
set sample_inputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_name $port]
  if {[lsearch -exact $sample_names $name] >= 0} {
    lappend sample_inputs $port
  } elseif {[lsearch -exact $async_names $name] < 0} {
    lappend core_inputs $port
  }
}
set core_outputs {}
set sample_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact $sample_names [get_name $port]] >= 0} {
    lappend sample_outputs $port
  } else {
    lappend core_outputs $port
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# Border budgets, and 5% of the period as hold margin
set_input_delay -clock clk -max [expr {$border_share * $core_period}] $core_inputs
set_input_delay -clock clk -min [expr {0.05 * $core_period}] $core_inputs
set_output_delay -clock clk -max [expr {$border_share * $core_period}] $core_outputs
set_output_delay -clock clk -min [expr {-0.05 * $core_period}] $core_outputs

if {[llength $sample_inputs] > 0} {
  set_input_delay -clock smp_clk -max [expr {$border_share * $sample_period}] $sample_inputs
  set_input_delay -clock smp_clk -min [expr {0.05 * $sample_period}] $sample_inputs
}
if {[llength $sample_outputs] > 0} {
  set_output_delay -clock smp_clk -max [expr {$border_share * $sample_period}] $sample_outputs
  set_output_delay -clock smp_clk -min [expr {-0.05 * $sample_period}] $sample_outputs
}

# The raw sample reset and the PPS input enter through two-flop synchronizers
set async_inputs [get_ports -quiet $async_names]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}
