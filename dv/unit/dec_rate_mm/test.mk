# ============================================================================
# test.mk : CNP issue rate of min-max jobs, decoder core against the model
# ============================================================================

UNIT_TESTS           += dec_rate_mm
dec_rate_mm_TOP      := tb_dec
dec_rate_mm_SEEDS    := 1
dec_rate_mm_PRE      := dec-rate-mm-vectors
dec_rate_mm_PLUSARGS  = +vectors=$(DEC_VECTORS)/rate_mm.vec +rate +max_cycles=200000

.PHONY: dec-rate-mm-vectors
dec-rate-mm-vectors: $(DEC_VECTORS)/rate_mm.vec

dec_rate_mm_VREFUSE = $(dec_VREFUSE)
