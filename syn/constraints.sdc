# cbp_top timing constraints, one clock at 575 MHz, times in ps

# The flow reads the period for ABC from the clk_period line
set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set data_outputs [all_outputs]

# The ports face registered AXI4-Lite and AXI4-Stream logic of the host ASIC. We leave 30% of
# the period to the far side for its clock-to-output and wire at an input, and for its wire and
# setup at an output. The minimum input delay of 5% stands for the fastest clock-to-output of a
# neighbouring flop, and the minimum output delay of -2% asks for 35 ps of hold at the receiver.
set io_max [expr {0.30 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_min [expr {-0.02 * $clk_period}]

set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $io_max $data_outputs
set_output_delay -clock clk -min $output_min $data_outputs
