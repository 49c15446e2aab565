# ============================================================================
# coverage.mk : line, branch and cover point coverage in Verilator
# ============================================================================

COV_DIR        := $(BUILD)/coverage
COV_EXCLUDE    := dv/coverage/exclusions.txt
COV_POINTS     := dv/coverage/cover_points.txt
COV_MIN        ?= 90
# Coverage counters inside assertion expressions trip this warning only
COV_FLAGS      := --coverage-line --coverage-user -Wno-SIDEEFFECT

# Every test with a Verilator build takes part, the top-level ones at the
# reduced configuration of their own runs
COV_TESTS      ?= $(foreach test,$(UNIT_TESTS),$(if $($(test)_VREFUSE),,$(test)))
COV_BUILDS     := $(sort $(foreach test,$(COV_TESTS),$(call unit_vbuild,$(test))))

cov_bdir = $(COV_DIR)/$(1)

define cov_build_rules
.PHONY: cov-build-$(1)
cov-build-$(1): $($(1)_PRE)
	@mkdir -p $(call cov_bdir,$(1))
	@rm -f $(call cov_bdir,$(1))/sim
	@$(VERILATOR_TEST) $(COV_FLAGS) $($(1)_VDEFINES) -f $(call unit_list,$(1)) --top-module $($(1)_TOP) \
	  --Mdir $(call cov_bdir,$(1))/obj -o ../sim > $(call cov_bdir,$(1))/build.log 2>&1 \
	  || echo "FAIL coverage build $(1) ($(call cov_bdir,$(1))/build.log)"
endef

define cov_run_rules
.PHONY: cov-run-$(1)-$(2)
cov-run-$(1)-$(2): cov-build-$(call unit_vbuild,$(1))
	@mkdir -p $(COV_DIR)/runs
	@rm -f $(COV_DIR)/runs/$(1)-$(2).dat
	@rc=0; if [[ -x $(call cov_bdir,$(call unit_vbuild,$(1)))/sim ]]; then \
	  timeout $(RUN_TIMEOUT) $(call cov_bdir,$(call unit_vbuild,$(1)))/sim $(VERILATOR_RAND) +verilator+seed+$(2) \
	  +verilator+coverage+file+$(COV_DIR)/runs/$(1)-$(2).dat $($(1)_PLUSARGS) \
	  > $(COV_DIR)/runs/$(1)-$(2).log 2>&1 || rc=$$$$?; \
	else rc=1; fi; \
	if [[ $$$$rc -eq 0 ]] && grep -q '^PASS' $(COV_DIR)/runs/$(1)-$(2).log; then echo "PASS coverage run $(1) seed $(2)"; \
	else echo "FAIL coverage run $(1) seed $(2) ($(COV_DIR)/runs/$(1)-$(2).log)"; fi
endef

$(foreach build,$(COV_BUILDS),$(eval $(call cov_build_rules,$(build))))
$(foreach test,$(COV_TESTS),$(foreach seed,$($(test)_SEEDS),$(eval $(call cov_run_rules,$(test),$(seed)))))

COV_RUNS := $(foreach test,$(COV_TESTS),$(foreach seed,$($(test)_SEEDS),cov-run-$(test)-$(seed)))

# A run that failed still adds its counts; the test target reports the failure.
# A missing database fails the report, because the merge is then incomplete.
.PHONY: coverage
coverage: $(COV_RUNS)
	@expected="$(foreach test,$(COV_TESTS),$(foreach seed,$($(test)_SEEDS),$(COV_DIR)/runs/$(test)-$(seed).dat))"; \
	missing=0; for f in $$expected; do [[ -s $$f ]] || { echo "coverage: $$f is missing"; missing=1; }; done; \
	verilator_coverage --write $(COV_DIR)/merged.dat $$(ls $$expected 2>/dev/null) > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; exit 1; }; \
	$(PYTHON) dv/coverage/report.py --data $(COV_DIR)/merged.dat --exclude $(COV_EXCLUDE) \
	  --points $(COV_POINTS) --min $(COV_MIN) --out $(COV_DIR)/report.txt; rc=$$?; \
	[[ $$missing -eq 0 && $$rc -eq 0 ]]
