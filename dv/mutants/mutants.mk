# ============================================================================
# mutants.mk : runs of the mutant table against the named tests
# ============================================================================

MUTANT_TABLE   := dv/mutants/mutants.tsv
MUTANT_DIR     := $(BUILD)/mutants
MUTANT_TIMEOUT ?= 900
# A run ends at its tenth assertion error, and a top-level run at its first
# mismatch, so that a mutant that floods the log stops in seconds
MUTANT_ERROR_LIMIT ?= 10
MUTANT_PLUSARGS    ?= +stop_after_errors=1
EQY            ?= eqy
EQY_JOBS       ?= 2
SBY            ?= sby
# Wall time and memory of one proof step; past either the proof fails
MUTANT_PROOF_TIMEOUT ?= 1800
MUTANT_PROOF_GB      ?= $(EQUIV_RSS_GB)

# Units whose own tests pass; only their rows run in make mutants
MUTANT_UNITS ?= cnp codetab dec dma enc intrinsic msgmem perm prims ratemat regs sched top vnu

# One word per row, ID:UNIT:TEST. Rows proved equivalent or waived are not
# simulated, because they survive by definition; the summary lists them.
MUTANT_ROWS   := $(shell awk -F'\t' 'NR > 1 { print $$1 ":" $$2 ":" $$8 ":" ($$9 == "equivalent" || $$9 == "waived" ? "aside" : "run") }' $(MUTANT_TABLE))
mutant_field   = $(word $(2),$(subst :, ,$(1)))
MUTANT_RUN    := $(foreach row,$(MUTANT_ROWS),$(if $(filter run,$(call mutant_field,$(row),4)),$(row)))
MUTANT_IDS    := $(foreach row,$(MUTANT_RUN),$(call mutant_field,$(row),1))
MUTANT_CI_IDS := $(foreach row,$(MUTANT_RUN), \
                   $(if $(filter $(call mutant_field,$(row),2),$(MUTANT_UNITS)),$(call mutant_field,$(row),1)))

# A row is killed by the first seed whose run fails, the testbench's cycle
# watchdog and the error limit included. A refused build, a wall-clock time-out or a run that
# did not start is never a kill.
# $(call mutant_rules,ID,TEST)
define mutant_rules
.PHONY: mutant-$(1)
mutant-$(1): $($(2)_PRE)
	@$(PYTHON) dv/mutants/run.py prepare $(1) $(call unit_list,$(2)) $(MUTANT_DIR)/$(1) > /dev/null
	@outcome=survived; \
	for seed in $($(2)_SEEDS); do \
	  log=$(MUTANT_DIR)/$(1)/sim-$$$$seed.log; status=$(MUTANT_DIR)/$(1)/sim-$$$$seed.status; rc=0; \
	  timeout $(MUTANT_TIMEOUT) $(call sim_run,$(MUTANT_DIR)/$(1)/files.f,$($(2)_TOP),$$$$seed,$(call unit_scope,$(2)),$($(2)_PLUSARGS) $(MUTANT_PLUSARGS) $(call sim_error_limit,$(MUTANT_ERROR_LIMIT)) $(call sim_status,$$$$status)) \
	    > $$$$log 2>&1 || rc=$$$$?; \
	  if [[ $$$$rc -eq 124 ]]; then outcome="timed out"; break; \
	  elif $(call sim_refused,$$$$status); then outcome="not built"; break; \
	  elif ! $(call sim_ran,$$$$status); then outcome="no run"; break; \
	  elif [[ $$$$rc -ne 0 ]] || ! grep -q '^PASS' $$$$log; then outcome=killed; break; fi; \
	done; \
	echo "$$$$outcome" > $(MUTANT_DIR)/$(1)/outcome; \
	echo "mutant $(1) $(2) seed $$$$seed: $$$$outcome"
endef

$(foreach row,$(MUTANT_ROWS),$(eval $(call mutant_rules,$(call mutant_field,$(row),1),$(call mutant_field,$(row),3))))

# Equivalence proofs, outside CI because some take minutes
MUTANT_PROOFS := $(basename $(notdir $(wildcard dv/mutants/proofs/*.eqy)))

# A proof passes only when eqy proves the designs equivalent and, where the
# row has an ID.sby for the bound it relies on, every task of it ends in PASS.
# $(call proof_rules,ID,TEST)
define proof_rules
.PHONY: mutant-proof-$(1)
mutant-proof-$(1):
	@$(PYTHON) dv/mutants/run.py prepare $(1) $(call unit_list,$(2)) $(MUTANT_DIR)/$(1) > /dev/null
	@ulimit -v $$$$(( $(MUTANT_PROOF_GB) * 1048576 )); \
	timeout $(MUTANT_PROOF_TIMEOUT) $(EQY) -f -j $(EQY_JOBS) -d $(MUTANT_DIR)/$(1)/eqy dv/mutants/proofs/$(1).eqy > $(MUTANT_DIR)/$(1)/eqy.log 2>&1 \
	  && grep -q 'DONE (PASS' $(MUTANT_DIR)/$(1)/eqy.log \
	  || { tail -5 $(MUTANT_DIR)/$(1)/eqy.log; echo "mutant $(1): not proved ($(MUTANT_DIR)/$(1)/eqy.log)"; exit 1; }
ifneq ($(wildcard dv/mutants/proofs/$(1).sby),)
	@for task in $$$$(awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print $$$$1 }' dv/mutants/proofs/$(1).sby); do \
	  log=$(MUTANT_DIR)/$(1)/sby-$$$$task.log; \
	  ( ulimit -v $$$$(( $(MUTANT_PROOF_GB) * 1048576 )); \
	    timeout $(MUTANT_PROOF_TIMEOUT) $(SBY) -f -d $(MUTANT_DIR)/$(1)/sby-$$$$task dv/mutants/proofs/$(1).sby $$$$task ) > $$$$log 2>&1 \
	    && grep -q 'DONE (PASS' $$$$log \
	    || { tail -5 $$$$log; echo "mutant $(1): bound $$$$task not proved ($$$$log)"; exit 1; }; \
	done
endif
	@echo "mutant $(1): proved equivalent"
endef

$(foreach row,$(MUTANT_ROWS),$(if $(filter $(call mutant_field,$(row),1),$(MUTANT_PROOFS)), \
  $(eval $(call proof_rules,$(call mutant_field,$(row),1),$(call mutant_field,$(row),3)))))

.PHONY: mutants mutants-all mutants-record mutant-proofs
mutants: $(addprefix mutant-,$(MUTANT_CI_IDS))
	@$(PYTHON) dv/mutants/run.py summary $(MUTANT_DIR) $(MUTANT_UNITS)

mutants-all: $(addprefix mutant-,$(MUTANT_IDS))
	@$(PYTHON) dv/mutants/run.py summary $(MUTANT_DIR) $(sort $(foreach row,$(MUTANT_ROWS),$(call mutant_field,$(row),2)))

mutant-proofs: $(addprefix mutant-proof-,$(MUTANT_PROOFS))

# Writes the outcomes of the last run into the table's outcome column
mutants-record:
	@$(PYTHON) dv/mutants/run.py record $(MUTANT_DIR)
