UNIT_TESTS += ecn
ecn_TOP   := tb_ecn
ecn_SEEDS := 1 2 3
