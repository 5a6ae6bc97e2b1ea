[tasks]
fifo bmc
drop_count bmc
fifo_cover cover
pending bmc
pending_drain prove

[options]
bmc: mode bmc
cover: mode cover
prove: mode prove
multiclock on
timeout 420
depth 24
pending: depth 40

[engines]
bmc: abc bmc3
cover: smtbmc yices
prove: abc pdr

[script]
read_verilog -formal pzl_formal_clock.v
fifo: read_slang -D QUIET_BUS -D CHECK_FIFO -f pzl_formal_ctx.f
drop_count: read_slang -D DROPS_READS -D CHECK_DROP_COUNT -f pzl_formal_ctx.f
fifo_cover: read_slang -D QUIET_BUS -D COVER -f pzl_formal_ctx.f
pending: read_slang -D CHECK_PENDING -f pzl_formal_ctx.f
pending_drain: read_slang -D CHECK_PENDING -D CHECK_PENDING_DRAIN -f pzl_formal_ctx.f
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
