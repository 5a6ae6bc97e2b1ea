foreach lib $::env(PWR_LIBS) {
  read_liberty $lib
}
read_verilog $::env(PWR_NETLIST)
link_design $::env(PWR_TOP)
read_sdc $::env(PWR_SDC)

set begin [clock milliseconds]
read_vcd -scope $::env(PWR_TOP) $::env(PWR_VCD)
puts "read_vcd [expr {[clock milliseconds] - $begin}] ms"
report_activity_annotation > $::env(PWR_OUT)_annotation.rpt

# A cell counts as annotated when every output pin holds the activity of the
# VCD. The data and address inputs of the tiles must hold it too.
set counts [open $::env(PWR_OUT)_cells.txt w]
set missing [open $::env(PWR_OUT)_missing.txt w]
foreach {kind patterns} {flop DFF* latch {DHL* DLL*} gate ICG* tile fakeregfile*} {
  set total 0
  set annotated 0
  foreach pattern $patterns {
    foreach cell [get_cells -hierarchical -filter "ref_name =~ $pattern" *] {
      set from_vcd 1
      foreach pin [get_pins -of_objects $cell] {
        set direction [get_property $pin direction]
        set data_input [expr {$kind eq "tile" && $direction eq "input"
          && ![string match *clk [get_property $pin lib_pin_name]]}]
        if {$direction ne "output" && !$data_input} {
          continue
        }
        if {[lindex [get_property $pin activity] 2] ne "vcd"} {
          set from_vcd 0
          break
        }
      }
      incr total
      if {$from_vcd} {
        incr annotated
      } else {
        puts $missing "$kind [get_full_name $cell]"
      }
    }
  }
  puts $counts "$kind $total $annotated"
}
close $counts
close $missing

# origin of the activity on every driver pin
set origins [dict create]
foreach pin [get_pins -hierarchical -filter "direction == output && is_hierarchical == 0" *] {
  dict incr origins [lindex [get_property $pin activity] 2]
}
set file [open $::env(PWR_OUT)_origins.txt w]
dict for {origin count} $origins {
  puts $file "$origin $count"
}
close $file

report_power -digits 6 > $::env(PWR_OUT)_total.rpt
report_power -digits 6 -format json > $::env(PWR_OUT)_total.json
report_power -digits 6 -format json -instances [get_cells *] > $::env(PWR_OUT)_units.json
