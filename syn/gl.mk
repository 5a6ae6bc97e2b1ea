# gate-level top-level test of the small build against the bit-exact model
GL_TEST_CARRIERS ?= 8
GL_TEST_NAMES ?= random_qpsk random_mixed
GL_TEST_NETLIST ?= build/syn/results/asap7/pzl_demod/pzl_demod_n$(GL_TEST_CARRIERS)/1_2_yosys.v
GL_TEST_DIR := build/gl/test-n$(GL_TEST_CARRIERS)
GL_TEST_TIMEOUT ?= 3600

GL_TEST_SOURCES := \
  dv/tb/pzl_tb_if.sv \
  dv/tb/pzl_tb_pkg.sv \
  dv/tb/pzl_tb_tests_pkg.sv \
  dv/gl/pzl_gl_tb_top.sv

# the bound checkers and the timing probe reach into the hierarchy, which the
# netlist no longer has, so only the scoreboard and the register checks of the
# testbench remain

# OPT_FAST sets the level of the model and of the netlist, -O2 as in the
# RTL testbench
GL_TEST_FLAGS := --binary --timing --assert -O3 --x-assign unique --x-initial unique \
  --timescale 1ns/1ps --top-module pzl_gl_tb_top -Idv/model \
  -Wno-fatal -Wno-lint -Wno-style -CFLAGS -I$(CURDIR)/dv/model \
  -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O2 \
  --output-split 20000 --output-split-cfuncs 2000 --output-groups 100000 --build-jobs 2 -j 2

GL_TEST_VIEW := $(GL_TEST_DIR)/netlist/power_sim.v
GL_TEST_BINARY := $(GL_TEST_DIR)/obj/Vpzl_gl_tb_top

.PHONY: gl-test

$(GL_TEST_VIEW): $(GL_TEST_NETLIST) $(TECH_FILES) syn/power/netlist.sh syn/power/pzl_power_cells.v
	@mkdir -p $(GL_TEST_DIR)
	@rm -f $@
	syn/power/netlist.sh $(GL_TEST_NETLIST) pzl_demod $(GL_TEST_DIR)/netlist

$(GL_TEST_BINARY): $(GL_TEST_VIEW) $(GL_TEST_SOURCES) $(TB_MODEL_SRC) $(wildcard dv/model/*.h)
	@rm -rf $(GL_TEST_DIR)/obj
	$(VERILATOR) $(GL_TEST_FLAGS) -GNUM_CARRIERS=$(GL_TEST_CARRIERS) -Mdir $(GL_TEST_DIR)/obj -o Vpzl_gl_tb_top \
	  $(GL_TEST_VIEW) $(GL_TEST_SOURCES) $(TB_MODEL_SRC) > $(GL_TEST_DIR)/build.log 2>&1 \
	  || { tail -30 $(GL_TEST_DIR)/build.log; exit 1; }

$(GL_TEST_NETLIST):
	@echo "gl-test: no netlist $@, run make synth-pzl_demod SYN_CARRIERS=$(GL_TEST_CARRIERS) first"; exit 1

GL_TEST_STIM := $(patsubst %,$(TB_STIM)/%-n$(GL_TEST_CARRIERS).bin,$(GL_TEST_NAMES))

gl-test: $(GL_TEST_BINARY) $(GL_TEST_STIM)
	@status=0; \
	for name in $(GL_TEST_NAMES); do \
	  log=$(GL_TEST_DIR)/$$name.log; \
	  rm -f $$log; \
	  if timeout $(GL_TEST_TIMEOUT) $(GL_TEST_BINARY) +TEST=$$name +SEED=$(TB_SEED) \
	    +STIM_DIR=$(TB_STIM) > $$log 2>&1 && grep -q "^TEST PASSED: $$name" $$log; then \
	    echo "PASS gl $$name n$(GL_TEST_CARRIERS) seed $(TB_SEED)"; \
	  else \
	    tail -30 $$log; echo "FAIL gl $$name n$(GL_TEST_CARRIERS) seed $(TB_SEED)"; status=1; \
	  fi; \
	done; \
	exit $$status
