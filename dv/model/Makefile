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

clean:
	rm -f $(BUILD)/*.o $(BUILD)/pzl_model_main $(BUILD)/pzl_model_selftest

.PHONY: all selftest clean
