# Synthesis of one build

proc fail {message} {
  puts "synth: FAIL: $message"
  exit 3
}

proc progress {message} {
  puts "synth: $message"
  flush stdout
}

proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    fail "$name is not set"
  }
  return $::env($name)
}

# Read the file list, which holds source paths and include folders only
proc read_file_list {path} {
  set sources {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[regexp {^\+incdir\+(.+?)\+?$} $line -> folder]} {
      lappend ::include_folders $folder
      continue
    }
    if {[string match "-*" $line] || [string match "+*" $line]} {
      fail "$path: option '$line' is not understood"
    }
    lappend sources $line
  }
  close $channel
  return $sources
}

set top [setting SYNTH_TOP]
set build [setting SYNTH_BUILD]
set out_dir [setting SYNTH_DIR]
set include_folders [setting SYNTH_INCLUDE]
set sources [read_file_list [setting SYNTH_FILE_LIST]]
set parameters {}
if {[info exists env(SYNTH_TOP_PARAMS)]} {
  set parameters $env(SYNTH_TOP_PARAMS)
}

# Read the cell library first, since it sets the time unit
progress "reading [llength [setting SYNTH_CELL_LIBS]] cell and [llength [setting SYNTH_MACRO_LIBS]] macro libraries"
read_liberty {*}[setting SYNTH_CELL_LIBS]
read_liberty {*}[setting SYNTH_MACRO_LIBS]
set_dont_use [setting SYNTH_DONT_USE]

# Set the build rules
# Nets into many register and macro data pins get buffers here, as do nets
# over the fan-out limit below, so the path report does not show misses that
# repair after placement removes.
set_design_rules -same_polarity
set_thread_count [setting SYNTH_THREADS]
set_layout_estimate -figures {pin_trees 4}
set_reset_inputs [setting SYNTH_RESET]

# Name the design
# Modules that the file list lacks come from the include folders, as in lint.
set rtl_options [list -top $top]
foreach folder $include_folders {
  lappend rtl_options -include $folder -library_dir $folder
}
foreach define [setting SYNTH_DEFINES] {
  lappend rtl_options -define $define
}
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}
read_rtl {*}$rtl_options {*}$sources

# Build and write the netlist
progress "linking and synthesizing $top ([llength $sources] sources)"
read_sdc [setting SYNTH_SDC]
set_max_fanout 16 [current_design]
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  progress "writing the inner stages for equivalence checking to $env(SYNTH_STAGES)"
  synthesize -stages $env(SYNTH_STAGES)
} else {
  synthesize
}
write_netlist $out_dir/$top.v
progress "netlist written to $out_dir/$top.v"

# Write the tool's reports
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_check_types > $out_dir/limits.rpt
set endpoint_limit 10000000
report_checks -format end -group_path_count $endpoint_limit > $out_dir/endpoints.rpt
report_checks -from [all_registers -clock_pins] -format end -group_path_count $endpoint_limit \
    > $out_dir/internal.rpt
progress "reports written"

source tools/synth_report.tcl
