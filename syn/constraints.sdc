# frame clock, 400 MHz, in picoseconds
set clock_period 2500
set input_max 600
set input_min 50
set output_max 600
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# the reset only drives the asynchronous inputs of the two-flop synchronizer,
# whose release is timed from its own flops
set_false_path -from [get_ports rst_ni]
