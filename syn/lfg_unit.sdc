# Constraints for one unit synthesized on its own, times in ps. The core clock
# and its margin are those of the block, and every other port is a core port.

set core_period 2222

create_clock -name clk -period $core_period [get_ports clk]
set_clock_uncertainty -setup [expr {0.05 * $core_period}] [get_clocks clk]

set unit_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
set_load 2.0 [all_outputs]

set_input_delay -clock clk -max [expr {0.40 * $core_period}] $unit_inputs
set_input_delay -clock clk -min [expr {0.05 * $core_period}] $unit_inputs
set_output_delay -clock clk -max [expr {0.40 * $core_period}] [all_outputs]
set_output_delay -clock clk -min [expr {-0.05 * $core_period}] [all_outputs]
