set clock_period 2353
set input_delay_max 470

# a block's inputs are launched by its neighbours on the same clock tree and
# arrive no earlier than this, which every block's own outputs are held to
set input_delay_min 100
set output_delay_max 470

create_clock -name clk -period $clock_period [get_ports clk]

# io budget
# rst_n of a block carries the reset synchronized at the top, launched on the
# same clock tree as the data, so it takes the data inputs' delays and its
# recovery and removal checks are timed
set_input_delay -max $input_delay_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_delay_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_delay_max -clock clk [all_outputs]

# an output must not change before the earliest input arrival that its
# neighbour assumes, so hold repair delays early outputs and feed-throughs
set_output_delay -min [expr {-$input_delay_min}] -clock clk [all_outputs]

# the top's rst_n is asynchronous to clk and only reaches the asynchronous
# inputs of pzl_reset_sync
set reset_sync_cells [get_cells -quiet u_reset_sync*]
if {[llength $reset_sync_cells] > 0} {
  set_false_path -from [get_ports rst_n] -to $reset_sync_cells
}

# before placement the synchronized reset is one unbuffered net to every flop,
# so paths from pzl_reset_sync and the recovery checks would only measure that
# load and hide the data paths, and they are cut until the reset tree exists
if {[info exists pzl_pre_placement] && $pzl_pre_placement} {
  set_false_path -from [get_cells -quiet u_reset_sync*]
  set_false_path -to [get_pins -hierarchical -quiet */RESETN]
  set_false_path -to [get_pins -hierarchical -quiet */SETN]
}
