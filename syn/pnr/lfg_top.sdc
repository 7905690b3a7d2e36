# Layout constraints, the block's own plus delays on the asynchronous inputs

source $::env(BLOCK_SDC)

# Asynchronous inputs. They stay false paths, and the delays only give every
# port a minimum and a maximum.
set async_core_inputs [get_ports rst_n]
set async_sample_inputs [get_ports {smp_rst_n pps_in}]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $async_core_inputs $async_sample_inputs]
set_input_delay -clock clk -max [expr {0.40 * $core_period}] $async_core_inputs
set_input_delay -clock clk -min [expr {0.05 * $core_period}] $async_core_inputs
set_input_delay -clock smp_clk -max [expr {0.40 * $sample_period}] $async_sample_inputs
set_input_delay -clock smp_clk -min [expr {0.05 * $sample_period}] $async_sample_inputs
