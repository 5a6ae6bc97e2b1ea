UNIT_MF_DIR := build/front/unit_mf
UNIT_MF_CARRIERS := 8 32
UNIT_MF_SEED ?= 1
# undefined reads such as an out-of-range select return a random value instead of zero,
# so that a word that reads zero only by accident is caught. initial values stay zero
UNIT_MF_SOURCES := \
	rtl/pzl_mf.v \
	rtl/pzl_mf_rail.v \
	rtl/pzl_ram_1r1w.v \
	rtl/pzl_clock_gate.v \
	dv/tech/fakeregfile_32x46.v \
	dv/tech/fakeregfile_64x64.v \
	dv/tech/fakeregfile_128x64.v \
	dv/checkers/pzl_mf_checker.sv \
	dv/unit/mf/pzl_mf_unit_tb.sv

.PHONY: unit-mf
unit-mf:
	@for carriers in $(UNIT_MF_CARRIERS); do \
	  work=$(UNIT_MF_DIR)/n$$carriers; \
	  mkdir -p $$work && \
	  verilator --binary --timing -j 2 --assert -Wno-fatal -Wno-lint -Wno-style \
	    --x-assign unique --x-initial 0 \
	    -Irtl/include --top-module pzl_mf_unit_tb \
	    -GNUM_CARRIERS=$$carriers -GSEED=$(UNIT_MF_SEED) \
	    -Mdir $$work/obj -o pzl_mf_unit_tb $(UNIT_MF_SOURCES) > $$work/build.log 2>&1 || \
	    { tail -30 $$work/build.log; echo "FAIL: unit-mf, build of $$carriers carriers"; exit 1; }; \
	  ( cd $$work && ./obj/pzl_mf_unit_tb +verilator+rand+reset+2 +verilator+seed+$(UNIT_MF_SEED) > run.log 2>&1 ) || \
	    { tail -30 $$work/run.log; echo "FAIL: unit-mf, simulation of $$carriers carriers"; exit 1; }; \
	  python3 dv/unit/mf/check_mf.py $$work/mf_unit.log || exit 1; \
	done
