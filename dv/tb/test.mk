# ============================================================================
# test.mk : top-level tests, registered like the unit tests
# ============================================================================

TOP_TESTS := ref_ebn0 fields throughput bus_errors reset dr1_early_stop dr3_short \
             abort code_swap harq_chain abort_wrap abort_late abort_queued short_column \
             random irq priority encode enc_rate regs minmax mode_switch abort_enc \
             abort_bus_error sym_out sym_small sym_fields sym_abort sym_mix sym_throughput

# Stimulus seeds per test; protocol-heavy tests run two
TOP_SEEDS_DEFAULT    := 1
TOP_SEEDS_bus_errors := 1 2
TOP_SEEDS_reset      := 1 2
TOP_SEEDS_abort      := 1 2
TOP_SEEDS_random     := 1 2 3
TOP_SEEDS_irq        := 1 2

# Each seed runs once. The simulator takes the last seed of a test and
# Verilator the others, whose counts go to make coverage; a test of one seed
# runs it in both.
top_pseeds = $(lastword $(1))
top_vseeds = $(or $(filter-out $(lastword $(1)),$(1)),$(1))

# Extra plusargs of a test
TOP_PLUSARGS_random  := +watchdog=12000000

# A registered test may name its own file list; the others use dv/unit/NAME/NAME.f
unit_list = $(or $($(1)_F),dv/unit/$(1)/$(1).f)

# The shared build compiles its C++ at -O1 rather than the default -O0,
# because its runs take minutes
define top_test
UNIT_TESTS += top_$(1)
top_$(1)_TOP      := tb_top
top_$(1)_DUT      := tb_top.dut
top_$(1)_F        := dv/tb/tb_top.f
top_$(1)_SEEDS    := $(or $(TOP_SEEDS_$(1)),$(TOP_SEEDS_DEFAULT))
top_$(1)_PSEEDS   := $$(call top_pseeds,$$(top_$(1)_SEEDS))
top_$(1)_VSEEDS   := $$(call top_vseeds,$$(top_$(1)_SEEDS))
top_$(1)_PLUSARGS := +test=$(1) $(TOP_PLUSARGS_$(1))
top_$(1)_PRE      := tb-vectors-$(1)
top_$(1)_VDEFINES := +define+BXB_TB_REDUCED
top_$(1)_VSHARE   := top_ref_ebn0
top_$(1)_VMAKE    := OPT_FAST=-O1
endef

$(foreach test,$(TOP_TESTS),$(eval $(call top_test,$(test))))

# Every codeword that an encode test wrote is checked with galois
codeword_check      = $(PYTHON) dv/tb/check_codewords.py --expect-log $(1).log $(1).dump
top_encode_POST          = $(codeword_check)
top_enc_rate_POST        = $(codeword_check)
top_random_POST          = $(codeword_check)
top_abort_late_POST      = $(codeword_check)
top_minmax_POST          = $(codeword_check)
top_abort_enc_POST       = $(codeword_check)
top_abort_bus_error_POST = $(codeword_check)

# Cycles per codeword of the reference code, back to back
.PHONY: enc-rate
enc-rate: prun-top_enc_rate-1
	@grep 'cycles per codeword' $(BUILD)/test/top_enc_rate/sim-1.log \
	  || { echo "FAIL enc-rate: no interval in $(BUILD)/test/top_enc_rate/sim-1.log"; exit 1; }
	@[[ "$$(cat $(BUILD)/test/top_enc_rate/sim-1.status)" == PASS ]]

# ============================================================================
# Vectors from the fixed-point model
# ============================================================================
TB_VECTOR_DIR  := $(BUILD)/tb/vectors
TB_VECTOR_DEPS := dv/tb/gen_vectors.py rtl/bxb_offset_table_pkg.sv \
                  $(wildcard dv/model/bxbmodel/*.py) $(wildcard dv/tests/cases/*.code)

.PHONY: tb-vectors tb-top-present

# A missing top fails every top-level test instead of skipping it
tb-top-present:
	@test -f rtl/bxb_top.sv || { echo "FAIL top-level tests: rtl/bxb_top.sv is missing"; exit 1; }

tb-vectors: $(addprefix tb-vectors-,$(TOP_TESTS))

# Each test's vectors are one make job, so a test starts once its own are
# written and the generator keeps to the job slots of make -j
define top_vectors
.PHONY: tb-vectors-$(1)
tb-vectors-$(1): tb-top-present $(TB_VECTOR_DIR)/$(1)/.stamp

$(TB_VECTOR_DIR)/$(1)/.stamp: $(TB_VECTOR_DEPS)
	@mkdir -p $(TB_VECTOR_DIR)/$(1)
	$(PYTHON) dv/tb/gen_vectors.py --out $(TB_VECTOR_DIR) --tests $(1) --jobs 1 \
	  > $(TB_VECTOR_DIR)/$(1).log 2>&1 \
	  || { echo "FAIL top-level vectors of $(1) ($(TB_VECTOR_DIR)/$(1).log)"; exit 1; }
	@touch $$@
endef

$(foreach test,$(TOP_TESTS),$(eval $(call top_vectors,$(test))))

# ============================================================================
# Load and decode cycles per code and nm, outside CI
# ============================================================================
EXTRA_TESTS += top_load_rate

top_load_rate_TOP      := tb_top
top_load_rate_DUT      := tb_top.dut
top_load_rate_F        := dv/tb/tb_top.f
top_load_rate_SEEDS    := 1
top_load_rate_PLUSARGS := +test=load_rate +watchdog=20000000
top_load_rate_PRE      := tb-vectors-load-rate
top_load_rate_VREFUSE  := the figures are those of 16 lanes, which only the simulator runs

TB_LOAD_RATE_DIR := $(TB_VECTOR_DIR)/load_rate
LOAD_RATE_LOG    := $(BUILD)/test/top_load_rate/sim-1.log

.PHONY: tb-vectors-load-rate load-rate

tb-vectors-load-rate: tb-top-present $(TB_LOAD_RATE_DIR)/.stamp

$(TB_LOAD_RATE_DIR)/.stamp: $(TB_VECTOR_DEPS)
	@mkdir -p $(TB_LOAD_RATE_DIR)
	$(PYTHON) dv/tb/gen_vectors.py --out $(TB_VECTOR_DIR) --tests load_rate --jobs 1 \
	  > $(TB_LOAD_RATE_DIR)/gen_vectors.log 2>&1 \
	  || { echo "FAIL load_rate vectors ($(TB_LOAD_RATE_DIR)/gen_vectors.log)"; exit 1; }
	@touch $@

# The table is printed only from a passing run
load-rate: RUN_TIMEOUT := 7200
load-rate: prun-top_load_rate-1
	@[[ "$$(cat $(BUILD)/test/top_load_rate/sim-1.status)" == PASS ]] \
	  || { echo "FAIL load-rate: the run failed ($(LOAD_RATE_LOG))"; exit 1; }
	@$(PYTHON) dv/tb/load_rate_table.py $(LOAD_RATE_LOG)
