CTX_TEST_DIR := build/unit-ctx

CTX_TEST_SOURCES := \
	rtl/pzl_clock_gate.v \
	rtl/pzl_ram_1r1w.v \
	rtl/pzl_rr_arbiter.v \
	rtl/pzl_ctx_apb.v \
	rtl/pzl_ctx_commit.v \
	rtl/pzl_ctx_stats.v \
	rtl/pzl_ctx_egress.v \
	rtl/pzl_ctx_ring.v \
	rtl/pzl_ctx.v \
	$(TECH_FILES) \
	dv/checkers/pzl_shared_checkers.sv \
	dv/checkers/pzl_ctx_checker.sv \
	dv/unit/ctx/tb_pzl_ctx.sv

# the testbench drives the active enables both from its ingress stand-in and from test code
CTX_TEST_FLAGS := --binary --timing --assert -j 2 --timescale 1ns/1ps -Wno-MULTIDRIVEN \
	$(LINT_WAIVERS) +incdir+rtl/include --top-module tb_pzl_ctx

.PHONY: unit-ctx unit-ctx-n8 unit-ctx-n32

unit-ctx: unit-ctx-n8 unit-ctx-n32

unit-ctx-n8 unit-ctx-n32: unit-ctx-n%: $(CTX_TEST_SOURCES)
	@mkdir -p $(CTX_TEST_DIR)/n$*
	$(VERILATOR) $(CTX_TEST_FLAGS) -GNUM_CARRIERS=$* $(CTX_TEST_SOURCES) \
		--Mdir $(CTX_TEST_DIR)/n$* -o tb_pzl_ctx
	$(CTX_TEST_DIR)/n$*/tb_pzl_ctx +SEED=1
