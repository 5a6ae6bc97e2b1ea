TB_DIR ?= dv/tb
TB_BUILD ?= build/tb
TB_STIM ?= $(TB_BUILD)/stim
TB_LOGS ?= $(TB_BUILD)/logs
TB_CASES ?= dv/tests/cases
TB_PYTHON ?= python3
TB_VERILATOR ?= verilator
TB_SEED ?= 1
TB_DUT_F ?= dv/sim.f
TB_MODEL_SRC ?= $(filter-out %_main.cpp %_selftest.cpp,$(wildcard dv/model/*.cpp))

TB_SOURCES := \
  $(TB_DIR)/pzl_tb_if.sv \
  $(TB_DIR)/pzl_tb_pkg.sv \
  $(TB_DIR)/pzl_tb_tests_pkg.sv \
  $(TB_DIR)/pzl_tb_top.sv \
  $(TB_DIR)/pzl_tb_timing_probe.sv

TB_FLAGS := --binary --timing --assert -O3 --x-assign unique --x-initial unique \
  --coverage-user --timescale 1ns/1ps --top-module pzl_tb_top -Irtl/include -Idv/model \
  -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-IMPLICITSTATIC \
  -CFLAGS -I$(CURDIR)/dv/model -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 \
  --build-jobs 2 -j 2

TB_GEN_DEPS := dv/gen/pzl_gen.py \
  $(wildcard rtl/gen/pzl_coef_gen.py rtl/include/pzl_defs.vh rtl/include/pzl_unit_defaults.vh)
TB_SCENARIOS := $(basename $(notdir $(wildcard $(TB_CASES)/*.json)))
TB_STIM_N8 := $(patsubst %,$(TB_STIM)/%-n8.bin,$(TB_SCENARIOS))
TB_STIM_N32 := $(patsubst %,$(TB_STIM)/%-n32.bin,$(TB_SCENARIOS))

# tests on both builds; seq_wrap, counter_limits and long_stall need about 65,536 * N cycles or
# more, so they run at N = 8 only
TB_TESTS := random_qpsk random_mixed ratio_edges nco_drift all_zero gaps backpressure \
  isolation commit_disabled disable_reenable pending_write shadow_set limits reconfig resync \
  direct_apply_spacing disable_long_period resync_after_disable disable_during_resync \
  resync_idle reset_mid rand_init apb_rules
TB_TESTS_N8_ONLY := seq_wrap counter_limits long_stall

.PHONY: tb-build-n8 tb-build-n32 tb-stim tb-all tb-clean tb-ser tb-generator \
  $(addprefix tb-,$(TB_TESTS) $(TB_TESTS_N8_ONLY))

# the stimulus is made with the binary, so that tests started in parallel find it in place
tb-build-n8: build/tb-n8/Vpzl_tb_top $(TB_STIM_N8)
tb-build-n32: build/tb-n32/Vpzl_tb_top $(TB_STIM_N32)

TB_DUT_DEPS := $(wildcard rtl/*.v rtl/*.f rtl/include/*.vh dv/checkers/*.sv dv/tech/*.v)

# line and branch coverage for make coverage, only in the binaries that make test runs
TB_COVERAGE_FLAGS := --coverage-line

build/tb-n%/Vpzl_tb_top: $(TB_SOURCES) $(TB_MODEL_SRC) $(wildcard dv/model/*.h) $(TB_DUT_DEPS) $(TB_DUT_F)
	@mkdir -p build/tb-n$*
	$(TB_VERILATOR) $(TB_FLAGS) $(TB_COVERAGE_FLAGS) -GNUM_CARRIERS=$* -Mdir build/tb-n$* -o Vpzl_tb_top \
	  -f $(TB_DUT_F) $(TB_SOURCES) $(TB_MODEL_SRC)

tb-stim: $(TB_STIM_N8) $(TB_STIM_N32)

$(TB_STIM)/%-n8.bin: $(TB_CASES)/%.json $(TB_GEN_DEPS)
	$(TB_PYTHON) dv/gen/pzl_gen.py --case $< --carriers 8 --out $(TB_STIM)/$*-n8

$(TB_STIM)/%-n32.bin: $(TB_CASES)/%.json $(TB_GEN_DEPS)
	$(TB_PYTHON) dv/gen/pzl_gen.py --case $< --carriers 32 --out $(TB_STIM)/$*-n32

# $(1) test, $(2) carriers, $(3) extra plusargs
define tb_run
	@mkdir -p $(TB_LOGS)
	@rm -f $(TB_LOGS)/$(1)-n$(2).dat
	@if build/tb-n$(2)/Vpzl_tb_top +TEST=$(1) +SEED=$(TB_SEED) +STIM_DIR=$(TB_STIM) \
	  +verilator+coverage+file+$(TB_LOGS)/$(1)-n$(2).dat $(3) \
	  > $(TB_LOGS)/$(1)-n$(2).log 2>&1; then \
	  echo "PASS $(1) n$(2) seed $(TB_SEED)"; \
	else \
	  tail -30 $(TB_LOGS)/$(1)-n$(2).log; echo "FAIL $(1) n$(2) seed $(TB_SEED)"; exit 1; \
	fi
endef

tb-rand_init: TB_EXTRA = +verilator+rand+reset+2 +verilator+seed+$(TB_SEED)

$(addprefix tb-,$(TB_TESTS)): tb-%: tb-build-n8 tb-build-n32 tb-stim
	@status=0; \
	$(MAKE) --no-print-directory -f $(TB_DIR)/tests.mk tb-run-$*-8 TB_EXTRA="$(TB_EXTRA)" || status=1; \
	$(MAKE) --no-print-directory -f $(TB_DIR)/tests.mk tb-run-$*-32 TB_EXTRA="$(TB_EXTRA)" || status=1; \
	exit $$status

$(addprefix tb-,$(TB_TESTS_N8_ONLY)): tb-%: tb-build-n8 tb-stim
	@$(MAKE) --no-print-directory -f $(TB_DIR)/tests.mk tb-run-$*-8

tb-run-%:
	$(call tb_run,$(call tb_test_of,$*),$(call tb_carriers_of,$*),$(TB_EXTRA))

tb_test_of = $(firstword $(subst -, ,$(1)))
tb_carriers_of = $(lastword $(subst -, ,$(1)))

tb-generator:
	$(TB_PYTHON) dv/gen/test_pzl_gen.py

tb-all: tb-generator $(addprefix tb-,$(TB_TESTS) $(TB_TESTS_N8_ONLY))

# symbol error rate of random_qpsk against the transmitted labels, a measurement and not a test
tb-ser: tb-build-n8 tb-build-n32 tb-stim
	@mkdir -p $(TB_LOGS)
	@for n in 8 32; do \
	  build/tb-n$$n/Vpzl_tb_top +TEST=random_qpsk +SEED=$(TB_SEED) +STIM_DIR=$(TB_STIM) \
	    +BEATS_FILE=$(TB_LOGS)/ser-n$$n.beats +verilator+coverage+file+$(TB_LOGS)/ser-n$$n.dat \
	    > $(TB_LOGS)/ser-n$$n.log 2>&1 || { tail -20 $(TB_LOGS)/ser-n$$n.log; exit 1; }; \
	  echo "NUM_CARRIERS = $$n"; \
	  $(TB_PYTHON) dv/gen/pzl_measure.py --sidecar $(TB_STIM)/random_qpsk-n$$n.json \
	    --beats $(TB_LOGS)/ser-n$$n.beats --skip 700; \
	done

tb-clean:
	rm -rf $(TB_BUILD) build/tb-n8 build/tb-n32
