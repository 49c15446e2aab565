UNIT_TESTS += ecn
ecn_TOP   := tb_ecn
ecn_SEEDS := 1 2 3

# Seed 1 misses a branch of the step that seed 2 takes
ecn_VSEEDS := 2
