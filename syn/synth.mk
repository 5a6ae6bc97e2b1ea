SYN_DIR := build/syn
SYN_CARRIERS ?= 32
SYN_UNITS := pzl_ingress pzl_mf_rail pzl_mf pzl_interp pzl_ted pzl_cpr pzl_demap pzl_ctx
SYN_TARGETS := pzl_demod $(SYN_UNITS)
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
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(SYN_JOBS) $(addprefix synth-,$(SYN_UNITS))
	$(PYTHON) syn/summary.py --dir $(SYN_DIR) --carriers $(SYN_CARRIERS) $(SYN_UNITS)

$(addprefix synth-,$(SYN_TARGETS)): synth-%:
	syn/run.sh $* $(SYN_CARRIERS) $(SYN_CORES)

# mutants
MUTANT_IDS ?=
MUTANT_TESTS ?=
MUTANT_JOBS ?= 1

.PHONY: mutants

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --tests "$(MUTANT_TESTS)" $(MUTANT_IDS)
