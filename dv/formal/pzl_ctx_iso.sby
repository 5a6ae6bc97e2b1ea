[tasks]
beats prove
config prove
tracked bmc
cover cover

[options]
prove: mode prove
bmc: mode bmc
cover: mode cover
multiclock on
prove: depth 4
tracked: depth 16
cover: depth 60
timeout 420

[engines]
prove: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
read_verilog -formal pzl_formal_clock.v
beats: read_slang -D QUIET_BUS -D CHECK_ISO_BEATS -f pzl_formal_iso.f
config: read_slang -D BACKPRESSURE -D CHECK_ISO_CONFIG -f pzl_formal_iso.f
tracked: read_slang -D QUIET_BUS -D BACKPRESSURE -D CHECK_ISO_TRACKED -f pzl_formal_iso.f
cover: read_slang -D COVER -f pzl_formal_iso.f
prep -top pzl_formal_iso
cutpoint w:g_copy?0?.u_ctx.u_ring.ring_apsk w:g_copy?1?.u_ctx.u_ring.ring_apsk
techmap t:$shiftx t:$bmux t:$demux
opt -fast
setundef -anyseq

[files]
rtl ../../rtl
tech ../tech
pzl_formal_clock.v
pzl_formal_apb.sv
pzl_formal_iso.sv
pzl_formal_iso.f
