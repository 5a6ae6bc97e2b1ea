RAM_TEST_DIR := $(BUILD_DIR)/unit-ram

RAM_TEST_SOURCES := \
	rtl/pzl_clock_gate.v \
	rtl/pzl_ram_1r1w.v \
	$(TECH_FILES) \
	dv/checkers/pzl_shared_checkers.sv \
	dv/unit/ram/pzl_ram_tb_case.sv \
	dv/unit/ram/pzl_ram_tb.sv

.PHONY: unit-ram

unit-ram: $(RAM_TEST_SOURCES)
	$(VERILATOR) --binary --timing --assert -j 2 --timescale 1ns/1ps \
		$(LINT_WAIVERS) +incdir+rtl/include $(RAM_TEST_SOURCES) \
		--top-module pzl_ram_tb --Mdir $(RAM_TEST_DIR) -o pzl_ram_tb
	$(RAM_TEST_DIR)/pzl_ram_tb
