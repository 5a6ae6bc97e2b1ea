POWER_CORES ?= $(shell n=$$(nproc); if [ $$n -gt 4 ]; then echo 4; else echo $$n; fi)

.PHONY: power

# POWER_NETLIST=<netlist> skips synthesis and measures that netlist, and
# POWER_DIR=<folder> moves the outputs out of build/power
power:
	syn/power/run.sh $(POWER_CORES)
