UNIT_TESTS += dec
dec_TOP   := tb_dec
dec_SEEDS := 1 2 3
dec_PRE   := dec-vectors
# Vectors of the build in use, not those of the default build folder
dec_PLUSARGS = +vectors=$(DEC_VECTORS)/ci.vec

# Every seed in both, because the simulator alone builds this test
dec_PSEEDS := $(dec_SEEDS)
dec_VSEEDS := $(dec_SEEDS)

# ============================================================================
# Vectors from the fixed-point model
# ============================================================================
DEC_GEN     := dv/unit/dec/gen_dec_vectors.py
DEC_INPUTS  := $(DEC_GEN) $(wildcard dv/model/bxbmodel/*.py) $(wildcard dv/tests/cases/*.code) \
               rtl/bxb_offset_table_pkg.sv
DEC_VECTORS := $(BUILD)/dec/vectors

.PHONY: dec-vectors dec-long
dec-vectors: $(DEC_VECTORS)/ci.vec

$(DEC_VECTORS)/%.vec: $(DEC_INPUTS)
	@mkdir -p $(DEC_VECTORS)
	$(PYTHON) $(DEC_GEN) --quiet --set $* --out $(DEC_VECTORS)

# More frames of every test and the remaining codes, outside CI
dec-long: $(DEC_VECTORS)/long.vec
	@mkdir -p $(BUILD)/test/dec
	@rc=0; $(call sim_run,dv/unit/dec/dec.f,tb_dec,1,tb_dec.dut,+vectors=$< +max_cycles=50000000) \
	  > $(BUILD)/test/dec/long.log 2>&1 || rc=$$?; \
	if [[ $$rc -eq 0 ]] && grep -q '^PASS' $(BUILD)/test/dec/long.log; then echo "PASS dec-long"; \
	else echo "FAIL dec-long ($(BUILD)/test/dec/long.log)"; exit 1; fi

# Verilating the 16-lane decoder took 20 minutes at a peak of about 3.7 GB
# and wrote 418 MB of C++, whose compile was stopped unfinished on the shared
# build machine, so the Verilator runs of this test fail without a build
dec_VREFUSE := 16-lane decoder core gives 418 MB of C++ and is not built in Verilator
