# Llanfyllin-GNSS constraints, times in ps

set core_period 2222
set sample_period 24438

create_clock -name clk -period $core_period [get_ports clk]
create_clock -name smp_clk -period $sample_period [get_ports smp_clk]

# Crossings between the clocks
# Every path between clk and smp_clk ends in the first flop of a synchronizer,
# in a FIFO's read-side registers or in a handshake's data register. The FIFO
# word and the handshake word are captured a fixed number of destination
# cycles after the synchronized pointer or request, and the bits of a Gray
# pointer must land within one period of the clock that moves them. We bound
# every such path to one core period, the shorter of the two, and leave out
# the clock latency because the two clocks have no phase relation.
set crossing_delay $core_period
set_max_delay -ignore_clock_latency $crossing_delay -from [get_clocks clk] -to [get_clocks smp_clk]
set_max_delay -ignore_clock_latency $crossing_delay -from [get_clocks smp_clk] -to [get_clocks clk]

# Hold is not checked between the clocks, since any edge of one can fall just
# after an edge of the other. The synchronizers and the two protocols keep a
# changing word out of the receiving logic.
set_false_path -hold -from [get_clocks clk] -to [get_clocks smp_clk]
set_false_path -hold -from [get_clocks smp_clk] -to [get_clocks clk]

# Synthesis spends every spare picosecond on area and keeps no margin of its
# own, so we hold back 5% of each period for what layout loses on wires and
# clock skew. This tightens the clocks and relaxes no path.
set_clock_uncertainty -setup [expr {0.05 * $core_period}] [get_clocks clk]
set_clock_uncertainty -setup [expr {0.05 * $sample_period}] [get_clocks smp_clk]

# Port groups
set core_inputs [get_ports {paddr* psel penable pwrite pwdata* pstrb* pprot* awready wready bid* bresp* bvalid}]
set core_outputs [get_ports {prdata* pready pslverr awid* awaddr* awlen* awsize* awburst* awcache* awprot* awvalid wdata* wstrb* wlast wvalid bready irq_*}]
set sample_inputs [get_ports {l1_i l1_q l5_i l5_q l1_i_mag l1_q_mag l5_i_mag l5_q_mag}]
set sample_outputs [get_ports {pps_out l1_gain* l5_gain*}]

# Drive and load at the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $core_inputs $sample_inputs]
set_load 2.0 [all_outputs]

# The other side takes 40% of the period, and holds for 5% of it
set_input_delay -clock clk -max [expr {0.40 * $core_period}] $core_inputs
set_input_delay -clock clk -min [expr {0.05 * $core_period}] $core_inputs
set_output_delay -clock clk -max [expr {0.40 * $core_period}] $core_outputs
set_output_delay -clock clk -min [expr {-0.05 * $core_period}] $core_outputs

set_input_delay -clock smp_clk -max [expr {0.40 * $sample_period}] $sample_inputs
set_input_delay -clock smp_clk -min [expr {0.05 * $sample_period}] $sample_inputs
set_output_delay -clock smp_clk -max [expr {0.40 * $sample_period}] $sample_outputs
set_output_delay -clock smp_clk -min [expr {-0.05 * $sample_period}] $sample_outputs

# The PPS input and both raw resets are asynchronous and enter the design only
# through two-flop synchronizers, so no path from them is timed.
set_false_path -from [get_ports {pps_in rst_n smp_rst_n}]
