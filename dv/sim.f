-f rtl/pzl_demod.f
dv/tech/fakeregfile_32x46.v
dv/tech/fakeregfile_64x64.v
dv/tech/fakeregfile_128x64.v
dv/checkers/pzl_shared_checkers.sv
dv/checkers/pzl_ingress_checker.sv
dv/checkers/pzl_mf_checker.sv
dv/checkers/pzl_interp_checker.sv
dv/checkers/pzl_ted_checker.sv
dv/checkers/pzl_cpr_checker.sv
dv/checkers/pzl_demap_checker.sv
dv/checkers/pzl_ctx_checker.sv
dv/checkers/pzl_top_checker.sv
dv/checkers/pzl_gate_checker.sv
dv/checkers/pzl_cover_points.sv
dv/checkers/pzl_formal_props.sv
