UNIT_TESTS += enc
enc_TOP   := tb_enc
enc_SEEDS := 1 2
enc_PRE   := enc-vectors

# ============================================================================
# Vectors from the fixed-point model
# ============================================================================
ENC_GEN     := dv/unit/enc/gen_enc_vectors.py
ENC_INPUTS  := $(ENC_GEN) dv/tests/cases/gen_codes.py $(wildcard dv/model/bxbmodel/*.py) \
               $(wildcard dv/tests/cases/*.code)
ENC_VECTORS := $(BUILD)/enc/vectors

.PHONY: enc-vectors
enc-vectors: $(ENC_VECTORS)/enc.vec

$(ENC_VECTORS)/enc.vec: $(ENC_INPUTS)
	@mkdir -p $(ENC_VECTORS)
	$(PYTHON) $(ENC_GEN) --out $(ENC_VECTORS) > $(ENC_VECTORS)/gen.log 2>&1 \
	  || { echo "FAIL encoder vectors ($(ENC_VECTORS)/gen.log)"; exit 1; }
