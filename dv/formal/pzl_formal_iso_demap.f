--no-synthesis-define
-f rtl/pzl_demod.f
tech/fakeregfile_32x46.v
tech/fakeregfile_64x64.v
tech/fakeregfile_128x64.v
pzl_formal_iso_demap.sv
--top pzl_formal_iso_demap
