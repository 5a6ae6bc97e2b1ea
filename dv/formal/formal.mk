SBY ?= sby
FORMAL_DIR := build/formal
FORMAL_JOBS ?= 2

FORMAL_CTX_TASKS := sequence fifo_read drop_flag drop_count content no_drop fifo_cover \
	pending_idle pending_marked pending_drain
FORMAL_ISO_TASKS := iso_beats iso_config iso_cover
FORMAL_RUNS := cone $(addprefix ctx-,$(FORMAL_CTX_TASKS)) $(addprefix iso-,$(FORMAL_ISO_TASKS))

# inputs allowed in the cone of the output beats of pzl_ctx
FORMAL_BEAT_INPUTS := clk rst_n m_axis_tready dmp_valid dmp_slot dmp_llr dmp_hard dmp_mod dmp_tlock dmp_clock

.PHONY: formal formal-clean $(addprefix formal-,$(FORMAL_RUNS))

formal:
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_RUNS)) || true
	@sh dv/formal/pzl_formal_report.sh $(FORMAL_DIR) $(FORMAL_RUNS)

# the quiet-bus proofs rely on the beats not depending on the bus
formal-cone:
	@mkdir -p $(FORMAL_DIR)/cone
	@if $(YOSYS) -q -l $(FORMAL_DIR)/cone/yosys.log -p 'read_slang --no-synthesis-define -f rtl/pzl_demod.f \
	  $(TECH_FILES) -G NUM_CARRIERS=8 --top pzl_ctx; prep -top pzl_ctx; flatten; \
	  select -set cone w:m_axis_tdata w:m_axis_tvalid %u %ci*; \
	  select -assert-none @cone i:* %i $(addprefix i:,$(FORMAL_BEAT_INPUTS)) %d' > /dev/null 2>&1; then \
	  echo "PASS" > $(FORMAL_DIR)/cone/status; \
	elif grep -q "Assertion failed" $(FORMAL_DIR)/cone/yosys.log; then \
	  echo "FAIL" > $(FORMAL_DIR)/cone/status; \
	fi

formal-ctx-%:
	@cd dv/formal && timeout 900 $(SBY) -f -d ../../$(FORMAL_DIR)/ctx-$* pzl_ctx_seq.sby $* \
	  > ../../$(FORMAL_DIR)/ctx-$*.log 2>&1 || true

formal-iso-%:
	@cd dv/formal && timeout 900 $(SBY) -f -d ../../$(FORMAL_DIR)/iso-$* pzl_ctx_iso.sby $* \
	  > ../../$(FORMAL_DIR)/iso-$*.log 2>&1 || true

formal-clean:
	rm -rf $(FORMAL_DIR)
