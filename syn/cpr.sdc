# Alterf-CPR constraints, times in ps

set clock_period 2777

# Port budgets, as shares of the period
set input_max [expr {0.2 * $clock_period}]
set input_min [expr {0.02 * $clock_period}]
set output_max [expr {0.2 * $clock_period}]
set output_min [expr {0.02 * $clock_period}]

# Clock
create_clock -name clk -period $clock_period [get_ports clk_i]

# Inputs and outputs
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Reset
# The assertion of rst_ni comes within the input delays after a clock edge and clears the handshake and APB
# outputs and the output beat's flags through gates, so it is timed to them against the output delays. Its
# release reaches the logic only through the synchronizer and may come at any time.
set_false_path -rise_from [get_ports rst_ni]
