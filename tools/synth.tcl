# gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR, with SYNTH_LIBS and DONT_USE in the environment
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

read_rtl -top $top -include rtl {*}[list_sources $file_list]

# BUILD
set_reset_inputs rst_ni
set_design_rules -same_polarity
set_thread_count 8
link_design $top
read_sdc $sdc
synthesize

# REPORTS
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_worst_slack -max > $out_dir/worst_slack.rpt
report_checks -path_count 10 -group_path_count 10 > $out_dir/paths.rpt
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
puts $summary "flip-flops: [llength $flops]"
puts $summary "macros: [llength $macros]"
foreach macro $macros {
  puts $summary "  [get_full_name $macro] [get_property $macro ref_name]"
}
close $summary
