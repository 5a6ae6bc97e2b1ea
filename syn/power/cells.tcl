foreach lib $::env(PWR_LIBS) {
  read_liberty $lib
}
read_verilog $::env(PWR_NETLIST)
link_design $::env(PWR_TOP)

# the cells whose activity comes from the rtl simulation, and the top ports
set list [open $::env(PWR_CELLS) w]
foreach {kind pattern} {flop DFF* latch DHL* latch DLL* gate ICG* tile fakeregfile*} {
  foreach cell [get_cells -hierarchical -filter "ref_name =~ $pattern" *] {
    puts $list "$kind [get_property $cell ref_name] [get_full_name $cell]"
  }
}
foreach port [get_ports *] {
  puts $list "port - [get_full_name $port]"
}
close $list
