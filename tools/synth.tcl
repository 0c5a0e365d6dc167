# gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR, with SYNTH_LIBS, DONT_USE and SYNTH_DEFINES in the environment
lassign $argv top file_list sdc out_dir

# LIBRARIES
# The standard cells come first because the first library sets the time unit.
foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $env(DONT_USE)

# SOURCES
proc list_sources {path} {
  set sources {}
  set channel [open $path]
  foreach line [split [read $channel] \n] {
    set line [string trim [regsub {//.*} $line {}]]
    if {[regexp {^-[fF]\s+(\S+)} $line -> nested]} {
      lappend sources {*}[list_sources $nested]
    } elseif {[regexp {^\+incdir\+(\S+?)\+?$} $line -> dir]} {
      read_rtl -include $dir
    } elseif {$line ne {}} {
      lappend sources $line
    }
  }
  close $channel
  return $sources
}

set defines {}
if {[info exists env(SYNTH_DEFINES)]} {
  foreach define $env(SYNTH_DEFINES) {
    lappend defines -define $define
  }
}
read_rtl -top $top -include rtl {*}$defines {*}[list_sources $file_list]

# BUILD
set_reset_inputs rst_ni
set_design_rules -same_polarity
set_thread_count 8
link_design $top
read_sdc $sdc
synthesize -stages $out_dir/stages

# REPORTS
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_worst_slack -max > $out_dir/worst_slack.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count 10 -group_path_count 10 > $out_dir/paths.rpt
report_checks -format end -slack_max 0 -path_count 1000000 > $out_dir/endpoints.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt

set macros [get_cells -quiet -filter {is_macro == true} *]
set flops {}
foreach cell [all_registers -edge_triggered -cells] {
  if {![get_property $cell is_macro]} {
    lappend flops $cell
  }
}
set summary [open $out_dir/summary.rpt w]
puts $summary [format "worst slack: %.1f ps" [worst_slack -max]]
puts $summary [format "total negative slack: %.1f ps" [total_negative_slack -max]]
puts $summary "flip-flops: [llength $flops]"
puts $summary "macros: [llength $macros]"
foreach macro $macros {
  puts $summary "  [get_full_name $macro] [get_property $macro ref_name]"
}
close $summary

# UNITS
# The netlist is flat, so a cell belongs to the top-level instance that starts its name.
proc unit_of {name} {
  if {[regexp {^([^.]+)\.} $name -> unit]} {
    return $unit
  }
  return (top)
}

array set unit_flops {}
array set unit_macros {}
foreach cell $flops {
  incr unit_flops([unit_of [get_full_name $cell]])
}
foreach cell $macros {
  incr unit_macros([unit_of [get_full_name $cell]])
}

# Endpoints are register inputs other than clock and asynchronous pins, and output ports.
set async_pins [all_registers -async_pins]
array set async_names {}
foreach pin $async_pins {
  set async_names([get_full_name $pin]) 1
}
array set unit_endpoints {}
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  if {![info exists async_names($name)]} {
    lappend unit_endpoints([unit_of $name]) $pin
  }
}
set unit_endpoints(ports) [all_outputs]

# Logic between registers is not listed by unit, because synthesis merges it across the units.
set table [open $out_dir/units.rpt w]
puts $table [format "%-16s %8s %7s %10s %9s %14s" unit flops macros worst_ps failing tns_ps]
foreach unit [lsort [array names unit_endpoints]] {
  set worst 1e30
  set failing 0
  set tns 0.0
  foreach pin $unit_endpoints($unit) {
    set slack [get_property $pin slack_max]
    if {$slack eq {}} {
      continue
    }
    set worst [expr {min($worst, $slack)}]
    if {$slack < 0} {
      incr failing
      set tns [expr {$tns + $slack}]
    }
  }
  set unit_flop_count [expr {[info exists unit_flops($unit)] ? $unit_flops($unit) : 0}]
  set unit_macro_count [expr {[info exists unit_macros($unit)] ? $unit_macros($unit) : 0}]
  puts $table [format "%-16s %8d %7d %10.1f %9d %14.1f" $unit $unit_flop_count $unit_macro_count \
    $worst $failing $tns]
}
close $table

set channel [open $out_dir/unit_paths.rpt w]
close $channel
foreach unit [lsort [array names unit_endpoints]] {
  set channel [open $out_dir/unit_paths.rpt a]
  puts $channel "# Worst paths ending in $unit"
  close $channel
  report_checks -path_count 3 -to $unit_endpoints($unit) >> $out_dir/unit_paths.rpt
}

# Recovery of the asynchronous resets, for reference. The reset tree is left to layout.
report_checks -path_count 3 -to $async_pins > $out_dir/recovery.rpt

# REGISTER ARRAYS
# Any array of more than 4,096 bits belongs in a RAM macro, so such arrays built from
# flip-flops are listed, by variable and by variable across generated copies.
array set variable_bits {}
array set array_bits {}
foreach cell $flops {
  regsub {\$.*$} [get_full_name $cell] {} name
  regsub {(\[[0-9]+\])+$} $name {} variable
  regsub -all {\[[0-9]+\]} $variable {[*]} generated
  incr variable_bits($variable)
  incr array_bits($generated)
}
set channel [open $out_dir/registers.rpt w]
foreach {label counts} {variable variable_bits "across generated copies" array_bits} {
  puts $channel "# Flip-flop arrays over 4096 bits, by $label"
  foreach {name bits} [lsort -stride 2 -index 1 -integer -decreasing [array get $counts]] {
    if {$bits > 4096} {
      puts $channel [format "%8d  %s" $bits $name]
    }
  }
  puts $channel ""
}
close $channel
