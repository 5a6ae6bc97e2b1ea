foreach lib $::env(PWR_LIBS) {
  read_liberty $lib
}
read_verilog $::env(PWR_NETLIST)
link_design $::env(PWR_TOP)
read_sdc $::env(PWR_SDC)

set begin [clock milliseconds]
read_vcd -scope $::env(PWR_TOP) $::env(PWR_VCD)
puts "read_vcd [expr {[clock milliseconds] - $begin}] ms"
if {[info exists ::env(PWR_SAIF)]} {
  set begin [clock milliseconds]
  read_saif -scope $::env(PWR_TOP) $::env(PWR_SAIF)
  puts "read_saif [expr {[clock milliseconds] - $begin}] ms"
}
report_activity_annotation > $::env(PWR_OUT)_annotation.rpt

# origin of the activity on every driver pin, and the driver pins left to
# propagation by name
set counts [dict create]
set propagated [open $::env(PWR_OUT)_propagated.txt w]
foreach pin [get_pins -hierarchical -filter "direction == output" *] {
  set origin [lindex [get_property $pin activity] 2]
  dict incr counts $origin
  if {$origin ne "vcd" && $origin ne "saif"} {
    puts $propagated "$origin [get_full_name $pin]"
  }
}
close $propagated
set origins [open $::env(PWR_OUT)_origins.txt w]
dict for {origin count} $counts {
  puts $origins "$origin $count"
}
close $origins

report_power -digits 6 > $::env(PWR_OUT)_total.rpt
report_power -digits 6 -format json > $::env(PWR_OUT)_total.json
report_power -digits 6 -format json -instances [get_cells *] > $::env(PWR_OUT)_instances.json
