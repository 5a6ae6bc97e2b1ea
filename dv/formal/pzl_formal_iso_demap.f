--no-synthesis-define
+incdir+rtl/include
rtl/pzl_clock_gate.v
rtl/pzl_ram_1r1w.v
rtl/pzl_cfg_load.v
rtl/pzl_sqrt.v
rtl/pzl_recip.v
rtl/pzl_demap_project.v
rtl/pzl_demap_maxlog.v
rtl/pzl_demap_metric.v
rtl/pzl_demap_avg.v
rtl/pzl_demap_est.v
rtl/pzl_demap.v
tech/fakeregfile_32x46.v
tech/fakeregfile_64x64.v
tech/fakeregfile_128x64.v
pzl_formal_iso_demap.sv
--top pzl_formal_iso_demap
