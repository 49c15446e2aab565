UNIT_TESTS += perm
perm_TOP   := tb_perm
perm_SEEDS := 1 2 3
