set clock_period 2353
set input_delay_max 470

# a block's inputs are launched by registers of its neighbours on the same
# clock tree, so they arrive no earlier than a block's smallest clock insertion
# delay plus its registers' smallest clock-to-output at the fast corner, and
# syn/pnr_check.py fails a layout whose own earliest launch is below this value
set input_delay_min 100
set output_delay_max 470
set output_delay_min 0

# a sub-block behind a stage clock gate of its unit takes that gated clock
set clock_port [get_ports -quiet clk]
if {[llength $clock_port] == 0} {
  set clock_port [get_ports stage_clk]
}
create_clock -name clk -period $clock_period $clock_port

# io budget
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# rst_n is asynchronous to clk and goes through pzl_reset_sync at the top, so
# the port has no timing relation to meet
set_false_path -from [get_ports rst_n]

# before placement the synchronized reset is one unbuffered net to every flop,
# so paths from pzl_reset_sync and the recovery checks would only measure that
# load and hide the data paths, and they are cut until the reset tree exists
if {[info exists pzl_pre_placement] && $pzl_pre_placement} {
  set_false_path -from [get_cells -quiet u_reset_sync*]
  set_false_path -to [get_pins -hierarchical -quiet */RESETN]
  set_false_path -to [get_pins -hierarchical -quiet */SETN]
}
