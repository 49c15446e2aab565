# ============================================================================
# formal.mk : SymbiYosys proofs
# ============================================================================

SBY           ?= sby
FORMAL_DIR    := $(BUILD)/formal
# Job NAME runs dv/formal/NAME.sby; JOB:TASK runs one task of it
FORMAL_JOBS   := ecn:prove ecn:bmc rings:fetch rings:cpl rings:jobs

formal_file    = dv/formal/$(firstword $(subst :, ,$(1))).sby
formal_task    = $(word 2,$(subst :, ,$(1)))
formal_name    = $(subst :,-,$(1))

# Only a proof or a bounded check that ends in PASS counts; a time-out, an
# undecided engine or a missing tool fails the job.
define formal_rules
.PHONY: formal-$(call formal_name,$(1))
formal-$(call formal_name,$(1)):
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$(call formal_name,$(1))
	@start=$$$$(date +%s); rc=0; \
	$(SBY) -f -d $(FORMAL_DIR)/$(call formal_name,$(1)) $(call formal_file,$(1)) $(call formal_task,$(1)) \
	  > $(FORMAL_DIR)/$(call formal_name,$(1)).log 2>&1 || rc=$$$$?; \
	secs=$$$$(( $$$$(date +%s) - start )); \
	if [[ $$$$rc -eq 0 ]] && grep -q 'DONE (PASS' $(FORMAL_DIR)/$(call formal_name,$(1)).log; then \
	  echo "PASS formal $(call formal_name,$(1)) ($$$${secs} s)"; \
	else echo "FAIL formal $(call formal_name,$(1)) ($$$${secs} s, $(FORMAL_DIR)/$(call formal_name,$(1)).log)"; \
	  grep -E 'failed assertion|DONE' $(FORMAL_DIR)/$(call formal_name,$(1)).log | tail -4; exit 1; fi
endef

$(foreach job,$(FORMAL_JOBS),$(eval $(call formal_rules,$(job))))

.PHONY: formal
formal: $(foreach job,$(FORMAL_JOBS),formal-$(call formal_name,$(job)))
