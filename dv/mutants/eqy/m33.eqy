[gold]
read_verilog -Irtl/include rtl/pzl_interp.v rtl/pzl_interp_farrow.v
chparam -set NUM_CARRIERS 8 pzl_interp
prep -flatten -top pzl_interp
memory_map
async2sync
setundef -init -zero

[gate]
read_verilog -Irtl/include build/mutants/eqy/m33/pzl_interp.v rtl/pzl_interp_farrow.v
chparam -set NUM_CARRIERS 8 pzl_interp
prep -flatten -top pzl_interp
memory_map
async2sync
setundef -init -zero

# the s2 stage differs between the two while no token passes, and its valid stays in the
# partition so that the proof sees the load one cycle before the use
[match *]
gold-nomatch slot_s2
gold-nomatch time_s2
gold-nomatch step_s2
gold-nomatch corr_s2
gold-nomatch sum_low_s2
gold-nomatch valid_s2
gate-nomatch slot_s2
gate-nomatch time_s2
gate-nomatch step_s2
gate-nomatch corr_s2
gate-nomatch sum_low_s2
gate-nomatch valid_s2

[strategy quick]
use sat
depth 4

[strategy prove]
use sby
depth 4
engine smtbmc bitwuzla
