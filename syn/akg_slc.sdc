# Akagera-SLC timing constraints

# Clock
set clk_period [expr {1.0e6 / 600.0}]
create_clock -name clk -period $clk_period [get_ports clk]

# Port reference
# Every port delay counts from the clock's arrival at one register of the
# design, so that after the clock tree is built each corner times the ports
# against the insertion delay of its own tree, as it would see the registers
# of a neighbouring unit behind a tree like this one. Before the tree the
# clock is ideal and the reference adds nothing. Macro clock pins are passed
# over, since the tree reaches them early, and the first register clock pin
# by name is taken.
set references {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set name [get_full_name $pin]
  if {[string match */CLK $name]} {
    lappend references [list $name $pin]
  }
}
set port_reference [lindex [lsort -index 0 $references] 0 1]

# Slice port budgets as shares of the period
set input_max [expr {0.20 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.20 * $clk_period}]
set output_min [expr {0.05 * $clk_period}]

# The reset is synchronous and reaches data pins only, so it takes the budget
# of any data input. Its fan-out stays unbuffered until placement repairs it.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -reference_pin $port_reference -max $input_max $data_inputs
set_input_delay -clock clk -reference_pin $port_reference -min $input_min $data_inputs

set_output_delay -clock clk -reference_pin $port_reference -max $output_max [all_outputs]
set_output_delay -clock clk -reference_pin $port_reference -min $output_min [all_outputs]

# Budgets between units
# Each net between units is due at one share of the period, and the ports
# that a unit of the slice has give it that budget in place of the slice's.
# An output must also hold its value until unit_min after the edge, since the
# receiving input is timed for hold from then.
set unit_min [expr {0.01 * $clk_period}]

proc port_budget {share outputs inputs} {
  global clk_period unit_min port_reference
  set arrival [expr {$share * $clk_period}]
  foreach name $outputs {
    set ports [get_ports -quiet -filter "direction == output" $name]
    if {[llength $ports] > 0} {
      set_output_delay -clock clk -reference_pin $port_reference -max [expr {$clk_period - $arrival}] $ports
      set_output_delay -clock clk -reference_pin $port_reference -min [expr {-$unit_min}] $ports
    }
  }
  foreach name $inputs {
    set ports [get_ports -quiet -filter "direction == input" $name]
    if {[llength $ports] > 0} {
      set_input_delay -clock clk -reference_pin $port_reference -max $arrival $ports
      set_input_delay -clock clk -reference_pin $port_reference -min $unit_min $ports
    }
  }
}

# Read the budgets from beside this file
# The layout reads its first copy of this file from its results folder, so
# there the budgets are found beside the layout settings instead.
set budget_file [file join [file dirname [info script]] akg_ports.sdc]
if {![file exists $budget_file] && [info exists ::env(DESIGN_DIR)]} {
  set budget_file [file join $::env(DESIGN_DIR) akg_ports.sdc]
}
source $budget_file
