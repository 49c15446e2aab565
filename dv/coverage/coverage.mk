# ============================================================================
# coverage.mk : merged line, branch and cover point coverage
# ============================================================================

COV_DIR        := $(BUILD)/coverage
COV_EXCLUDE    := dv/coverage/exclusions.txt
COV_POINTS     := dv/coverage/cover_points.txt
# Each file of COV_SOURCES must reach COV_MIN percent of its lines and of its
# branches, not counting what an exclusion names with its reason
COV_MIN        ?= 90
COV_SOURCES    := $(sort $(wildcard rtl/*.sv rtl/macros/*.sv))

# The Verilator test builds carry the coverage counters (VERILATOR_COV), so
# this target only runs the tests and merges what each run wrote. Every test
# with a Verilator build takes part, the top-level ones at the reduced
# configuration of their own runs.
COV_TESTS      ?= $(foreach test,$(UNIT_TESTS),$(if $($(test)_VREFUSE),,$(test)))
COV_RUN_NAMES  := $(foreach test,$(COV_TESTS),$(foreach seed,$(call unit_vseeds,$(test)),$(test)/verilator-$(seed)))
COV_RUNS       := $(foreach test,$(COV_TESTS),$(foreach seed,$(call unit_vseeds,$(test)),vrun-$(test)-$(seed)))

# A run that failed fails the target unless it is a known failure, whose
# counts still take part where it wrote them. A known failure that stopped on
# its error writes no counts and is named in the output and left out. Any
# other missing database fails the target, because the merge would then be
# incomplete.
.PHONY: coverage
coverage: $(COV_RUNS)
	@mkdir -p $(COV_DIR)
	@bad=0; data=""; \
	for run in $(COV_RUN_NAMES); do \
	  status=$$(cat $(BUILD)/test/$$run.status 2>/dev/null); known=0; \
	  if grep -qx "$$run" <(sed 's/[[:space:]]*#.*//' $(KNOWN_FAILURES)); then known=1; fi; \
	  if [[ "$$status" != PASS && $$known -eq 0 ]]; then \
	    echo "coverage: run $$run failed ($(BUILD)/test/$$run.log)"; bad=1; fi; \
	  if [[ -s $(BUILD)/test/$$run.dat ]]; then data="$$data $(BUILD)/test/$$run.dat"; \
	  elif [[ "$$status" != PASS && $$known -eq 1 ]]; then \
	    echo "coverage: known failure $$run wrote no counts and is left out"; \
	  else echo "coverage: $(BUILD)/test/$$run.dat is missing"; bad=1; fi; \
	done; \
	verilator_coverage --write $(COV_DIR)/merged.dat $$data > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; exit 1; }; \
	rc=0; $(PYTHON) dv/coverage/report.py --data $(COV_DIR)/merged.dat --exclude $(COV_EXCLUDE) \
	  --points $(COV_POINTS) --sources "$(COV_SOURCES)" --min $(COV_MIN) \
	  --out $(COV_DIR)/report.txt || rc=1; \
	[[ $$bad -eq 0 && $$rc -eq 0 ]]
