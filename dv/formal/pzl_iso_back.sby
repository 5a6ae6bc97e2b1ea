[tasks]
load prove
cpr prove
cpr_cover cover

[options]
prove: mode prove
cover: mode cover
multiclock on
load: depth 80
cpr: depth 8
cpr_cover: depth 60
timeout 420

[engines]
load: smtbmc yices
cpr: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -formal pzl_formal_clock.v
load: read_slang -f pzl_formal_iso_load.f
load: prep -top pzl_formal_iso_load
cpr: read_slang -f pzl_formal_iso_cpr.f
cpr_cover: read_slang -D COVER -f pzl_formal_iso_cpr.f
cpr: prep -top pzl_formal_iso_cpr
cpr_cover: prep -top pzl_formal_iso_cpr
cpr: cutpoint w:g_copy*.u_cpr.z_i_s6 w:g_copy*.u_cpr.z_q_s6 w:g_copy*.u_cpr.error_s11 w:g_copy*.u_cpr.lock_s11 w:g_copy*.u_cpr.lock_s14 w:g_copy*.u_cpr.metric_s14 w:g_copy*.u_cpr.y_i_s14 w:g_copy*.u_cpr.y_q_s14 w:g_copy*.u_cpr.w_i_s14 w:g_copy*.u_cpr.w_q_s14 w:g_copy*.u_cpr.u_loop.fold_i_cos45_s3 w:g_copy*.u_cpr.u_loop.fold_i_cos30_s3 w:g_copy*.u_cpr.u_loop.fold_q_cos45_s3 w:g_copy*.u_cpr.u_loop.fold_q_cos30_s3 w:g_copy*.u_cpr.u_loop.fold_sector_69_s4 w:g_copy*.u_cpr.u_loop.fold_sector_106_s4 w:g_copy*.u_cpr.u_loop.fll_product_s8 w:g_copy*.u_cpr.u_loop.kp_product_s12 w:g_copy*.u_cpr.u_loop.ki_product_s12
cpr_cover: cutpoint w:g_copy*.u_cpr.z_i_s6 w:g_copy*.u_cpr.z_q_s6 w:g_copy*.u_cpr.error_s11 w:g_copy*.u_cpr.lock_s11 w:g_copy*.u_cpr.lock_s14 w:g_copy*.u_cpr.metric_s14 w:g_copy*.u_cpr.y_i_s14 w:g_copy*.u_cpr.y_q_s14 w:g_copy*.u_cpr.w_i_s14 w:g_copy*.u_cpr.w_q_s14 w:g_copy*.u_cpr.u_loop.fold_i_cos45_s3 w:g_copy*.u_cpr.u_loop.fold_i_cos30_s3 w:g_copy*.u_cpr.u_loop.fold_q_cos45_s3 w:g_copy*.u_cpr.u_loop.fold_q_cos30_s3 w:g_copy*.u_cpr.u_loop.fold_sector_69_s4 w:g_copy*.u_cpr.u_loop.fold_sector_106_s4 w:g_copy*.u_cpr.u_loop.fll_product_s8 w:g_copy*.u_cpr.u_loop.kp_product_s12 w:g_copy*.u_cpr.u_loop.ki_product_s12
techmap t:$shiftx t:$bmux t:$demux
opt -fast
setundef -anyseq

[files]
rtl ../../rtl
tech ../tech
pzl_formal_clock.v
pzl_formal_iso_cpr.sv
pzl_formal_iso_cpr.f
pzl_formal_iso_load.sv
pzl_formal_iso_load.f
