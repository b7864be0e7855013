# frame clock, 400 MHz, in picoseconds
set clock_period 2500
set input_max 600
set input_min 50
set output_max 600
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]

# The converter and the stream sink launch and capture with the clock as it arrives at the
# registers, so the ports are timed against virtual clocks that carry the clock tree's insertion
# delay as source latency, because a virtual clock's network latency is dropped once the tree is
# built. Inputs take an edge near the latest arrival at the slow corner and outputs one below the
# earliest at the fast corner, so that neither side needs hold buffers where the tree is shorter or
# longer. Until the tree is built clk carries the latest arrival as its ideal latency.
set tree_latest 500
set tree_earliest 150
create_clock -name clk_in -period $clock_period
create_clock -name clk_out -period $clock_period
set_clock_latency -source $tree_latest [get_clocks clk_in]
set_clock_latency -source $tree_earliest [get_clocks clk_out]
set_clock_latency $tree_latest [get_clocks clk]
set_clock_uncertainty 50 [get_clocks {clk clk_in clk_out}]

set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_max -clock clk_in $inputs
set_input_delay -min $input_min -clock clk_in $inputs
set_output_delay -max $output_max -clock clk_out [all_outputs]
set_output_delay -min $output_min -clock clk_out [all_outputs]

# the reset only drives the asynchronous inputs of the two-flop synchronizer,
# whose release is timed from its own flops
set_false_path -from [get_ports rst_ni]

# Before placement the synchronized reset is one unbuffered net to every clear pin, so only the
# data pins are timed until then. The layout takes this exception back after the floorplan
# (syn/pnr/time_resets.tcl), and the reset's recovery and removal are signed off with the rest.
set_false_path -to [all_registers -async_pins]
