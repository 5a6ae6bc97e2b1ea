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

# earliest launch of a register output, the clock arrival at the register
# plus its clock-to-output, which bounds the minimum input delay that this
# block supports as a launcher for its neighbours
proc earliest_launch {} {
  set launch none
  foreach pin [all_registers -edge_triggered -output_pins] {
    foreach edge [get_timing_edges -to $pin] {
      set clock_pin [get_property $edge from_pin]
      if {![get_property $clock_pin is_register_clock]} {
        continue
      }
      foreach transition {rise fall} {
        set arrival [get_property $clock_pin arrival_min_$transition]
        if {$arrival eq ""} {
          continue
        }
        set total [expr {$arrival + [get_property $edge delay_min_$transition]}]
        if {$launch eq "none" || $total < [lindex $launch 0]} {
          set launch [list $total $arrival [get_full_name $pin]]
        }
      }
    }
  }
  return $launch
}

set launch [earliest_launch]
puts $report "launch earliest [lindex $launch 0]"
puts $report "launch insertion [lindex $launch 1]"
puts $report "launch register [lindex $launch 2]"
close $report
