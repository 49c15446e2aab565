UNIT_TESTS += cnp
cnp_TOP   := tb_cnp
cnp_SEEDS := 1 2 3
