source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  set parasitics spef
} else {
  estimate_parasitics -global_routing
  set parasitics global_route
}

set report [open $::env(PZL_CORNER_REPORT) w]
puts $report "parasitics $parasitics"
proc corner_slack {corner delay} {
  set paths [find_timing_paths -path_delay $delay -scenes [list $corner] -group_path_count 1]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

foreach corner $::env(CORNERS) {
  puts $report "$corner setup [corner_slack $corner max]"
  puts $report "$corner hold [corner_slack $corner min]"
}
close $report
