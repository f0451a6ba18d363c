# Macro pin columns off the M5 tracks

# Move each macro by less than one M5 pitch so that no M5 track runs over its pin column
# The macros' M4 pins sit 24 nm from the ends of their M4 supply straps. Where an M5 track
# crosses the pins, the router reaches them with vias whose M4 enclosure breaks the spacing
# to the straps, and it does not clean these up. From beside the macro on M4 it reaches them
# without faults.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set m5_pitch [expr {round(0.048 * $dbu)}]
set m5_offset [expr {round(0.012 * $dbu)}]
set pin_width [expr {round(0.024 * $dbu)}]

# Tell whether a column from x to x plus the pin width holds an M5 track
proc track_in_column {x m5_offset m5_pitch pin_width} {
  set first [expr {$x - $m5_offset}]
  set track [expr {$m5_offset + int(ceil(double($first) / $m5_pitch)) * $m5_pitch}]
  return [expr {$track <= $x + $pin_width}]
}

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "BLOCK"} {
    continue
  }
  lassign [$inst getLocation] x y
  set left [[$inst getBBox] xMin]
  set width [$master getWidth]
  set orient [$inst getOrient]
  set status [$inst getPlacementStatus]

  # Find the pin column, on the left edge or, mirrored, on the right
  if {$orient in {R0 MX}} {
    set pin_offset 0
  } else {
    set pin_offset [expr {$width - $pin_width}]
  }

  # Try the nearest shifts first, within the core
  set moved 0
  for {set step 0} {$step < $m5_pitch && !$moved} {incr step} {
    foreach shift [list $step [expr {-$step}]] {
      set new_left [expr {$left + $shift}]
      if {$new_left < [$core xMin] || $new_left + $width > [$core xMax]} {
        continue
      }
      if {![track_in_column [expr {$new_left + $pin_offset}] $m5_offset $m5_pitch $pin_width]} {
        if {$shift != 0} {
          $inst setPlacementStatus PLACED
          $inst setLocation [expr {$x + $shift}] $y
          $inst setPlacementStatus $status
          puts "macro shift: [$inst getName] by [expr {double($shift) / $dbu}] um"
        }
        set moved 1
        break
      }
    }
  }
  if {!$moved} {
    puts "macro shift: no clear column for [$inst getName]"
  }
}
