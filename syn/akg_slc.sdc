# Akagera-SLC timing constraints

# Clock
set clk_period [expr {1.0e6 / 600.0}]
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets as shares of the period
set input_max [expr {0.20 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.20 * $clk_period}]
set output_min [expr {0.05 * $clk_period}]

# The reset is synchronous and reaches data pins only, so it takes the budget
# of any data input. Its fan-out stays unbuffered until placement repairs it.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs

set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
