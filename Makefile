SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := all

export TMPDIR ?= /tmp

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

BUILD_DIR := build/infra
NPROC := $(shell nproc 2>/dev/null || echo 1)
JOBS ?= $(shell if [ $(NPROC) -gt 4 ]; then echo 4; else echo $(NPROC); fi)
TEST_TIMEOUT ?= 2400

BUILDS := n8 n32
TOP := pzl_demod
LINT_WAIVERS := rtl/lint_waivers.vlt
MACRO_STUBS := syn/pzl_macros_bb.v
TECH_FILES := \
	dv/tech/fakeregfile_32x46.v \
	dv/tech/fakeregfile_64x64.v \
	dv/tech/fakeregfile_128x64.v

# source files named in the file lists, which must all exist
RTL_FILES := $(shell grep -hv '^[-+]' rtl/pzl_demod.f)
SIM_EXTRA_FILES := $(shell grep -hv '^[-+]' dv/sim.f)

# builds that must be rejected at elaboration
INVALID_CARRIERS := 4 12

# prerequisites that make test builds once before the tests run in parallel
TEST_PREREQS :=

LINT_VERILATOR_TARGETS := $(foreach b,$(BUILDS),lint-verilator-$(b))
LINT_SLANG_TARGETS := $(foreach b,$(BUILDS),lint-slang-$(b))
ELAB_TARGETS := $(foreach b,$(BUILDS),elab-$(b))

.PHONY: all lint elab test check-files clean-infra lint-reject
.PHONY: $(LINT_VERILATOR_TARGETS) $(LINT_SLANG_TARGETS) $(ELAB_TARGETS)

all: lint elab test

check-files:
	@missing=0; \
	for file in $(RTL_FILES) $(SIM_EXTRA_FILES) $(LINT_WAIVERS) $(MACRO_STUBS); do \
	  if [ ! -f "$$file" ]; then echo "missing file: $$file"; missing=1; fi; \
	done; \
	if [ $$missing -ne 0 ]; then echo "file lists name files that do not exist"; exit 1; fi

# lint
lint: $(LINT_VERILATOR_TARGETS) $(LINT_SLANG_TARGETS) lint-reject
	@echo "lint passed: verilator -Wall and slang on $(BUILDS), NUM_CARRIERS $(INVALID_CARRIERS) rejected"

$(LINT_VERILATOR_TARGETS): lint-verilator-%: check-files
	@echo "lint: verilator -Wall, build $*"
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f rtl/pzl_demod_$*.f $(TECH_FILES) --top-module $(TOP)

$(LINT_SLANG_TARGETS): lint-slang-%: check-files
	@echo "lint: slang with checkers, build $*"
	$(SLANG) -q -f rtl/pzl_demod_$*.f $(SIM_EXTRA_FILES) --top $(TOP)

lint-reject: check-files
	@mkdir -p $(BUILD_DIR)/lint
	@for count in $(INVALID_CARRIERS); do \
	  for tool in verilator slang; do \
	    log=$(BUILD_DIR)/lint/reject_$${tool}_$$count.log; \
	    if [ $$tool = verilator ]; then \
	      command="$(VERILATOR) --lint-only -Wno-fatal -f rtl/pzl_demod.f -GNUM_CARRIERS=$$count $(TECH_FILES) --top-module $(TOP)"; \
	    else \
	      command="$(SLANG) -q -f rtl/pzl_demod.f -GNUM_CARRIERS=$$count $(TECH_FILES) --top $(TOP)"; \
	    fi; \
	    if $$command > $$log 2>&1; then \
	      echo "lint: $$tool accepted NUM_CARRIERS=$$count, it must be rejected"; exit 1; \
	    fi; \
	    if ! grep -q "must be a power of two" $$log; then \
	      echo "lint: $$tool rejected NUM_CARRIERS=$$count for another reason, see $$log"; exit 1; \
	    fi; \
	    echo "lint: $$tool rejects NUM_CARRIERS=$$count"; \
	  done; \
	done

# elaboration
ELAB_CHECKS = hierarchy -check -top $(TOP); proc; check -assert
ELAB_NO_LATCH = select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr %u %u
ELAB_SIM_VIEW = read_slang --no-synthesis-define --best-effort-hierarchy -f rtl/pzl_demod_$*.f $(MACRO_STUBS) --top $(TOP)
ELAB_SYN_VIEW = read_slang -f rtl/pzl_demod_$*.f $(MACRO_STUBS) --top $(TOP)

elab: $(ELAB_TARGETS)
	@echo "elab passed: $(BUILDS)"

$(ELAB_TARGETS): elab-%: check-files
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab: build $*, simulation view"
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*_sim.log \
	  -p '$(ELAB_SIM_VIEW); $(ELAB_CHECKS); $(ELAB_NO_LATCH) pzl_clock_gate* %d' > /dev/null
	@echo "elab: build $*, synthesis view"
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*_syn.log \
	  -p '$(ELAB_SYN_VIEW); $(ELAB_CHECKS); $(ELAB_NO_LATCH); stat' > /dev/null
	@echo "elab: build $* has a complete hierarchy, no logic loop, no undriven or multiply driven net,"
	@echo "elab: no latch outside pzl_clock_gate in simulation and none at all with ICGx1_ASAP7_75t_R"

# tests
-include dv/unit/*/unit.mk
-include dv/tb/tests.mk
-include dv/targets/*/targets.mk
-include syn/synth.mk
-include syn/power.mk
-include syn/gl.mk
-include dv/coverage/coverage.mk
-include dv/formal/formal.mk

# the testbench builds are shared by many tests, so they are built once up front
ifneq ($(wildcard dv/tb/tests.mk),)
TEST_PREREQS += tb-build-n8 tb-build-n32
endif

TEST_RUNNER = $(PYTHON) dv/tests/run_tests.py --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --logs $(BUILD_DIR)/test

test:
	@mkdir -p $(BUILD_DIR)
	@if [ -n "$(strip $(TEST_PREREQS))" ]; then \
	  echo "test: building $(strip $(TEST_PREREQS))"; \
	  if ! $(MAKE) --no-print-directory -j$(JOBS) $(TEST_PREREQS) > $(BUILD_DIR)/test_prereqs.log 2>&1; then \
	    tail -n 40 $(BUILD_DIR)/test_prereqs.log; \
	    $(TEST_RUNNER) --not-run "prerequisite build failed, see $(BUILD_DIR)/test_prereqs.log"; \
	    exit 1; \
	  fi; \
	fi
	$(TEST_RUNNER)

clean-infra:
	rm -rf $(BUILD_DIR)
