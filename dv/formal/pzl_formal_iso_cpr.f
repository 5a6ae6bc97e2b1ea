--no-synthesis-define
+incdir+rtl/include
rtl/pzl_clock_gate.v
rtl/pzl_ram_1r1w.v
rtl/pzl_cfg_load.v
rtl/pzl_cpr_detect.v
rtl/pzl_cpr_loop.v
rtl/pzl_cpr.v
tech/fakeregfile_32x46.v
tech/fakeregfile_64x64.v
tech/fakeregfile_128x64.v
pzl_formal_iso_cpr.sv
--top pzl_formal_iso_cpr
