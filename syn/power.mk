POWER_CORES ?= 2

.PHONY: power

# POWER_NETLIST=<netlist> skips synthesis and measures that netlist,
# POWER_CARRIERS gives its carrier count if it is not the large build, and
# POWER_DIR=<folder> moves the outputs out of build/power
power:
	syn/power/run.sh $(POWER_CORES)
