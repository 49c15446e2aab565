UNIT_TESTS += enc
enc_TOP   := tb_enc
enc_SEEDS := 1 2
enc_PRE   := enc-vectors
# Vectors of the build in use, not those of the default build folder
enc_PLUSARGS = +vectors=$(ENC_VECTORS)/enc.vec

# ============================================================================
# Vectors from the fixed-point model
# ============================================================================
ENC_GEN     := dv/unit/enc/gen_enc_vectors.py
ENC_INPUTS  := $(ENC_GEN) dv/tests/cases/gen_codes.py $(wildcard dv/model/bxbmodel/*.py) \
               $(wildcard dv/tests/cases/*.code)
ENC_VECTORS := $(BUILD)/enc/vectors

.PHONY: enc-vectors enc-long
enc-vectors: $(ENC_VECTORS)/enc.vec

$(ENC_VECTORS)/enc.vec: $(ENC_INPUTS)
	@mkdir -p $(ENC_VECTORS)
	$(PYTHON) $(ENC_GEN) --out $(ENC_VECTORS) > $(ENC_VECTORS)/gen.log 2>&1 \
	  || { echo "FAIL encoder vectors ($(ENC_VECTORS)/gen.log)"; exit 1; }

$(ENC_VECTORS)/enc_long.vec: $(ENC_INPUTS)
	@mkdir -p $(ENC_VECTORS)
	$(PYTHON) $(ENC_GEN) --set long --out $(ENC_VECTORS) > $(ENC_VECTORS)/gen_long.log 2>&1 \
	  || { echo "FAIL encoder vectors ($(ENC_VECTORS)/gen_long.log)"; exit 1; }

# 32 codes of random shape and the code files, outside CI
enc-long: $(ENC_VECTORS)/enc_long.vec
	@mkdir -p $(BUILD)/test/enc
	@rc=0; $(call sim_run,dv/unit/enc/enc.f,tb_enc,1,tb_enc.dut,+vectors=$<) \
	  > $(BUILD)/test/enc/long.log 2>&1 || rc=$$?; \
	if [[ $$rc -eq 0 ]] && grep -q '^PASS' $(BUILD)/test/enc/long.log; then echo "PASS enc-long"; \
	else echo "FAIL enc-long ($(BUILD)/test/enc/long.log)"; exit 1; fi
