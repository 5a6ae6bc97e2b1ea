suppress_msg 1111 1140 1212

foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $::env(SYN_TOP)

set pzl_pre_placement 1
read_sdc $::env(SYN_SDC)

set report_dir $::env(SYN_REPORT_DIR)

# worst paths
report_checks -path_delay max -group_path_count 5 -fields {fanout} -digits 0 \
  > $report_dir/setup_paths.rpt
report_checks -path_delay max -format end -group_path_count 50 -digits 0 \
  > $report_dir/setup_ends.rpt
report_check_types -max_delay -violators -digits 0 > $report_dir/setup_violators.rpt

proc path_summary {stream prefix path} {
  if {$path eq ""} {
    puts $stream "${prefix}slack none"
    return
  }
  set depth 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if {[string first "/" [get_full_name $pin]] >= 0 && [get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  puts $stream "${prefix}slack [format %.0f [get_property $path slack]]"
  puts $stream "${prefix}start [get_full_name [get_property $path startpoint]]"
  puts $stream "${prefix}end [get_full_name [get_property $path endpoint]]"
  puts $stream "${prefix}depth $depth"
}

# worst path overall and between registers
set summary [open $report_dir/timing.txt w]
path_summary $summary "" [lindex [find_timing_paths -path_delay max -group_path_count 1] 0]
path_summary $summary "reg_" [lindex [find_timing_paths -path_delay max -group_path_count 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]] 0]
puts $summary "tns [format %.0f [total_negative_slack -max]]"
close $summary
