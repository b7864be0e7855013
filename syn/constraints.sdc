# frame clock, 400 MHz, in picoseconds
set clock_period 2500
set input_max 600
set input_min 50
set output_max 600
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]

# The converter, the stream sink and the APB master launch and capture on the clock as it reaches
# the block's registers. Both corners share these constraints, so the ports' virtual clock carries
# the arrival range of both corners at once, 200 to 580 ps after clk_i, as source latency, and
# make pnr-report checks that the layout's tree lies within it. Network latency would be dropped
# from a virtual clock once the tree is built.
set register_earliest 200
set register_latest 580
create_clock -name clk_reg -period $clock_period
set_clock_latency -source -early $register_earliest [get_clocks clk_reg]
set_clock_latency -source -late $register_latest [get_clocks clk_reg]

# Until the tree is built, clk takes about the earliest arrival at the slow corner, where input
# setup is tightest. Outputs leave flip-flops directly and have more than a nanosecond to spare.
set_clock_latency 437 [get_clocks clk]
set_clock_uncertainty 50 [get_clocks {clk clk_reg}]

set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_max -clock clk_reg $inputs
set_input_delay -min $input_min -clock clk_reg $inputs
set_output_delay -max $output_max -clock clk_reg [all_outputs]
set_output_delay -min $output_min -clock clk_reg [all_outputs]

# the reset only drives the asynchronous inputs of the two-flop synchronizer,
# whose release is timed from its own flops
set_false_path -from [get_ports rst_ni]

# Before placement the synchronized reset is one unbuffered net to every clear pin, so only the
# data pins are timed until then. The layout takes this exception back after the floorplan
# (syn/pnr/time_resets.tcl), and the reset's recovery and removal are signed off with the rest.
set_false_path -to [all_registers -async_pins]
