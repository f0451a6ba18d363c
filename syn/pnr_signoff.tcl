# Layout sign-off figures

# Load the final layout with its extracted wires
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set signoff_file $::env(REPORTS_DIR)/akg_signoff.rpt
set signoff [open $signoff_file w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Count the cells of the netlist and their area
# Taps, end caps and fillers are left out, as in the written netlist.
set physical_only [find_physical_only_masters]
set cell_count 0
set macro_count 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cell_count
  if {[$master getType] eq "BLOCK"} {
    incr macro_count
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $signoff "design $::env(DESIGN_NAME)"
puts $signoff "cells $cell_count"
puts $signoff "macros $macro_count"
puts $signoff [format "area %.1f" $cell_area]

# Count signal nets without wires
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "nets $signal_nets"
puts $signoff "unrouted $unrouted"

# Report the worst slack of each corner
foreach corner $::env(CORNERS) {
  puts $signoff [format "setup %s %.2f" $corner [sta::worst_slack -max -corner $corner]]
  puts $signoff [format "hold %s %.2f" $corner [sta::worst_slack -min -corner $corner]]
}

# Check the final layout against the routing rules
# The detailed router's own report predates the fill step, so the rules are
# checked again on what is written out.
drt::check_drc -output_file $::env(REPORTS_DIR)/akg_drc.rpt
puts $signoff "drc_report akg_drc.rpt"
close $signoff
puts "sign-off figures written to $signoff_file"
