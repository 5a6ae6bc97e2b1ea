[gold]
read_verilog -Irtl/include rtl/pzl_interp_farrow.v
prep -top pzl_interp_farrow
async2sync
setundef -init -zero

[gate]
read_verilog -Irtl/include build/mutants/eqy/m06/pzl_interp_farrow.v
prep -top pzl_interp_farrow
async2sync
setundef -init -zero

# the s4 stage holds different values while no strobe passes, and the stage enables
# stay inside the partition so that the proof sees them shift
[match *]
gold-nomatch c3_s4
gold-nomatch c2_s4
gold-nomatch partial_c1_s4
gold-nomatch sample_b_s4
gold-nomatch strobe_pipe
gold-nomatch product3_s4
gate-nomatch c3_s4
gate-nomatch c2_s4
gate-nomatch partial_c1_s4
gate-nomatch sample_b_s4
gate-nomatch strobe_pipe
gate-nomatch product3_s4

[strategy prove]
use sby
depth 16
engine smtbmc bitwuzla
