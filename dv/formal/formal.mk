SBY ?= sby
FORMAL_DIR := build/formal
# sby runs one solver each, so the runs fill the cores up to six at a time
FORMAL_JOBS ?= $(shell n=$$(nproc 2>/dev/null || echo 2); if [ $$n -gt 6 ]; then echo 6; else echo $$n; fi)

FORMAL_CTX_TASKS := fifo content drop_count fifo_cover
FORMAL_ISO_TASKS := beats config tracked cover
FORMAL_COMMIT_TASKS := commit_drain_cover shadow commit commit_cover shadow_cover
FORMAL_SPACING_TASKS := ingress mf ingress_cover mf_cover
FORMAL_RMW_TASKS := interp cpr demap ted interp_cover cpr_cover demap_cover ted_cover
FORMAL_EGRESS_TASKS := fifo no_drop content cover wrap_cover
FORMAL_ISO_FRONT_TASKS := ingress mf ingress_cover
FORMAL_ISO_MID_TASKS := interp ted interp_cover ted_cover
FORMAL_ISO_BACK_TASKS := load
FORMAL_RUNS := cone $(addprefix commit-,$(FORMAL_COMMIT_TASKS)) \
               $(addprefix spacing-,$(FORMAL_SPACING_TASKS)) $(addprefix rmw-,$(FORMAL_RMW_TASKS)) \
               $(addprefix ctx-,$(FORMAL_CTX_TASKS)) $(addprefix iso-,$(FORMAL_ISO_TASKS)) \
               $(addprefix egress-,$(FORMAL_EGRESS_TASKS)) $(addprefix isofront-,$(FORMAL_ISO_FRONT_TASKS)) \
               $(addprefix isomid-,$(FORMAL_ISO_MID_TASKS)) $(addprefix isoback-,$(FORMAL_ISO_BACK_TASKS))

# inputs allowed in the cone of the output beats of pzl_ctx
FORMAL_BEAT_INPUTS := clk rst_n m_axis_tready dmp_valid dmp_slot dmp_llr dmp_hard dmp_mod dmp_tlock dmp_clock

.PHONY: formal formal-clean formal-cone

formal:
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_RUNS)) || true
	@sh dv/formal/pzl_formal_report.sh $(FORMAL_DIR) $(SBY) $(FORMAL_RUNS)

# the quiet-bus proofs rely on the beats not depending on the bus
FORMAL_CONE_READ = read_slang --no-synthesis-define -f rtl/pzl_demod.f $(TECH_FILES) -G NUM_CARRIERS=8 --top pzl_ctx
FORMAL_CONE_SELECT = select -set cone w:m_axis_tdata w:m_axis_tvalid %u %ci*
FORMAL_CONE_CHECK = select -assert-none @cone i:* %i $(foreach port,$(FORMAL_BEAT_INPUTS),i:$(port) %d)

formal-cone:
	@mkdir -p $(FORMAL_DIR)/cone
	@if $(YOSYS) -q -l $(FORMAL_DIR)/cone/yosys.log \
	  -p '$(FORMAL_CONE_READ); prep -top pzl_ctx; flatten; $(FORMAL_CONE_SELECT); $(FORMAL_CONE_CHECK)' \
	  > /dev/null 2>&1; then \
	  echo "PASS" > $(FORMAL_DIR)/cone/status; \
	elif grep -q "Assertion failed" $(FORMAL_DIR)/cone/yosys.log; then \
	  echo "FAIL" > $(FORMAL_DIR)/cone/status; \
	fi

formal-commit-%:
	@cd dv/formal && timeout 900 $(SBY) -f -d ../../$(FORMAL_DIR)/commit-$* pzl_ctx_commit.sby $* \
	  > ../../$(FORMAL_DIR)/commit-$*.log 2>&1 || true

formal-spacing-%:
	@cd dv/formal && timeout 900 $(SBY) -f -d ../../$(FORMAL_DIR)/spacing-$* pzl_spacing.sby $* \
	  > ../../$(FORMAL_DIR)/spacing-$*.log 2>&1 || true

formal-rmw-%:
	@cd dv/formal && timeout 900 $(SBY) -f -d ../../$(FORMAL_DIR)/rmw-$* pzl_unit_spacing.sby $* \
	  > ../../$(FORMAL_DIR)/rmw-$*.log 2>&1 || true

formal-egress-%:
	@cd dv/formal && timeout 900 $(SBY) -f -d ../../$(FORMAL_DIR)/egress-$* pzl_ctx_egress.sby $* \
	  > ../../$(FORMAL_DIR)/egress-$*.log 2>&1 || true

formal-ctx-%:
	@cd dv/formal && timeout 900 $(SBY) -f -d ../../$(FORMAL_DIR)/ctx-$* pzl_ctx_seq.sby $* \
	  > ../../$(FORMAL_DIR)/ctx-$*.log 2>&1 || true

formal-iso-%:
	@cd dv/formal && timeout 900 $(SBY) -f -d ../../$(FORMAL_DIR)/iso-$* pzl_ctx_iso.sby $* \
	  > ../../$(FORMAL_DIR)/iso-$*.log 2>&1 || true

formal-isofront-%:
	@cd dv/formal && timeout 900 $(SBY) -f -d ../../$(FORMAL_DIR)/isofront-$* pzl_iso_front.sby $* \
	  > ../../$(FORMAL_DIR)/isofront-$*.log 2>&1 || true

formal-isomid-%:
	@cd dv/formal && timeout 900 $(SBY) -f -d ../../$(FORMAL_DIR)/isomid-$* pzl_iso_mid.sby $* \
	  > ../../$(FORMAL_DIR)/isomid-$*.log 2>&1 || true

formal-isoback-%:
	@cd dv/formal && timeout 900 $(SBY) -f -d ../../$(FORMAL_DIR)/isoback-$* pzl_iso_back.sby $* \
	  > ../../$(FORMAL_DIR)/isoback-$*.log 2>&1 || true

formal-clean:
	rm -rf $(FORMAL_DIR)
