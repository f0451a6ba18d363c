# Port paths of one unit

foreach name {PORT_PATHS_UNIT PORT_PATHS_NETLIST PORT_PATHS_LIBS PORT_PATHS_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "port paths: FAIL: $name is not set"
    exit 1
  }
}
set unit $::env(PORT_PATHS_UNIT)

# Load the synthesized netlist at the slow corner
foreach library $::env(PORT_PATHS_LIBS) {
  read_liberty $library
}
read_verilog $::env(PORT_PATHS_NETLIST)
link_design $unit

# Time every port from the ideal clock edge
# With zero port delays, an output's arrival is its delay from the edge and
# an input's slack is the latest time at which it may arrive.
set period [expr {1.0e6 / 600.0}]
create_clock -name clk -period $period [get_ports clk]
set data_inputs [get_ports -filter "direction == input" *]
set data_inputs [lsearch -all -inline -not -exact $data_inputs [get_ports clk]]
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]

# Group the port bits by name
proc port_groups {ports} {
  set groups [dict create]
  foreach port $ports {
    regsub {\[[0-9]+\]$} [get_full_name $port] "" name
    dict lappend groups $name $port
  }
  return $groups
}
set input_groups [port_groups $data_inputs]
set output_groups [port_groups [all_outputs]]

proc ps {seconds} {
  return [format %.1f [expr {$seconds * 1.0e12}]]
}

set out [open $::env(PORT_PATHS_OUT) w]
puts $out "unit $unit"
dict for {name ports} $input_groups {
  puts $out "port in $name [llength $ports]"
}
dict for {name ports} $output_groups {
  puts $out "port out $name [llength $ports]"
}

# Record the latest arrival at each output from a register
dict for {name ports} $output_groups {
  set ends [find_timing_paths -from [all_registers -clock_pins] -to $ports -group_path_count 1 -endpoint_path_count 1]
  if {[llength $ends] > 0} {
    puts $out "reg out $name [ps [[lindex $ends 0] data_arrival_time]]"
  }
}

# Record the longest path from each input to each output
dict for {input ports} $input_groups {
  set worst [dict create]
  foreach end [find_timing_paths -from $ports -to [all_outputs] -group_path_count 100000 -endpoint_path_count 1] {
    regsub {\[[0-9]+\]$} [get_full_name [[$end path] pin]] "" output
    set arrival [$end data_arrival_time]
    if {![dict exists $worst $output] || $arrival > [dict get $worst $output]} {
      dict set worst $output $arrival
    }
  }
  dict for {output arrival} $worst {
    puts $out "comb $input $output [ps $arrival]"
  }
}

# Record the latest arrival that each input's register and macro paths allow
set_false_path -to [all_outputs]
dict for {name ports} $input_groups {
  set ends [find_timing_paths -from $ports -group_path_count 1 -endpoint_path_count 1]
  if {[llength $ends] > 0} {
    puts $out "reg in $name [ps [[lindex $ends 0] slack]]"
  }
}
close $out
puts "port paths: $unit written to $::env(PORT_PATHS_OUT)"
