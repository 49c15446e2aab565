# ============================================================================
# test.mk : CNP issue rate at dc = 8, decoder core against the model
# ============================================================================

UNIT_TESTS        += dec_rate
dec_rate_TOP      := tb_dec
dec_rate_SEEDS    := 1
dec_rate_PRE      := dec-rate-vectors
dec_rate_PLUSARGS  = +vectors=$(DEC_VECTORS)/rate.vec +rate +max_cycles=200000

.PHONY: dec-rate-vectors
dec-rate-vectors: $(DEC_VECTORS)/rate.vec

# Same 16-lane decoder core as the dec test
dec_rate_VREFUSE = $(dec_VREFUSE)
