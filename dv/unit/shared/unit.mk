SHARED_TEST_DIR := $(BUILD_DIR)/unit-shared

SHARED_TEST_SOURCES := \
	rtl/pzl_reset_sync.v \
	rtl/pzl_rr_arbiter.v \
	dv/checkers/pzl_shared_checkers.sv \
	dv/unit/shared/pzl_arbiter_tb_case.sv \
	dv/unit/shared/pzl_shared_tb.sv

.PHONY: unit-shared

unit-shared: $(SHARED_TEST_SOURCES)
	$(VERILATOR) --binary --timing --assert -j 2 --timescale 1ns/1ps \
		$(LINT_WAIVERS) +incdir+rtl/include $(SHARED_TEST_SOURCES) \
		--top-module pzl_shared_tb --Mdir $(SHARED_TEST_DIR) -o pzl_shared_tb
	$(SHARED_TEST_DIR)/pzl_shared_tb
