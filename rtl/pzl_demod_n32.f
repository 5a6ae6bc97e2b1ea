-f rtl/pzl_demod.f
-GNUM_CARRIERS=32
