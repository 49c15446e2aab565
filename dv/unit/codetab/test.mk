UNIT_TESTS += codetab
codetab_TOP   := tb_codetab
codetab_SEEDS := 1 2 3
