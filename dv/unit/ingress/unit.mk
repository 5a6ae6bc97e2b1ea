UNIT_INGRESS_DIR   := dv/unit/ingress
UNIT_INGRESS_BUILD ?= build/unit-ingress
UNIT_INGRESS_RTL   ?= rtl/pzl_ingress.v
UNIT_INGRESS_SRC   := $(UNIT_INGRESS_RTL) rtl/pzl_ram_1r1w.v rtl/pzl_clock_gate.v $(TECH_FILES) \
                      dv/checkers/pzl_shared_checkers.sv dv/checkers/pzl_ingress_checker.sv \
                      dv/checkers/pzl_gate_checker.sv \
                      $(UNIT_INGRESS_DIR)/pzl_ingress_unit_tb.sv
UNIT_INGRESS_INC   := rtl/include/pzl_defs.vh rtl/include/pzl_ingress_defs.vh \
                      rtl/include/pzl_unit_defaults.vh
UNIT_INGRESS_FLAGS := --binary --timing --assert -j 2 -Irtl/include \
                      -Wno-fatal -Wno-lint -Wno-style --top-module pzl_ingress_unit_tb

# carriers, seed and cycles of each run
UNIT_INGRESS_RUNS := 8:1:40000 8:2:40000 32:3:100000

.PHONY: unit-ingress

$(UNIT_INGRESS_BUILD)/n%/Vpzl_ingress_unit_tb: $(UNIT_INGRESS_SRC) $(UNIT_INGRESS_INC)
	@mkdir -p $(UNIT_INGRESS_BUILD)/n$*
	verilator $(UNIT_INGRESS_FLAGS) -GNUM_CARRIERS=$* -Mdir $(UNIT_INGRESS_BUILD)/n$* \
	  -o Vpzl_ingress_unit_tb $(UNIT_INGRESS_SRC) > $(UNIT_INGRESS_BUILD)/n$*/build.log 2>&1 || \
	  { tail -30 $(UNIT_INGRESS_BUILD)/n$*/build.log; echo "FAIL: unit-ingress, build of $* carriers"; exit 1; }

unit-ingress: $(UNIT_INGRESS_BUILD)/n8/Vpzl_ingress_unit_tb $(UNIT_INGRESS_BUILD)/n32/Vpzl_ingress_unit_tb
	@set -e; \
	for run in $(UNIT_INGRESS_RUNS); do \
	  set -- $$(echo $$run | tr ':' ' '); \
	  log=$(UNIT_INGRESS_BUILD)/n$$1_seed$$2.log; \
	  $(UNIT_INGRESS_BUILD)/n$$1/Vpzl_ingress_unit_tb +SEED=$$2 +CYCLES=$$3 +LOG=$$log > $$log.sim 2>&1 || \
	    { tail -30 $$log.sim; echo "FAIL: unit-ingress, simulation of $$1 carriers, seed $$2"; exit 1; }; \
	  if grep -q '%Error' $$log.sim; then \
	    tail -30 $$log.sim; echo "FAIL: unit-ingress, assertion in $$1 carriers, seed $$2"; exit 1; \
	  fi; \
	  python3 $(UNIT_INGRESS_DIR)/check_ingress.py $$log; \
	done
