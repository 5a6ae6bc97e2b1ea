[tasks]
commit prove
commit_cover cover
commit_drain_cover cover
shadow prove
shadow_cover cover

[options]
prove: mode prove
cover: mode cover
shadow: multiclock on
shadow_cover: multiclock on
commit: depth 2
shadow: depth 6
commit_cover: depth 40
commit_drain_cover: depth 212
commit_drain_cover: skip 211
shadow_cover: depth 12
timeout 420

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
commit: read_slang -f pzl_formal_commit.f
commit_cover: read_slang -D COVER -f pzl_formal_commit.f
commit_drain_cover: read_slang -D COVER -D COVER_LONG -f pzl_formal_commit.f
shadow: read_verilog -formal pzl_formal_clock.v
shadow: read_slang -f pzl_formal_shadow.f
shadow_cover: read_verilog -formal pzl_formal_clock.v
shadow_cover: read_slang -D COVER -f pzl_formal_shadow.f
commit: prep -top pzl_formal_commit
commit_cover: prep -top pzl_formal_commit
commit_drain_cover: prep -top pzl_formal_commit
shadow: prep -top pzl_formal_shadow
shadow_cover: prep -top pzl_formal_shadow
techmap t:$shiftx t:$bmux t:$demux
opt -fast
setundef -anyseq

[files]
rtl ../../rtl
tech ../tech
pzl_formal_clock.v
pzl_formal_commit.sv
pzl_formal_commit.f
pzl_formal_shadow.sv
pzl_formal_shadow.f
