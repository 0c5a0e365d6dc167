# Every RAM macro of ASAP7 has all its signal pins on its left edge (orientation R0), about
# 6 pins to the micron. The pin side gets a wide halo so that the router has room to turn
# the pins' wires, and the macro placer keeps that halo on the pin side when it flips a
# macro. The register files are placed by hand, because the macro placer put one against
# the die edge, where its pins could not be reached.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]

set pin_halo 10.0
set side_halo 2.0
set file_pin_halo 14.0
set file_top_gap 24.0

proc macro_size {inst} {
  set master [$inst getMaster]
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  return [list [expr {double([$master getWidth]) / $dbu}] [expr {double([$master getHeight]) / $dbu}]]
}

# HALOS
# Sides are left, bottom, right and top of the unturned macro, so the first is the pin side.
set files {}
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {[string match fakeregfile_* $master]} {
    set_macro_halo -macro_name [$inst getName] \
      -halo [list $file_pin_halo $side_halo $side_halo $side_halo]
    dict lappend files $master $inst
  } else {
    set_macro_halo -macro_name [$inst getName] \
      -halo [list $pin_halo $side_halo $side_halo $side_halo]
  }
}

# REGISTER FILES
# The read buffer and the writeback data files stand in one row under the top edge, next to
# the memory and data ports. Files left of the middle are mirrored so that every pin edge
# faces the middle of the row. The holder file of the tracker table goes under the middle of
# the bottom edge, next to the request and response ports.
proc place_row {names x_start step y orientation} {
  set x $x_start
  foreach name $names {
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation
    set x [expr {$x + $step}]
  }
}

set middle [expr {($core_lx + $core_ux) / 2.0}]
set left_files {}
set right_files {}
foreach master {fakeregfile_128x64} {
  foreach inst [dict get $files $master] {
    lappend left_files [$inst getName]
  }
}
foreach master {fakeregfile_32x46} {
  foreach inst [dict get $files $master] {
    lappend right_files [$inst getName]
  }
}

# Left of the middle the pins face right (MY), right of it they face left (R0).
lassign [macro_size [lindex [dict get $files fakeregfile_128x64] 0]] width height
set step [expr {$width + $file_pin_halo + 2 * $side_halo}]
set y [expr {$core_uy - $file_top_gap - $height}]
set x_start [expr {$middle - $file_pin_halo - $width - ([llength $left_files] - 1) * $step}]
place_row [lsort -dictionary $left_files] $x_start $step $y MY

lassign [macro_size [lindex [dict get $files fakeregfile_32x46] 0]] width file_height
set step [expr {$width + $file_pin_halo + 2 * $side_halo}]
set y [expr {$core_uy - $file_top_gap - $file_height}]
place_row [lsort -dictionary $right_files] [expr {$middle + $file_pin_halo}] $step $y R0

set holder [lindex [dict get $files fakeregfile_64x64] 0]
lassign [macro_size $holder] width height
place_row [list [$holder getName]] [expr {$middle + $file_pin_halo}] 0 \
  [expr {$core_ly + $file_top_gap}] R0
