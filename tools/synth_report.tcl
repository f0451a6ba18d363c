# Timing summary by pipeline stage

# Read a report without its version line
proc report_lines {path} {
  if {![file exists $path]} {
    fail "missing report $path"
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set lines {}
  foreach line [split $text "\n"] {
    if {[string trim $line] eq "" || [string match "# generated-by:*" $line]} {
      continue
    }
    lappend lines $line
  }
  if {[llength $lines] == 0} {
    fail "empty report $path"
  }
  return $lines
}

# Split a flat name into its levels, without indexes or generate blocks
proc name_levels {name} {
  regsub -all {\[[^]]*\]} $name "" plain
  set levels {}
  foreach level [split $plain .] {
    if {![string match "g_*" $level]} {
      lappend levels $level
    }
  }
  return $levels
}

# Name the stage of an endpoint by its unit path and register prefix
proc endpoint_stage {endpoint} {
  if {[regexp {^(.+)/([^/]+)$} $endpoint -> cell pin]} {
    if {[regexp {^([^$]+)\$} $cell -> register]} {
      set levels [name_levels $register]
      set stage [lindex [split [lindex $levels end] _] 0]
    } elseif {[info exists ::macro_names($cell)]} {
      set levels [name_levels $cell]
      set stage macro
    } else {
      return {}
    }
    set scope [join [lrange $levels 0 end-1] .]
    if {$scope eq ""} {
      set scope $::top
    }
    return [list $scope $stage]
  }
  if {[regexp {^[A-Za-z_][A-Za-z0-9_]*(\[[0-9]+\])?$} $endpoint]} {
    regsub {\[.*$} $endpoint "" port
    return [list outputs [join [lrange [split $port _] 0 1] _]]
  }
  return {}
}

# Read the results of the run
array set result {}
foreach line [report_lines $out_dir/results.rpt] {
  if {[regexp {^(cells|registers) ([0-9]+)$} $line -> key value]
      || [regexp {^(area) ([0-9.]+)$} $line -> key value]
      || [regexp {^(worst slack|total negative slack) (-?[0-9.]+)$} $line -> key value]} {
    set result($key) $value
  } elseif {![regexp {^(cpu|peak memory) } $line] && ![string match "slacks are by *" $line]} {
    fail "results.rpt: unparsed line '$line'"
  }
}
foreach key {cells registers area {worst slack} {total negative slack}} {
  if {![info exists result($key)]} {
    fail "results.rpt: no $key"
  }
}

# Count the macros by kind
set macro_count 0
array set macro_kinds {}
foreach cell [get_cells -hierarchical -filter {is_macro == true} *] {
  set ::macro_names([get_full_name $cell]) 1
  set kind [get_property $cell ref_name]
  if {![info exists macro_kinds($kind)]} {
    set macro_kinds($kind) 0
  }
  incr macro_kinds($kind)
  incr macro_count
}
set macro_text {}
foreach kind [lsort [array names macro_kinds]] {
  lappend macro_text "$kind $macro_kinds($kind)"
}

# Keep the worst path into each stage
proc group_endpoints {path worst_name ends_name} {
  upvar $worst_name worst
  upvar $ends_name ends
  set count 0
  foreach line [report_lines $path] {
    if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} $line -> endpoint slack start]} {
      fail "[file tail $path]: unparsed line '$line'"
    }
    set stage [endpoint_stage $endpoint]
    if {$stage eq ""} {
      fail "[file tail $path]: no stage for endpoint $endpoint"
    }
    incr count
    if {![info exists ends($stage)]} {
      set ends($stage) 0
      set worst($stage) [list $slack $endpoint $start]
    } elseif {$slack < [lindex $worst($stage) 0]} {
      set worst($stage) [list $slack $endpoint $start]
    }
    incr ends($stage)
  }
  return $count
}

array set stage_ends {}
array set stage_worst {}
set endpoint_count [group_endpoints $out_dir/endpoints.rpt stage_worst stage_ends]
if {$endpoint_count >= $endpoint_limit} {
  fail "endpoints.rpt stops at the limit of $endpoint_limit endpoints"
}
progress "$endpoint_count endpoints in [array size stage_ends] stages"

# Repeat for paths that start at registers and macros alone
array set internal_ends {}
array set internal_worst {}
group_endpoints $out_dir/internal.rpt internal_worst internal_ends

# Check the groups against the worst slack of the run
set stages [lsort -real -index 1 [lmap stage [array names stage_ends] {
  list $stage [lindex $stage_worst($stage) 0]
}]]
set worst [lindex $stages 0 1]
if {abs($worst - $result(worst slack)) > 0.01} {
  fail "the worst endpoint ($worst ps) disagrees with the worst slack ($result(worst slack) ps)"
}

# Recognize the lines of a path report that carry no cell
proc path_line_known {line} {
  return [expr {[regexp {^Endpoint \S+, slack -?[0-9.]+$} $line]
      || [regexp {^\s+delay\s+time\s+fanout} $line]
      || [regexp {^\s*-?[0-9.]+\s+-?[0-9.]+\s+(input delay and latency|clock \S+.*)$} $line]
      || [regexp {^\s*-?[0-9.]+\s+-?[0-9.]+\s+[v^]\s+[0-9]+\s+\S+\s+\S+\s+\S+ \(port\) \S+$} $line]
      || [regexp {^\s+-?[0-9.]+\s+(arrival at \S+ \(\S+\)|required)$} $line]}]
}

# Trace the worst path of each stage
set paths [open $out_dir/paths.rpt w]
set rows {}
foreach entry $stages {
  set stage [lindex $entry 0]
  lassign $stage_worst($stage) slack endpoint start
  report_checks -to $endpoint > $out_dir/path.tmp
  set start_cell ""
  set levels 0
  set path_slack ""
  foreach line [report_lines $out_dir/path.tmp] {
    puts $paths $line
    if {[regexp {^Startpoint (\S+), } $line -> path_start]} {
      regsub {/[^/]+$} $path_start "" start_cell
    } elseif {[regexp {^\s*-?[0-9.]+\s+-?[0-9.]+\s+[v^]\s+[0-9]+\s+\S+\s+\S+\s+(\S+)/\S+ -> \S+ \(\S+\) \S+$} \
        $line -> cell]} {
      if {$cell ne $start_cell} {
        incr levels
      }
    } elseif {![regexp {^\s+(-?[0-9.]+)\s+slack \((met|violated)\)$} $line -> path_slack]
        && ![path_line_known $line]} {
      fail "paths.rpt: unparsed line '$line'"
    }
  }
  puts $paths ""
  if {$path_slack eq "" || abs($path_slack - $slack) > 0.01} {
    fail "the path to $endpoint does not give its slack of $slack ps"
  }
  set internal -
  if {[info exists internal_worst($stage)]} {
    set internal [format %.1f [lindex $internal_worst($stage) 0]]
  }
  lappend rows [format "%9.1f %6d %6d %9s  %-28s %s <- %s" $slack $levels $stage_ends($stage) \
      $internal [join $stage " "] $endpoint $start]
}
close $paths
file delete $out_dir/path.tmp

# Write the summary
set clock [lindex [all_clocks] 0]
set period [get_property $clock period]
set missed 0
foreach entry $stages {
  if {[lindex $entry 1] < 0} {
    incr missed
  }
}
set summary [open $out_dir/summary.txt w]
puts $summary "Synthesis of $top, build $build"
puts $summary [format "cells         %d (%d registers)" $result(cells) $result(registers)]
puts $summary [format "area          %.1f um2" $result(area)]
if {$macro_count > 0} {
  puts $summary "macros        $macro_count ([join $macro_text {, }])"
} else {
  puts $summary "macros        0"
}
puts $summary [format "worst slack   %.1f ps on [get_name $clock] (period %.1f ps), total negative slack %.1f ps" \
    $result(worst slack) $period $result(total negative slack)]
puts $summary "endpoints     $endpoint_count in [llength $stages] stages"
puts $summary ""
puts $summary [format "%9s %6s %6s %9s  %-28s %s" slack levels ends internal stage "worst endpoint <- start"]
foreach row $rows {
  puts $summary $row
}
puts $summary ""
if {$missed == 0} {
  puts $summary "result: setup met"
} else {
  puts $summary [format "result: setup missed in %d of %d stages, worst %.1f ps" $missed [llength $stages] $worst]
}
close $summary
progress "summary written to $out_dir/summary.txt"
