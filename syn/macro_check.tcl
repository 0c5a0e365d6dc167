# After the supply grid: the layout stops unless every macro has its pins on M4 tracks, its pin
# column midway between two M5 tracks with the inner track blocked, and its pin edge clear of
# the M5 supply stripes that pass its height (macro_grid.tcl).
source [file join [file dirname [info script]] macro_grid.tcl]

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set clearance [expr {round($macro_grid_clearance * $dbu)}]
lassign [macro_grid_tracks M4] m4_origin m4_pitch
lassign [macro_grid_tracks M5] m5_origin m5_pitch

set stripes {}
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND}} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if {![$box isVia] && [[$box getTechLayer] getName] eq "M5"} {
        lappend stripes [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
      }
    }
  }
}
if {[llength $stripes] == 0} {
  error "macro grid: no M5 supply stripes"
}

set blocks {}
foreach obstruction [$block getObstructions] {
  set box [$obstruction getBBox]
  if {[[$box getTechLayer] getName] eq "M5"} {
    lappend blocks [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
  }
}

set faults 0
set macros 0
set least_gap {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  incr macros
  set name [$inst getName]
  lassign [macro_grid_pins $inst] pin_x pin_ys edge inward
  set box [$inst getBBox]

  foreach pin_y $pin_ys {
    if {[macro_grid_offset $pin_y $m4_origin $m4_pitch] != 0} {
      puts "macro grid: a pin of $name is off the M4 tracks at y $pin_y"
      incr faults
      break
    }
  }

  if {[macro_grid_offset $pin_x $m5_origin $m5_pitch] != $m5_pitch / 2} {
    puts "macro grid: the pin column of $name at x $pin_x is not midway between M5 tracks"
    incr faults
  }

  lassign [macro_grid_block_strip $inst] strip_low strip_high
  if {[list $strip_low [$box yMin] $strip_high [$box yMax]] ni $blocks} {
    puts "macro grid: the inner M5 track of $name is not blocked"
    incr faults
  }

  set gap {}
  foreach stripe $stripes {
    lassign $stripe lx ly ux uy
    if {$uy < [$box yMin] || $ly > [$box yMax]} {
      continue
    }
    if {$ux <= $edge} {
      set distance [expr {$edge - $ux}]
    } elseif {$lx >= $edge} {
      set distance [expr {$lx - $edge}]
    } else {
      set distance 0
    }
    if {$gap eq {} || $distance < $gap} {
      set gap $distance
    }
  }
  if {$gap eq {} || $gap < $clearance} {
    puts "macro grid: the pin edge of $name at x $edge is $gap nm from an M5 supply stripe"
    incr faults
  } elseif {$least_gap eq {} || $gap < $least_gap} {
    set least_gap $gap
  }
}
if {$faults > 0} {
  error "macro grid: $faults faults at the pin edges of $macros macros"
}
puts "macro grid: $macros macros with pins on M4 tracks, pin columns midway between M5 tracks and\
  inner tracks blocked, pin edges at least $least_gap nm from the M5 supply stripes"
