# Akagera-SLC timing constraints

# Clock
set clk_period [expr {1.0e6 / 600.0}]
create_clock -name clk -period $clk_period [get_ports clk]

# Port clock
# The port delays are given against a virtual copy of clk, so that a layout
# can give it the insertion delay of its clock tree. The registers of the
# neighbouring units sit behind a tree like this one, and against the ideal
# clk the port paths of a unit laid out alone would be padded for hold by
# nearly the whole tree.
create_clock -name clk_ports -period $clk_period

# Port budgets as shares of the period
set input_max [expr {0.20 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.20 * $clk_period}]
set output_min [expr {0.05 * $clk_period}]

# The reset is synchronous and reaches data pins only, so it takes the budget
# of any data input. Its fan-out stays unbuffered until placement repairs it.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_ports -max $input_max $data_inputs
set_input_delay -clock clk_ports -min $input_min $data_inputs

set_output_delay -clock clk_ports -max $output_max [all_outputs]
set_output_delay -clock clk_ports -min $output_min [all_outputs]
