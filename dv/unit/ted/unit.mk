TED_TEST_DIR := build/unit-ted
TED_TEST_CARRIERS := 8 32

TED_TEST_SOURCES := \
	rtl/pzl_clock_gate.v \
	rtl/pzl_ram_1r1w.v \
	rtl/pzl_cfg_load.v \
	rtl/pzl_cordic.v \
	rtl/pzl_ted_norm_recip.v \
	rtl/pzl_ted_lock.v \
	rtl/pzl_ted_loop.v \
	rtl/pzl_ted_entry.v \
	rtl/pzl_ted_detect.v \
	rtl/pzl_ted.v \
	$(TECH_FILES) \
	dv/checkers/pzl_shared_checkers.sv \
	dv/checkers/pzl_ted_checker.sv

TED_TEST_MAIN := dv/unit/ted/tb_ted.cpp

.PHONY: unit-ted

unit-ted: $(TED_TEST_SOURCES) $(TED_TEST_MAIN) dv/unit/ted/ted_ref.h
	@mkdir -p $(TED_TEST_DIR)
	@for carriers in $(TED_TEST_CARRIERS); do \
	  $(VERILATOR) --cc --exe --build -j 2 --assert -Wno-fatal --public-flat-rw \
	    $(LINT_WAIVERS) +incdir+rtl/include -GNUM_CARRIERS=$$carriers \
	    -CFLAGS "-std=c++17 -O1 -DNUM_CARRIERS=$$carriers" \
	    $(TED_TEST_SOURCES) $(CURDIR)/$(TED_TEST_MAIN) \
	    --top-module pzl_ted --Mdir $(TED_TEST_DIR)/n$$carriers -o tb_ted > $(TED_TEST_DIR)/build_n$$carriers.log 2>&1 \
	    || { cat $(TED_TEST_DIR)/build_n$$carriers.log; exit 1; }; \
	  $(TED_TEST_DIR)/n$$carriers/tb_ted || exit 1; \
	done
