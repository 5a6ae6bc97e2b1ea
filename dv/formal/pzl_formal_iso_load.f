--no-synthesis-define
rtl/pzl_cfg_load.v
pzl_formal_iso_load.sv
--top pzl_formal_iso_load
