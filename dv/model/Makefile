ROOT := $(abspath ../..)
BUILD ?= $(ROOT)/build/model
CXX ?= g++
CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra

MODEL_SOURCES := pzl_model.cpp pzl_model_datapath.cpp
MODEL_HEADERS := pzl_model.h pzl_model_core.h

all: $(BUILD)/pzl_model_main $(BUILD)/pzl_model_selftest

$(BUILD)/%.o: %.cpp $(MODEL_HEADERS) | $(BUILD)
	$(CXX) $(CXXFLAGS) -c $< -o $@

$(BUILD)/pzl_model_main: $(BUILD)/pzl_model_main.o $(MODEL_SOURCES:%.cpp=$(BUILD)/%.o)
	$(CXX) $(CXXFLAGS) $^ -o $@

$(BUILD)/pzl_model_selftest: $(BUILD)/pzl_model_selftest.o $(MODEL_SOURCES:%.cpp=$(BUILD)/%.o)
	$(CXX) $(CXXFLAGS) $^ -o $@

selftest: $(BUILD)/pzl_model_selftest
	$(BUILD)/pzl_model_selftest

$(BUILD):
	mkdir -p $@

# memcheck run of the self-test and one top-level stream
VALGRIND ?= valgrind
PYTHON ?= python3
VALGRIND_BUILD := $(BUILD)/valgrind
VALGRIND_CASE := $(ROOT)/dv/tests/cases/random_mixed.json
VALGRIND_STIM := $(VALGRIND_BUILD)/random_mixed-n8
VALGRIND_RUN = $(VALGRIND) -q --error-exitcode=1 --leak-check=full

# built at -O1, the level at which the metrics' uninitialized read (since fixed) showed
VALGRIND_CXXFLAGS := -O1 -g -std=c++17 -Wall -Wextra

# pull_in and zero_carrier take about as long under memcheck as the rest of the self-test and the stream
VALGRIND_SPLIT := pull_in,zero_carrier

$(VALGRIND_BUILD)/%.o: %.cpp $(MODEL_HEADERS) | $(VALGRIND_BUILD)
	$(CXX) $(VALGRIND_CXXFLAGS) -c $< -o $@

$(VALGRIND_BUILD)/pzl_model_main: $(VALGRIND_BUILD)/pzl_model_main.o $(MODEL_SOURCES:%.cpp=$(VALGRIND_BUILD)/%.o)
	$(CXX) $(VALGRIND_CXXFLAGS) $^ -o $@

$(VALGRIND_BUILD)/pzl_model_selftest: $(VALGRIND_BUILD)/pzl_model_selftest.o \
  $(MODEL_SOURCES:%.cpp=$(VALGRIND_BUILD)/%.o)
	$(CXX) $(VALGRIND_CXXFLAGS) $^ -o $@

$(VALGRIND_STIM).bin: $(VALGRIND_CASE) $(ROOT)/dv/gen/pzl_gen.py | $(VALGRIND_BUILD)
	$(PYTHON) $(ROOT)/dv/gen/pzl_gen.py --case $(VALGRIND_CASE) --carriers 8 --out $(VALGRIND_STIM)

$(VALGRIND_BUILD):
	mkdir -p $@

valgrind: $(VALGRIND_BUILD)/pzl_model_main $(VALGRIND_BUILD)/pzl_model_selftest $(VALGRIND_STIM).bin
	@if ! command -v $(VALGRIND) > /dev/null; then echo "FAIL $(VALGRIND) not found"; exit 1; fi
	@cd $(VALGRIND_BUILD); \
	$(VALGRIND_RUN) ./pzl_model_selftest --only $(VALGRIND_SPLIT) > selftest_a.log 2>&1 & first=$$!; \
	$(VALGRIND_RUN) ./pzl_model_selftest --except $(VALGRIND_SPLIT) > selftest_b.log 2>&1; second=$$?; \
	$(VALGRIND_RUN) ./pzl_model_main --carriers 8 --regs $(VALGRIND_STIM).regs --stream $(VALGRIND_STIM).bin \
	  --quiet > stream.log 2>&1; stream=$$?; \
	wait $$first; first=$$?; \
	cat selftest_a.log selftest_b.log stream.log; \
	status=0; \
	for result in "self-test $(VALGRIND_SPLIT):$$first" "rest of the self-test:$$second" \
	  "random_mixed stream:$$stream"; do \
	  if [ "$${result##*:}" != 0 ]; then echo "FAIL valgrind, $${result%:*}, exit $${result##*:}"; status=1; fi; \
	done; \
	if [ $$status = 0 ]; then echo "PASS valgrind: the self-test and the random_mixed stream of 8 carriers"; fi; \
	exit $$status

clean:
	rm -f $(BUILD)/*.o $(BUILD)/pzl_model_main $(BUILD)/pzl_model_selftest
	rm -rf $(VALGRIND_BUILD)

.PHONY: all selftest valgrind clean
