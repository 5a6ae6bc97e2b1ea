CAR_DIR := dv/targets/carrier
CAR_BUILD := build/tgt-carrier
CAR_STIM := $(CAR_BUILD)/stim
CAR_LOGS := $(CAR_BUILD)/logs
CAR_TB := $(CAR_BUILD)/tb-n8/Vpzl_tb_top
CAR_PROBE := $(CAR_BUILD)/pzl_probe
CAR_PY := $(TB_PYTHON) $(CAR_DIR)/pzl_carrier.py --build $(CAR_BUILD) --tb $(CAR_TB) --probe $(CAR_PROBE)
CAR_DEPS := $(CAR_TB) $(CAR_PROBE) $(CAR_DIR)/pzl_carrier.py $(CAR_DIR)/pzl_truth.py dv/gen/pzl_gen.py

.PHONY: tgt-carrier-build tgt-carrier-loss tgt-carrier-loss-mum1 tgt-carrier-lock tgt-carrier-onset tgt-carrier-all \
  tgt-lock-short tgt-switch tgt-slip tgt-estimator tgt-llr tgt-dr22

# a private testbench binary, so that long measurements never race a rebuild of build/tb-n8
$(CAR_TB): $(TB_SOURCES) $(TB_MODEL_SRC) $(wildcard dv/model/*.h) $(TB_DUT_DEPS) $(TB_DUT_F)
	@mkdir -p $(CAR_BUILD)/tb-n8
	$(TB_VERILATOR) $(TB_FLAGS) -GNUM_CARRIERS=8 -Mdir $(CAR_BUILD)/tb-n8 -o Vpzl_tb_top \
	  -f $(TB_DUT_F) $(TB_SOURCES) $(TB_MODEL_SRC)

$(CAR_PROBE): $(CAR_DIR)/pzl_probe.cpp dv/model/pzl_model.cpp dv/model/pzl_model_datapath.cpp \
  $(wildcard dv/model/*.h)
	@mkdir -p $(CAR_BUILD)
	g++ -O2 -std=c++17 -Wall -Idv/model $(filter %.cpp,$^) -o $@

tgt-carrier-build: $(CAR_DEPS)

# built once before the tests run in parallel
TEST_PREREQS += $(CAR_TB) $(CAR_PROBE)

# checks inside make test, each on one core
tgt-lock-short: $(CAR_DEPS)
	$(CAR_PY) lock --seeds 1 --tag short

tgt-switch: $(CAR_DEPS)
	$(CAR_PY) switch

tgt-slip: $(CAR_DEPS)
	$(CAR_PY) slip

tgt-estimator: $(CAR_DEPS)
	$(CAR_PY) estimator

tgt-llr: $(CAR_DEPS)
	$(CAR_PY) llr

tgt-dr22: $(CAR_DEPS) $(CAR_DIR)/cases/dr22_apsk.json
	$(CAR_PY) dr22 --seeds 1,2,3,4

# statistical measurements, outside make test
tgt-carrier-loss: $(CAR_DEPS)
	$(CAR_PY) loss

# the same curves with the mu = -1 detector, the setting for PSK at small roll-off
tgt-carrier-loss-mum1: $(CAR_DEPS)
	$(CAR_PY) loss --case loss_8psk_mum1

# 64 trials for each mu
tgt-carrier-lock: $(CAR_DEPS)
	$(CAR_PY) lock --seeds 1,2,3,4,5,6,7,8 --mu 1,0,-1 --tag full

tgt-carrier-onset: $(CAR_DEPS)
	$(CAR_PY) onset

tgt-carrier-all: tgt-carrier-loss tgt-carrier-lock tgt-carrier-onset tgt-switch tgt-slip \
  tgt-estimator tgt-llr tgt-dr22

# implementation loss in steps on the model, outside make test
LOSS_PROBE := $(CAR_BUILD)/pzl_loss_probe
LOSS_STEPS_ARGS ?=

.PHONY: tgt-loss-steps

$(LOSS_PROBE): $(CAR_DIR)/pzl_loss_probe.cpp dv/model/pzl_model.cpp dv/model/pzl_model_datapath.cpp \
  $(wildcard dv/model/*.h)
	@mkdir -p $(CAR_BUILD)
	g++ -O2 -std=c++17 -Wall -Idv/model $(filter %.cpp,$^) -o $@

tgt-loss-steps: $(LOSS_PROBE) $(CAR_DIR)/pzl_loss_steps.py $(CAR_DIR)/pzl_truth.py dv/gen/pzl_gen.py \
  $(CAR_DIR)/cases/loss_steps.json
	$(TB_PYTHON) $(CAR_DIR)/pzl_loss_steps.py --build $(CAR_BUILD)/loss-steps --probe $(LOSS_PROBE) \
	  $(LOSS_STEPS_ARGS)
