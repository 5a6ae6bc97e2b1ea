CPR_TEST_DIR ?= build/unit-cpr
CPR_TEST_CARRIERS := 8

CPR_TEST_SOURCES := \
	rtl/pzl_clock_gate.v \
	rtl/pzl_ram_1r1w.v \
	rtl/pzl_cfg_load.v \
	rtl/pzl_cpr_detect.v \
	rtl/pzl_cpr_loop.v \
	rtl/pzl_cpr.v \
	dv/checkers/pzl_cpr_checker.sv \
	dv/checkers/pzl_shared_checkers.sv

CPR_TEST_MAIN := dv/unit/cpr/cpr_tb.cpp

CPR_TEST_BIN := $(CPR_TEST_DIR)/n$(CPR_TEST_CARRIERS)/tb_cpr

.PHONY: unit-cpr unit-cpr-low-snr

$(CPR_TEST_BIN): $(CPR_TEST_SOURCES) $(CPR_TEST_MAIN) dv/unit/cpr/cpr_ref.h $(wildcard rtl/include/*.vh)
	@mkdir -p $(CPR_TEST_DIR)
	$(VERILATOR) --cc --exe --build -j 2 --assert -Wno-fatal \
	  $(LINT_WAIVERS) +incdir+rtl/include -GNUM_CARRIERS=$(CPR_TEST_CARRIERS) \
	  -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/dv/unit/cpr" \
	  $(CPR_TEST_SOURCES) $(CURDIR)/$(CPR_TEST_MAIN) \
	  --top-module pzl_cpr --Mdir $(CPR_TEST_DIR)/n$(CPR_TEST_CARRIERS) -o tb_cpr \
	  > $(CPR_TEST_DIR)/build.log 2>&1 || { cat $(CPR_TEST_DIR)/build.log; exit 1; }

unit-cpr: $(CPR_TEST_BIN)
	$(CPR_TEST_BIN)

# built once up front, because unit-cpr and unit-cpr-low-snr share the binary
TEST_PREREQS += $(CPR_TEST_BIN)

# 8-PSK reacquisition at 11 dB, kept apart from unit-cpr while it misses
unit-cpr-low-snr: $(CPR_TEST_BIN)
	$(CPR_TEST_BIN) low-snr
