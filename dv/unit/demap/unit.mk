DEMAP_TEST_DIR := build/unit-demap
DEMAP_TEST_CARRIERS := 8

DEMAP_TEST_SOURCES := \
	rtl/pzl_clock_gate.v \
	rtl/pzl_ram_1r1w.v \
	rtl/pzl_cfg_load.v \
	rtl/pzl_sqrt.v \
	rtl/pzl_recip.v \
	rtl/pzl_demap_avg.v \
	rtl/pzl_demap_est.v \
	rtl/pzl_demap_project.v \
	rtl/pzl_demap_maxlog.v \
	rtl/pzl_demap_metric.v \
	rtl/pzl_demap.v \
	$(TECH_FILES) \
	dv/checkers/pzl_shared_checkers.sv \
	dv/checkers/pzl_demap_checker.sv

DEMAP_TEST_FLAGS = --cc --exe --build -j 2 --assert -Wno-fatal $(LINT_WAIVERS) +incdir+rtl/include \
	-CFLAGS "-std=c++17 -O1 -I$(CURDIR)/dv/unit/demap"

.PHONY: unit-demap

unit-demap: $(DEMAP_TEST_SOURCES) dv/unit/demap/demap_ref.h dv/unit/demap/sqrt_tb.cpp \
	    dv/unit/demap/recip_tb.cpp dv/unit/demap/demap_tb.cpp
	@mkdir -p $(DEMAP_TEST_DIR)
	$(VERILATOR) $(DEMAP_TEST_FLAGS) rtl/pzl_sqrt.v $(CURDIR)/dv/unit/demap/sqrt_tb.cpp \
	  --top-module pzl_sqrt --Mdir $(DEMAP_TEST_DIR)/sqrt -o tb_sqrt \
	  > $(DEMAP_TEST_DIR)/build_sqrt.log 2>&1 || { cat $(DEMAP_TEST_DIR)/build_sqrt.log; exit 1; }
	$(VERILATOR) $(DEMAP_TEST_FLAGS) rtl/pzl_recip.v $(CURDIR)/dv/unit/demap/recip_tb.cpp \
	  --top-module pzl_recip --Mdir $(DEMAP_TEST_DIR)/recip -o tb_recip \
	  > $(DEMAP_TEST_DIR)/build_recip.log 2>&1 || { cat $(DEMAP_TEST_DIR)/build_recip.log; exit 1; }
	$(VERILATOR) $(DEMAP_TEST_FLAGS) -GNUM_CARRIERS=$(DEMAP_TEST_CARRIERS) \
	  -CFLAGS -DDEMAP_CARRIERS=$(DEMAP_TEST_CARRIERS) \
	  $(DEMAP_TEST_SOURCES) $(CURDIR)/dv/unit/demap/demap_tb.cpp \
	  --top-module pzl_demap --Mdir $(DEMAP_TEST_DIR)/n$(DEMAP_TEST_CARRIERS) -o tb_demap \
	  > $(DEMAP_TEST_DIR)/build_demap.log 2>&1 || { cat $(DEMAP_TEST_DIR)/build_demap.log; exit 1; }
	$(DEMAP_TEST_DIR)/sqrt/tb_sqrt
	$(DEMAP_TEST_DIR)/recip/tb_recip
	$(DEMAP_TEST_DIR)/n$(DEMAP_TEST_CARRIERS)/tb_demap
