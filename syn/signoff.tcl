set report_dir $::env(REPORTS_DIR)
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set channel [open $report_dir/signoff.rpt w]

# CELLS
# Cells without signal pins (taps, fillers, decaps) are not counted.
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set signal_pins 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      incr signal_pins
    }
  }
  if {$signal_pins == 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $channel "cells: $cells"
puts $channel "macros: $macros"
puts $channel [format "area: %.1f um2" $cell_area]
puts $channel [format "core: %.1f um2" $core_area]
puts $channel [format "utilization: %.1f %%" [expr {100.0 * $cell_area / $core_area}]]

# SLACK
foreach corner $::env(CORNERS) {
  puts $channel [format "slack %s setup: %.1f ps" $corner [worst_slack -max -scene $corner]]
  puts $channel [format "slack %s hold: %.1f ps" $corner [worst_slack -min -scene $corner]]
}

# ROUTING
# A net with two or more pins and no wire is open.
set nets 0
set open_nets {}
foreach net [$block getNets] {
  if {[$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    lappend open_nets [$net getName]
  }
}
puts $channel "nets: $nets"
puts $channel "unrouted nets: [llength $open_nets]"
foreach name [lrange $open_nets 0 19] {
  puts $channel "  $name"
}

# PORTS
foreach port [concat [all_inputs] [all_outputs]] {
  puts $channel "port: [get_property $port direction] [get_full_name $port]"
}
close $channel

# WORST PATHS
foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 10 \
      > $report_dir/paths_${corner}_$side.rpt
  }
}
