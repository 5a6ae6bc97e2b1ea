[tasks]
spacing prove
spacing_cover cover

[options]
prove: mode prove
cover: mode cover
multiclock on
spacing: depth 12
spacing_cover: depth 40
timeout 420

[engines]
smtbmc yices

[script]
read_verilog -formal pzl_formal_clock.v
spacing: read_slang -f pzl_formal_ingress.f
spacing_cover: read_slang -D COVER -f pzl_formal_ingress.f
prep -top pzl_formal_ingress
techmap t:$shiftx t:$bmux t:$demux
opt -fast
setundef -anyseq

[files]
rtl ../../rtl
tech ../tech
pzl_formal_clock.v
pzl_formal_ingress.sv
pzl_formal_ingress.f
