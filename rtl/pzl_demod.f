+incdir+rtl/include
rtl/pzl_reset_sync.v
rtl/pzl_clock_gate.v
rtl/pzl_ram_1r1w.v
rtl/pzl_cfg_load.v
rtl/pzl_rr_arbiter.v
rtl/pzl_sqrt.v
rtl/pzl_recip.v
rtl/pzl_ingress.v
rtl/pzl_mf_rail.v
rtl/pzl_mf.v
rtl/pzl_interp_farrow.v
rtl/pzl_interp_queue.v
rtl/pzl_interp.v
rtl/pzl_ted_lock.v
rtl/pzl_ted_loop.v
rtl/pzl_ted_entry.v
rtl/pzl_ted_detect.v
rtl/pzl_ted.v
rtl/pzl_cpr_detect.v
rtl/pzl_cpr_loop.v
rtl/pzl_cpr.v
rtl/pzl_demap_project.v
rtl/pzl_demap_maxlog.v
rtl/pzl_demap_metric.v
rtl/pzl_demap_avg.v
rtl/pzl_demap_est.v
rtl/pzl_demap.v
rtl/pzl_ctx_apb.v
rtl/pzl_ctx_commit.v
rtl/pzl_ctx_stats.v
rtl/pzl_ctx_egress.v
rtl/pzl_ctx_ring.v
rtl/pzl_ctx.v
rtl/pzl_demod.v
rtl/pzl_cordic.v
rtl/pzl_ted_norm_recip.v
