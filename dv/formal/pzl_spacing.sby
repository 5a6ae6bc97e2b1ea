[tasks]
ingress prove
ingress_cover cover
mf prove
mf_cover cover

[options]
prove: mode prove
cover: mode cover
multiclock on
ingress: depth 12
ingress_cover: depth 40
mf: depth 12
mf_cover: depth 60
timeout 420

[engines]
smtbmc yices

[script]
read_verilog -formal pzl_formal_clock.v
ingress: read_slang -f pzl_formal_ingress.f
ingress_cover: read_slang -D COVER -f pzl_formal_ingress.f
mf: read_slang -f pzl_formal_mf.f
mf_cover: read_slang -D COVER -f pzl_formal_mf.f
ingress: prep -top pzl_formal_ingress
ingress_cover: prep -top pzl_formal_ingress
mf: prep -top pzl_formal_mf
mf_cover: prep -top pzl_formal_mf
techmap t:$shiftx t:$bmux t:$demux
opt -fast
setundef -anyseq

[files]
rtl ../../rtl
tech ../tech
pzl_formal_clock.v
pzl_formal_ingress.sv
pzl_formal_ingress.f
pzl_formal_mf.sv
pzl_formal_mf.f
