foreach lib $::env(PWR_LIBS) {
  read_liberty $lib
}
read_verilog $::env(PWR_NETLIST)
link_design $::env(PWR_TOP)
read_sdc $::env(PWR_SDC)

set begin [clock milliseconds]
read_vcd -scope $::env(PWR_TOP) $::env(PWR_VCD)
puts "read_vcd [expr {[clock milliseconds] - $begin}] ms"
report_activity_annotation -report_annotated > $::env(PWR_OUT)_annotation.rpt

# OpenSTA propagates activity across the flops but never from the outputs of
# a macro, so the annotated pins are read back from the report instead of
# from the activity that propagation leaves on them
set from_vcd [dict create]
set report [open $::env(PWR_OUT)_annotation.rpt]
while {[gets $report line] >= 0} {
  if {[lindex $line 0] eq "vcd"} {
    dict set from_vcd [lindex $line 1] 1
  }
}
close $report

# A cell counts as annotated when every output pin is, and a tile also needs
# its data, address and enable inputs unless the netlist ties them off.
set counts [open $::env(PWR_OUT)_cells.txt w]
set missing [open $::env(PWR_OUT)_missing.txt w]
foreach {kind patterns} {flop DFF* latch {DHL* DLL*} gate ICG* tile fakeregfile*} {
  set total 0
  set annotated 0
  foreach pattern $patterns {
    foreach cell [get_cells -hierarchical -filter "ref_name =~ $pattern" *] {
      set unmatched ""
      foreach pin [get_pins -of_objects $cell] {
        set direction [get_property $pin direction]
        set data_input [expr {$kind eq "tile" && $direction eq "input"
          && ![string match *clk [get_property $pin lib_pin_name]]}]
        if {$direction ne "output" && !$data_input} {
          continue
        }
        if {![dict exists $from_vcd [get_full_name $pin]]
            && !($data_input && [lindex [get_property $pin activity] 2] eq "constant")} {
          set unmatched [get_property $pin lib_pin_name]
          break
        }
      }
      incr total
      if {$unmatched eq ""} {
        incr annotated
      } else {
        puts $missing "$kind [get_full_name $cell] $unmatched"
      }
    }
  }
  puts $counts "$kind $total $annotated"
}
close $counts
close $missing

# origin of the activity on every driver pin, and the cells left without one
set origins [dict create]
set unknown [dict create]
foreach pin [get_pins -hierarchical -filter "direction == output && is_hierarchical == 0" *] {
  set origin [lindex [get_property $pin activity] 2]
  dict incr origins $origin
  if {$origin eq "unknown"} {
    dict incr unknown [get_property [get_cells -of_objects $pin] ref_name]
  }
}
set file [open $::env(PWR_OUT)_origins.txt w]
dict for {origin count} $origins {
  puts $file "$origin $count"
}
close $file
set file [open $::env(PWR_OUT)_unknown.txt w]
dict for {cell count} $unknown {
  puts $file "$cell $count"
}
close $file

report_power -digits 6 > $::env(PWR_OUT)_total.rpt
report_power -digits 6 -format json > $::env(PWR_OUT)_total.json
report_power -digits 6 -format json -instances [get_cells *] > $::env(PWR_OUT)_units.json
