# After macro placement: every macro moves to the nearest place where its pins lie on M4 tracks,
# its pin column midway between two M5 tracks and its pin edge clear of the M5 supply stripes,
# without meeting another macro or the core edge. The inner track of each pin column is then
# blocked on M5 (macro_grid.tcl).
source [file join [file dirname [info script]] macro_grid.tcl]

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set clearance [expr {round($macro_grid_clearance * $dbu)}]
lassign [macro_grid_tracks M4] m4_origin m4_pitch
lassign [macro_grid_tracks M5] m5_origin m5_pitch
lassign [macro_grid_stripes] stripe_origin stripe_pitch

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}

proc overlaps {inst dx dy macros core} {
  set box [$inst getBBox]
  set lx [expr {[$box xMin] + $dx}]
  set ly [expr {[$box yMin] + $dy}]
  set ux [expr {[$box xMax] + $dx}]
  set uy [expr {[$box yMax] + $dy}]
  if {$lx < [$core xMin] || $ly < [$core yMin] || $ux > [$core xMax] || $uy > [$core yMax]} {
    return 1
  }
  foreach other $macros {
    if {$other eq $inst} {
      continue
    }
    set other_box [$other getBBox]
    if {$lx < [$other_box xMax] && $ux > [$other_box xMin] && $ly < [$other_box yMax] && $uy > [$other_box yMin]} {
      return 1
    }
  }
  return 0
}

# PLACEMENT
# Shifts of whole M5 pitches around the nearest midway column are tried, the smallest first, up
# to one stripe pitch.
foreach inst $macros {
  lassign [macro_grid_pins $inst] pin_x pin_ys edge inward
  set shift_y [expr {-[macro_grid_offset [lindex $pin_ys 0] $m4_origin $m4_pitch]}]
  if {$shift_y < -$m4_pitch / 2} {
    incr shift_y $m4_pitch
  }
  set base [expr {$m5_pitch / 2 - [macro_grid_offset $pin_x $m5_origin $m5_pitch]}]
  set shifts {}
  for {set step 0} {$step * $m5_pitch <= $stripe_pitch} {incr step} {
    lappend shifts [expr {$base + $step * $m5_pitch}] [expr {$base - $step * $m5_pitch}]
  }
  set shifts [lsort -integer -command {apply {{a b} {expr {abs($a) - abs($b)}}}} $shifts]
  set found {}
  foreach shift_x $shifts {
    if {[macro_grid_stripe_distance [expr {$edge + $shift_x}]] >= $clearance &&
        ![overlaps $inst $shift_x $shift_y $macros $core]} {
      set found $shift_x
      break
    }
  }
  if {$found eq {}} {
    error "macro grid: no place on the grid near [$inst getName]"
  }
  if {$found != 0 || $shift_y != 0} {
    set status [$inst getPlacementStatus]
    lassign [$inst getLocation] x y
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $found}] [expr {$y + $shift_y}]
    $inst setPlacementStatus $status
    puts "macro grid: [$inst getName] moved by $found, $shift_y nm"
  }
}

# INNER TRACK BLOCKS
set m5 [[ord::get_db_tech] findLayer M5]
foreach inst $macros {
  lassign [macro_grid_block_strip $inst] strip_low strip_high
  set box [$inst getBBox]
  odb::dbObstruction_create $block $m5 $strip_low [$box yMin] $strip_high [$box yMax]
}
