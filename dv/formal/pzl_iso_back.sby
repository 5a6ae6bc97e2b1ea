[tasks]
load prove
cpr prove
cpr_cover cover
demap prove
demap_cover cover

[options]
prove: mode prove
cover: mode cover
multiclock on
load: depth 80
cpr: depth 4
cpr_cover: depth 60
demap: depth 4
demap_cover: depth 40
timeout 420

[engines]
load: smtbmc yices
cpr: smtbmc yices
demap: smtbmc yices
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
demap: read_slang -f pzl_formal_iso_demap.f
demap_cover: read_slang -D COVER -f pzl_formal_iso_demap.f
demap: prep -top pzl_formal_iso_demap
demap_cover: prep -top pzl_formal_iso_demap
demap: memory_map
demap_cover: memory_map
demap: cutpoint w:g_copy*.u_demap.point_coef_d47 w:g_copy*.u_demap.point_hard_d47 w:g_copy*.u_demap.u_est.signal_root w:g_copy*.u_demap.u_est.amplitude w:g_copy*.u_demap.u_est.reciprocal w:g_copy*.u_demap.u_avg.square_i_d1 w:g_copy*.u_demap.u_avg.square_q_d1 w:g_copy*.u_demap.u_avg.p4_d4 w:g_copy*.u_demap.u_est.mantissa_square_d4 w:g_copy*.u_demap.u_est.radicand_high_product_d6 w:g_copy*.u_demap.u_est.radicand_low_product_d6 w:g_copy*.u_demap.scale_product_d1 w:g_copy*.u_demap.u_est.gain_product_d42 w:g_copy*.u_demap.u_est.esn0_product_d42 w:g_copy*.u_demap.factor_d45 w:g_copy*.u_demap.product_d48*
demap_cover: cutpoint w:g_copy*.u_demap.point_coef_d47 w:g_copy*.u_demap.point_hard_d47 w:g_copy*.u_demap.u_est.signal_root w:g_copy*.u_demap.u_est.amplitude w:g_copy*.u_demap.u_est.reciprocal w:g_copy*.u_demap.u_avg.square_i_d1 w:g_copy*.u_demap.u_avg.square_q_d1 w:g_copy*.u_demap.u_avg.p4_d4 w:g_copy*.u_demap.u_est.mantissa_square_d4 w:g_copy*.u_demap.u_est.radicand_high_product_d6 w:g_copy*.u_demap.u_est.radicand_low_product_d6 w:g_copy*.u_demap.scale_product_d1 w:g_copy*.u_demap.u_est.gain_product_d42 w:g_copy*.u_demap.u_est.esn0_product_d42 w:g_copy*.u_demap.factor_d45 w:g_copy*.u_demap.product_d48*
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
pzl_formal_iso_demap.sv
pzl_formal_iso_demap.f
