# Where a macro's pins meet the routing grid and the supply stripes, in database units.
#
# Every RAM and register file of ASAP7 has its signal pins on one edge, as small M4 squares,
# with the macro's own M4 supply straps 48 nm inside that edge. M4 runs horizontally and M5
# vertically. A via from M5 onto a pin is clean only where its M4 pad ends inside the pin, which
# leaves a window of 25 nm for the M5 track. With the pin column midway between two M5 tracks,
# the outer track passes 12 nm outside the edge, in the middle of that window, and the inner one
# 36 nm inside, where a via's pad would touch the straps. The inner track is blocked on M5 along
# the column, because the router otherwise takes it where the outer one is in use and leaves a
# short. The pin edge also keeps clear of the M5 supply stripes, so that the tracks next to the
# pins stay free.

# Least distance from a macro's pin edge to an M5 supply stripe.
set macro_grid_clearance 1.0

# Origin and pitch of a layer's track grid, in its preferred direction.
proc macro_grid_tracks {layer} {
  foreach grid [[ord::get_db_block] getTrackGrids] {
    set tech_layer [$grid getTechLayer]
    if {[$tech_layer getName] ne $layer} {
      continue
    }
    if {[$tech_layer getDirection] eq "HORIZONTAL"} {
      set pattern [$grid getGridPatternY 0]
    } else {
      set pattern [$grid getGridPatternX 0]
    }
    lassign $pattern origin count step
    return [list $origin $step]
  }
  error "macro grid: no tracks on $layer"
}

# The signal pin column of a placed macro: {x y_list edge inward}, the centre x of the column,
# the centre y of every pin, the x of the macro edge on the pin side and the sign of the
# direction into the macro. The pins of one macro must share one column.
proc macro_grid_pins {inst} {
  set xs {}
  set ys {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    lappend xs [expr {([$box xMin] + [$box xMax]) / 2}]
    lappend ys [expr {([$box yMin] + [$box yMax]) / 2}]
  }
  set xs [lsort -unique -integer $xs]
  if {[llength $xs] != 1} {
    error "macro grid: the signal pins of [$inst getName] lie in [llength $xs] columns"
  }
  set pin_x [lindex $xs 0]
  set box [$inst getBBox]
  if {$pin_x < ([$box xMin] + [$box xMax]) / 2} {
    return [list $pin_x $ys [$box xMin] 1]
  }
  return [list $pin_x $ys [$box xMax] -1]
}

# Offset of a coordinate from the tracks, in [0, pitch).
proc macro_grid_offset {value origin pitch} {
  return [expr {(($value - $origin) % $pitch + $pitch) % $pitch}]
}

# The M5 supply stripes of the standard-cell grid, from the platform's grid script: {origin
# pitch left right}, where a stripe pair covers [origin + left, origin + right] + k * pitch.
# The grid lays the first stripe's centre at the core's left edge plus the offset, and the
# second stripe a spacing beyond the first.
proc macro_grid_stripes {} {
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  set channel [open $::env(PDN_TCL)]
  set text [read $channel]
  close $channel
  set pattern {add_pdn_stripe -grid \{top\} -layer \{M5\} -width \{([0-9.]+)\} -spacing \{([0-9.]+)\} -pitch \{([0-9.]+)\} -offset \{([0-9.]+)\}}
  if {![regexp $pattern $text whole width spacing pitch offset]} {
    error "macro grid: no M5 stripe of the top grid in $::env(PDN_TCL)"
  }
  set width [expr {round($width * $dbu)}]
  set left [expr {round($offset * $dbu) - $width / 2}]
  set right [expr {$left + 2 * $width + round($spacing * $dbu)}]
  set origin [[[ord::get_db_block] getCoreArea] xMin]
  return [list $origin [expr {round($pitch * $dbu)}] $left $right]
}

# Distance from an x to the nearest stripe pair; 0 inside a pair.
proc macro_grid_stripe_distance {x} {
  lassign [macro_grid_stripes] origin pitch left right
  set offset [macro_grid_offset $x $origin $pitch]
  if {$offset >= $left && $offset <= $right} {
    return 0
  }
  if {$offset < $left} {
    return [expr {min($left - $offset, $offset + $pitch - $right)}]
  }
  return [expr {min($offset - $right, $left + $pitch - $offset)}]
}

# The M5 strip that blocks the inner track of a macro's pin column, {x_low x_high}: a quarter
# pitch wide, centred on the track, so that it keeps a pitch from the outer track's vias.
proc macro_grid_block_strip {inst} {
  lassign [macro_grid_pins $inst] pin_x pin_ys edge inward
  lassign [macro_grid_tracks M5] origin pitch
  set track [expr {$pin_x + $inward * $pitch / 2}]
  return [list [expr {$track - $pitch / 8}] [expr {$track + $pitch / 8}]]
}
