[tasks]
ingress prove
ingress_cover cover
mf prove
mf_cover cover

[options]
prove: mode prove
cover: mode cover
multiclock on
ingress: depth 6
ingress_cover: depth 40
mf: depth 4
mf_cover: depth 40
mf_cover: skip 26
timeout 420

[engines]
prove: smtbmc bitwuzla
ingress_cover: smtbmc yices
mf_cover: smtbmc bitwuzla

[script]
read_verilog -formal pzl_formal_clock.v
ingress: read_slang -f pzl_formal_iso_ingress.f
ingress_cover: read_slang -D COVER -f pzl_formal_iso_ingress.f
mf: read_slang -f pzl_formal_iso_mf.f
mf_cover: read_slang -D COVER -f pzl_formal_iso_mf.f
ingress: prep -top pzl_formal_iso_ingress
ingress_cover: prep -top pzl_formal_iso_ingress
mf: prep -top pzl_formal_iso_mf
mf_cover: prep -top pzl_formal_iso_mf
mf: peepopt
mf_cover: peepopt
ingress: cutpoint w:*.u_ingress.ing_product_i_s2 w:*.u_ingress.ing_product_q_s2 w:*.u_ingress.ing_new_gain_s7
ingress_cover: cutpoint w:*.u_ingress.ing_product_i_s2 w:*.u_ingress.ing_product_q_s2 w:*.u_ingress.ing_new_gain_s7
mf: cutpoint w:*.u_mf.u_rail_i.mf_filtered_q w:*.u_mf.u_rail_q.mf_filtered_q
mf_cover: cutpoint w:*.u_mf.u_rail_i.mf_filtered_q w:*.u_mf.u_rail_q.mf_filtered_q
techmap t:$shiftx t:$bmux t:$demux
opt -fast
setundef -anyseq

[files]
rtl ../../rtl
tech ../tech
pzl_formal_clock.v
pzl_formal_iso_ingress.sv
pzl_formal_iso_ingress.f
pzl_formal_iso_mf.sv
pzl_formal_iso_mf.f
