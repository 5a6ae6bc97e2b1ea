SYN_DIR := build/syn
SYN_CARRIERS ?= 32
SYN_UNITS := pzl_ingress pzl_mf pzl_interp pzl_ted pzl_cpr pzl_demap pzl_ctx
# layout sub-blocks of the units, each synthesized on its own
SYN_BLOCKS := pzl_mf_rail pzl_interp_farrow pzl_ted_lock pzl_cordic pzl_ted_norm_recip pzl_cpr_detect \
  pzl_demap_project pzl_demap_maxlog pzl_demap_est pzl_demap_avg pzl_ctx_apb
SYN_TARGETS := pzl_demod $(SYN_BLOCKS) $(SYN_UNITS)
SYN_JOBS ?= 2
SYN_CORES ?= $(shell n=$$(nproc); if [ $$n -gt 4 ]; then echo 4; else echo $$n; fi)
PYTHON ?= python3

.PHONY: synth synth-units $(addprefix synth-,$(SYN_TARGETS))

# -k keeps the other runs going after a failure, and the top starts first
# because it takes longest
synth:
	@mkdir -p $(SYN_DIR)
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(SYN_JOBS) $(addprefix synth-,$(SYN_TARGETS))
	$(PYTHON) syn/summary.py --dir $(SYN_DIR) --carriers $(SYN_CARRIERS) $(SYN_TARGETS)

synth-units:
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(SYN_JOBS) \
	  $(addprefix synth-,$(SYN_BLOCKS) $(SYN_UNITS))
	$(PYTHON) syn/summary.py --dir $(SYN_DIR) --carriers $(SYN_CARRIERS) $(SYN_BLOCKS) $(SYN_UNITS)

$(addprefix synth-,$(SYN_TARGETS)): synth-%:
	syn/run.sh $* $(SYN_CARRIERS) $(SYN_CORES)

# mutants
MUTANT_IDS ?=
MUTANT_TESTS ?=
MUTANT_JOBS ?= 1

.PHONY: mutants

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --tests "$(MUTANT_TESTS)" $(MUTANT_IDS)

# layout, one block at a time from the same config and constraints
PNR_CARRIERS ?= 32
PNR_BLOCKS ?= pzl_ingress
PNR_CORES ?= $(shell n=$$(nproc); if [ $$n -gt 4 ]; then echo 4; else echo $$n; fi)

.PHONY: pnr

# without -j the blocks run in the listed order, and a unit's sub-blocks
# must come before the unit because it reads their abstracts
pnr: $(addprefix pnr-,$(PNR_BLOCKS))

pnr-%:
	syn/pnr.sh $* $(PNR_CARRIERS) $(PNR_CORES)

# gate-level reset check in Icarus on a synthesized netlist, from unknown state
GL_CARRIERS ?= 32
GL_NETLIST ?= build/syn/results/asap7/pzl_demod/pzl_demod_n$(GL_CARRIERS)/1_2_yosys.v
GL_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: gl-reset

gl-reset:
	@test -f $(GL_NETLIST) || { echo "gl-reset: no netlist $(GL_NETLIST), run make synth first"; exit 1; }
	@mkdir -p build/gl
	iverilog -g2012 -o build/gl/reset_n$(GL_CARRIERS).vvp -Ppzl_gl_reset_tb.NUM_CARRIERS=$(GL_CARRIERS) \
	  -s pzl_gl_reset_tb dv/gl/pzl_gl_reset_tb.v $(GL_NETLIST) $(GL_CELLS) $(TECH_FILES)
	vvp -n build/gl/reset_n$(GL_CARRIERS).vvp | tee build/gl/reset_n$(GL_CARRIERS).log
	@grep -q "GL RESET PASSED" build/gl/reset_n$(GL_CARRIERS).log
