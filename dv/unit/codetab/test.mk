UNIT_TESTS += codetab
codetab_TOP      := tb_codetab
codetab_SEEDS    := 1 2 3
codetab_PRE      := codetab-vectors
codetab_PLUSARGS  = +vectors=$(CODETAB_VECTORS)/codetab.vec

# ============================================================================
# Encodable flags and solve constants from the fixed-point model
# ============================================================================
CODETAB_GEN     := dv/unit/codetab/gen_codetab_vectors.py
CODETAB_VECTORS := $(BUILD)/codetab/vectors

.PHONY: codetab-vectors
codetab-vectors: $(CODETAB_VECTORS)/codetab.vec

$(CODETAB_VECTORS)/codetab.vec: $(CODETAB_GEN) $(wildcard dv/model/bxbmodel/*.py) \
                                $(wildcard dv/tests/cases/*.code)
	@mkdir -p $(CODETAB_VECTORS)
	$(PYTHON) $(CODETAB_GEN) --out $(CODETAB_VECTORS) > $(CODETAB_VECTORS)/gen.log 2>&1 \
	  || { echo "FAIL code-table vectors ($(CODETAB_VECTORS)/gen.log)"; exit 1; }
