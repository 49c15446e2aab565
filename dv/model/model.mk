# ============================================================================
# model.mk : fixed-point model targets, run from the repository root
# ============================================================================

PYTHON      ?= python3
MODEL_DIR   := dv/model
MODEL_BUILD := build/model

# Worker processes of the accuracy runs; the sweep takes four of its own
MODEL_WORKERS ?= 2

.PHONY: model-test model-vectors model-codes model-sweep model-sweep-mm model-fer \
        model-fer-mm model-bench

# Self-tests
model-test:
	$(PYTHON) -m pytest -q $(MODEL_DIR)/tests

# Frame vectors and traces for the testbenches, EMS and min-max jobs
model-vectors:
	$(PYTHON) $(MODEL_DIR)/gen_vectors.py --out $(MODEL_BUILD)/vectors
	$(PYTHON) $(MODEL_DIR)/gen_vectors.py --min-max --out $(MODEL_BUILD)/vectors

# Code definitions
model-codes:
	$(PYTHON) dv/tests/cases/gen_codes.py

# Offset sweeps, each rewrites its bank of the RTL reset tables
model-sweep:
	$(PYTHON) $(MODEL_DIR)/offset_sweep.py

model-sweep-mm:
	$(PYTHON) $(MODEL_DIR)/offset_sweep.py --min-max

# Accuracy target, outside CI
model-fer:
	mkdir -p $(MODEL_BUILD)
	$(PYTHON) $(MODEL_DIR)/fer_target.py --workers $(MODEL_WORKERS) > $(MODEL_BUILD)/fer_target.log; \
	  status=$$?; cat $(MODEL_BUILD)/fer_target.log; exit $$status

# Min-max accuracy target and the gap to EMS, outside CI
model-fer-mm:
	mkdir -p $(MODEL_BUILD)
	$(PYTHON) $(MODEL_DIR)/fer_target.py --min-max --gap --workers $(MODEL_WORKERS) \
	  > $(MODEL_BUILD)/fer_target_mm.log; \
	  status=$$?; cat $(MODEL_BUILD)/fer_target_mm.log; exit $$status

# Model rate on 3,000 reference frames
model-bench:
	$(PYTHON) $(MODEL_DIR)/fer_target.py --bench 2.7 --frames 3000 --workers $(MODEL_WORKERS)
