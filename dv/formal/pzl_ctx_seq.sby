[tasks]
fifo bmc
content bmc
drop_count bmc
fifo_cover cover

[options]
bmc: mode bmc
cover: mode cover
multiclock on
timeout 420
depth 24
fifo: depth 22

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_verilog -formal pzl_formal_clock.v
fifo: read_slang -D QUIET_BUS -D CHECK_FIFO -f pzl_formal_ctx.f
content: read_slang -D QUIET_BUS -D CHECK_CONTENT -f pzl_formal_ctx.f
drop_count: read_slang -D DROPS_READS -D CHECK_DROP_COUNT -f pzl_formal_ctx.f
fifo_cover: read_slang -D QUIET_BUS -D COVER -f pzl_formal_ctx.f
prep -top pzl_formal_ctx
techmap t:$shiftx t:$bmux t:$demux
opt -fast
setundef -anyseq

[files]
rtl ../../rtl
tech ../tech
pzl_formal_clock.v
pzl_formal_apb.sv
pzl_formal_ctx.sv
pzl_formal_ctx.f

