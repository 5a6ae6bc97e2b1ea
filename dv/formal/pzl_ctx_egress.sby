[tasks]
fifo prove
no_drop prove
content prove
cover covers
wrap_cover covers

[options]
prove: mode prove
covers: mode cover
multiclock on
prove: depth 4
cover: depth 30
wrap_cover: depth 62
wrap_cover: skip 40
timeout 420

[engines]
prove: smtbmc bitwuzla
covers: smtbmc yices

[script]
read_verilog -formal pzl_formal_clock.v
fifo: read_slang -D CHECK_FIFO -f pzl_formal_egress.f
no_drop: read_slang -D CHECK_NO_DROP -f pzl_formal_egress.f
content: read_slang -D CHECK_CONTENT -f pzl_formal_egress.f
cover: read_slang -D COVER -f pzl_formal_egress.f
wrap_cover: read_slang -D COVER_WRAP -f pzl_formal_egress.f
prep -top pzl_formal_egress
techmap t:$shiftx t:$bmux t:$demux
opt -fast
setundef -anyseq

[files]
rtl ../../rtl
tech ../tech
pzl_formal_clock.v
pzl_formal_egress.sv
pzl_formal_egress.f
