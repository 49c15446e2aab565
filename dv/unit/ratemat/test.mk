UNIT_TESTS += ratemat
ratemat_TOP   := tb_ratemat
ratemat_SEEDS := 1 2 3
