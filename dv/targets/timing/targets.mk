TT_DIR := dv/targets/timing
TT_BUILD ?= build/tgt-timing
TT_CASES := $(TT_BUILD)/cases
TT_STIM := $(TT_BUILD)/stim
TT_LOGS := $(TT_BUILD)/logs
TT_PYTHON ?= python3
TT_SCRIPT := $(TT_DIR)/timing_targets.py
TT_SEED ?= 1

# testbench binaries are build/tb-n8 and build/tb-n32 unless TT_TB points elsewhere
TT_TB ?= build/tb-n
TT_TB_DEP8 ?= tb-build-n8
TT_TB_DEP32 ?= tb-build-n32

TT_OPERATING_POINTS := p1_5db p1_10db 0_5db 0_10db m1_5db m1_10db
TT_JITTER_SHORT := $(addprefix tgt-timing-jitter-,$(TT_OPERATING_POINTS))
TT_JITTER_LONG := $(addprefix tgt-timing-jitter-long-,$(TT_OPERATING_POINTS))
TT_LONG_CYCLES := 12000000

.PHONY: tgt-timing tgt-timing-scurve tgt-timing-jitter tgt-timing-jitter-full tgt-timing-mu-mix \
  tgt-timing-mu-change tgt-timing-clean $(TT_JITTER_SHORT) $(TT_JITTER_LONG)

tgt-timing: tgt-timing-scurve tgt-timing-jitter tgt-timing-mu-mix tgt-timing-mu-change

# scenarios with TLOOP from the gain formula
$(TT_CASES)/.done: $(TT_SCRIPT) $(TT_DIR)/timing_model.py $(wildcard rtl/gen/pzl_coef_gen.py)
	@mkdir -p $(TT_CASES)
	$(TT_PYTHON) $(TT_SCRIPT) cases --out $(TT_CASES)
	@touch $@

$(TT_STIM)/%-n32.bin: $(TT_CASES)/.done dv/gen/pzl_gen.py
	$(TT_PYTHON) dv/gen/pzl_gen.py --case $(TT_CASES)/$*.json --carriers 32 --out $(TT_STIM)/$*-n32

$(TT_STIM)/timing_mu_mix-n8.bin: $(TT_DIR)/cases/timing_mu_mix.json dv/gen/pzl_gen.py
	$(TT_PYTHON) dv/gen/pzl_gen.py --case $< --carriers 8 --out $(TT_STIM)/timing_mu_mix-n8

# $(1) carriers, $(2) test, $(3) plusargs, $(4) log name
define tt_sim
	@mkdir -p $(TT_LOGS)
	@if $(TT_TB)$(1)/Vpzl_tb_top +TEST=$(2) +SEED=$(TT_SEED) +STIM_DIR=$(TT_STIM) $(3) \
	  +verilator+coverage+file+$(TT_LOGS)/$(4).dat > $(TT_LOGS)/$(4).log 2>&1; then \
	  echo "PASS simulation $(4)"; \
	else \
	  tail -30 $(TT_LOGS)/$(4).log; echo "FAIL simulation $(4)"; exit 1; \
	fi
endef

tgt-timing-scurve: $(TT_TB_DEP32) $(TT_STIM)/timing_scurve-n32.bin
	$(call tt_sim,32,scenario,+SCENARIO=timing_scurve +TIMING_PROBE=$(TT_LOGS)/scurve.probe,scurve)
	$(TT_PYTHON) $(TT_SCRIPT) scurve --stim $(TT_STIM)/timing_scurve-n32 \
	  --probe $(TT_LOGS)/scurve.probe --json $(TT_LOGS)/scurve.json | tee $(TT_LOGS)/scurve.txt

tgt-timing-jitter: $(TT_JITTER_SHORT)

$(TT_JITTER_SHORT): tgt-timing-jitter-%: $(TT_TB_DEP32) $(TT_STIM)/timing_jitter_short_%-n32.bin
	$(call tt_sim,32,scenario,+SCENARIO=timing_jitter_short_$* +TIMING_PROBE=$(TT_LOGS)/jitter_short_$*.probe,jitter_short_$*)
	$(TT_PYTHON) $(TT_SCRIPT) jitter --stim $(TT_STIM)/timing_jitter_short_$*-n32 \
	  --probe $(TT_LOGS)/jitter_short_$*.probe | tee $(TT_LOGS)/jitter_short_$*.txt

# the full measurement, outside make test
tgt-timing-jitter-full: $(TT_JITTER_LONG)

$(TT_JITTER_LONG): tgt-timing-jitter-long-%: $(TT_TB_DEP32) $(TT_STIM)/timing_jitter_long_%-n32.bin
	$(call tt_sim,32,scenario,+SCENARIO=timing_jitter_long_$* +MAX_CYCLES=$(TT_LONG_CYCLES) +TIMING_PROBE=$(TT_LOGS)/jitter_long_$*.probe,jitter_long_$*)
	$(TT_PYTHON) $(TT_SCRIPT) jitter --stim $(TT_STIM)/timing_jitter_long_$*-n32 \
	  --probe $(TT_LOGS)/jitter_long_$*.probe --per-carrier | tee $(TT_LOGS)/jitter_long_$*.txt

tgt-timing-mu-mix: $(TT_TB_DEP8) $(TT_STIM)/timing_mu_mix-n8.bin
	$(call tt_sim,8,scenario,+SCENARIO=timing_mu_mix,mu_mix)

tgt-timing-mu-change: $(TT_TB_DEP8) $(TT_STIM)/timing_mu_mix-n8.bin
	$(call tt_sim,8,mu_change,,mu_change)

tgt-timing-clean:
	rm -rf $(TT_CASES) $(TT_STIM) $(TT_LOGS)
