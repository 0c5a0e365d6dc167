# Every RAM macro of ASAP7 has all its signal pins on its left edge (orientation R0), about
# 6 pins to the micron. The pin side gets a wide halo so that the router has room to turn
# the pins' wires, and the macro placer keeps that halo on the pin side when it flips a
# macro. The register files are placed by hand, because the macro placer put one against
# the die edge, where its pins could not be reached. After the macro placer every macro is
# set on the routing grid (macro_align.tcl).
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]

set pin_halo 10.0
set side_halo 2.0
set file_pin_halo 22.0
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
# the memory and data ports, with their pins to the left. The holder file of the tracker table
# goes under the middle of the bottom edge, next to the request and response ports. Every file
# stays unturned (R0), because mirrored ones left router faults at their pin edges.
proc place_row {names x_start y_top gap} {
  set x $x_start
  foreach name $names {
    set inst [[ord::get_db_block] findInst $name]
    lassign [macro_size $inst] width height
    place_macro -macro_name $name -location [list $x [expr {$y_top - $height}]] -orientation R0
    set x [expr {$x + $width + $gap}]
  }
}

proc row_width {names gap} {
  set total 0.0
  foreach name $names {
    lassign [macro_size [[ord::get_db_block] findInst $name]] width height
    set total [expr {$total + $width + $gap}]
  }
  return $total
}

set top_files {}
foreach master {fakeregfile_128x64 fakeregfile_32x46} {
  foreach inst [dict get $files $master] {
    lappend top_files [$inst getName]
  }
}
set top_files [lsort -dictionary $top_files]

set gap [expr {$file_pin_halo + 2 * $side_halo}]
set middle [expr {($core_lx + $core_ux) / 2.0}]
set x_start [expr {$middle - [row_width $top_files $gap] / 2.0 + $file_pin_halo}]
place_row $top_files $x_start [expr {$core_uy - $file_top_gap}] $gap

set holder [[lindex [dict get $files fakeregfile_64x64] 0] getName]
lassign [macro_size [[ord::get_db_block] findInst $holder]] width height
place_row [list $holder] $middle [expr {$core_ly + $file_top_gap + $height}] $gap
