[tasks]
beats bmc
config bmc
cover cover

[options]
bmc: mode bmc
cover: mode cover
multiclock on
depth 24
beats: depth 16
cover: depth 16
timeout 420

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_verilog -formal pzl_formal_clock.v
beats: read_slang -D QUIET_BUS -D CHECK_ISO_BEATS -f pzl_formal_iso.f
config: read_slang -D CHECK_ISO_CONFIG -f pzl_formal_iso.f
cover: read_slang -D QUIET_BUS -D COVER -f pzl_formal_iso.f
prep -top pzl_formal_iso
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
