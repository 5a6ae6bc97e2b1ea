[tasks]
interp prove
interp_cover cover
ted prove
ted_cover cover

[options]
prove: mode prove
cover: mode cover
multiclock on
interp: depth 2
interp_cover: depth 40
ted: depth 2
ted_cover: depth 32
timeout 420

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -formal pzl_formal_clock.v
interp: read_slang -f pzl_formal_iso_interp.f
interp_cover: read_slang -D COVER -f pzl_formal_iso_interp.f
ted: read_slang -f pzl_formal_iso_ted.f
ted_cover: read_slang -D COVER -f pzl_formal_iso_ted.f
interp: prep -top pzl_formal_iso_interp
interp_cover: prep -top pzl_formal_iso_interp
ted: prep -top pzl_formal_iso_ted
ted_cover: prep -top pzl_formal_iso_ted
interp: cutpoint w:*.u_itp.interp_i_s10 w:*.u_itp.interp_q_s10 w:*.u_itp.mu_round_s1 w:*.u_itp.sum_low_s2 w:*.u_itp.width_s3 w:*.u_itp.time_next_s4
interp_cover: cutpoint w:*.u_itp.interp_i_s10 w:*.u_itp.interp_q_s10 w:*.u_itp.mu_round_s1 w:*.u_itp.sum_low_s2 w:*.u_itp.width_s3 w:*.u_itp.time_next_s4
ted: cutpoint w:*.u_ted.cordic_i_s20 w:*.u_ted.cordic_q_s20 w:*.u_ted.recip_i_s20 w:*.u_ted.recip_q_s20 w:*.u_ted.u_s25 w:*.u_ted.u_lock.word_write_s7 w:*.u_ted.u_lock.hop_q_s10 w:*.u_ted.u_lock.rise_s10 w:*.u_ted.u_lock.fall_s10 w:*.u_ted.u_loop.corr_s29 w:*.u_ted.u_loop.integ_next_s30
ted_cover: cutpoint w:*.u_ted.cordic_i_s20 w:*.u_ted.cordic_q_s20 w:*.u_ted.recip_i_s20 w:*.u_ted.recip_q_s20 w:*.u_ted.u_s25 w:*.u_ted.u_lock.word_write_s7 w:*.u_ted.u_lock.hop_q_s10 w:*.u_ted.u_lock.rise_s10 w:*.u_ted.u_lock.fall_s10 w:*.u_ted.u_loop.corr_s29 w:*.u_ted.u_loop.integ_next_s30
peepopt
techmap t:$shiftx t:$bmux t:$demux
opt -fast
setundef -anyseq

[files]
rtl ../../rtl
tech ../tech
pzl_formal_clock.v
pzl_formal_iso_interp.sv
pzl_formal_iso_interp.f
pzl_formal_iso_ted.sv
pzl_formal_iso_ted.f
