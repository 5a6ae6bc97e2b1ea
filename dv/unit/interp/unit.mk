UNIT_INTERP_DIR   := dv/unit/interp
UNIT_INTERP_BUILD := build/unit-interp
UNIT_INTERP_RTL   := rtl/pzl_interp_farrow.v rtl/pzl_interp_queue.v rtl/pzl_interp.v rtl/pzl_cfg_load.v \
                     rtl/pzl_ram_1r1w.v rtl/pzl_clock_gate.v
UNIT_INTERP_TECH  := dv/tech/fakeregfile_32x46.v dv/tech/fakeregfile_64x64.v \
                     dv/tech/fakeregfile_128x64.v
UNIT_INTERP_SRC   := $(UNIT_INTERP_RTL) $(UNIT_INTERP_TECH) dv/checkers/pzl_shared_checkers.sv \
                     dv/checkers/pzl_interp_checker.sv dv/checkers/pzl_gate_checker.sv \
                     $(UNIT_INTERP_DIR)/tb_interp.sv
UNIT_INTERP_FLAGS := --binary --timing --assert -O2 -j 2 -Irtl/include rtl/lint_waivers.vlt \
                     -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC --top-module tb_interp

# seed, cycles and active carriers of each run
UNIT_INTERP_RUNS_N8  := 1:150000:8 2:150000:8 3:150000:5
UNIT_INTERP_RUNS_N32 := 4:150000:32 5:100000:12

.PHONY: unit-interp unit-interp-lint

unit-interp-lint:
	verilator --lint-only -Wall -Wno-UNUSEDPARAM -Irtl/include -GNUM_CARRIERS=8 --top-module pzl_interp rtl/lint_waivers.vlt $(UNIT_INTERP_RTL) $(UNIT_INTERP_TECH)
	verilator --lint-only -Wall -Wno-UNUSEDPARAM -Irtl/include -GNUM_CARRIERS=32 --top-module pzl_interp rtl/lint_waivers.vlt $(UNIT_INTERP_RTL) $(UNIT_INTERP_TECH)

$(UNIT_INTERP_BUILD)/n%/Vtb_interp: $(UNIT_INTERP_SRC) rtl/include/pzl_defs.vh rtl/include/pzl_interp_defs.vh
	@mkdir -p $(UNIT_INTERP_BUILD)/n$*
	verilator $(UNIT_INTERP_FLAGS) -GNUM_CARRIERS=$* -Mdir $(UNIT_INTERP_BUILD)/n$* -o Vtb_interp $(UNIT_INTERP_SRC)

unit-interp: unit-interp-lint $(UNIT_INTERP_BUILD)/n8/Vtb_interp $(UNIT_INTERP_BUILD)/n32/Vtb_interp
	@set -e; \
	for run in $(UNIT_INTERP_RUNS_N8:%=8:%) $(UNIT_INTERP_RUNS_N32:%=32:%); do \
	  set -- $$(echo $$run | tr ':' ' '); \
	  log=$(UNIT_INTERP_BUILD)/n$$1_seed$$2.log; \
	  echo "unit-interp: N=$$1 seed=$$2 cycles=$$3 carriers=$$4"; \
	  $(UNIT_INTERP_BUILD)/n$$1/Vtb_interp +SEED=$$2 +CYCLES=$$3 +CARRIERS=$$4 +LOG=$$log > $$log.sim 2>&1 || { cat $$log.sim; exit 1; }; \
	  if grep -q '%Error' $$log.sim; then cat $$log.sim; exit 1; fi; \
	  python3 $(UNIT_INTERP_DIR)/check_interp.py $$log; \
	done
