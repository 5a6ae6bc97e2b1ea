PZL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# one configuration for the top and for every unit on its own
SYN_TOP ?= pzl_demod
SYN_CARRIERS ?= 32

export PLATFORM = asap7
export DESIGN_NAME = $(SYN_TOP)
export DESIGN_NICKNAME = pzl_demod
export FLOW_VARIANT = $(SYN_TOP)_n$(SYN_CARRIERS)

export VERILOG_FILES = $(addprefix $(PZL_ROOT)/,$(shell grep -hv '^[-+]' $(PZL_ROOT)/rtl/pzl_demod.f))
export VERILOG_INCLUDE_DIRS = $(PZL_ROOT)/rtl/include
export VERILOG_TOP_PARAMS = NUM_CARRIERS $(SYN_CARRIERS)
export SDC_FILE = $(PZL_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# adders stay kogge-stone carry logic for abc instead of the platform full-adder cells
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC

# register file tiles for pzl_ram_1r1w
PZL_TILES = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach tile,$(PZL_TILES),$(FLOW_HOME)/platforms/asap7/lef/$(tile).lef)
export ADDITIONAL_LIBS = $(foreach tile,$(PZL_TILES),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(tile).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# the limit is raised so that the 1024-entry sine ROMs can become logic, and
# syn/check.py still fails any writable array above 4,096 bits
export SYNTH_MEMORY_MAX_BITS = 16384

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

export NUM_CORES ?= $(shell nproc)
export TMPDIR = /tmp
