UNIT_TESTS += vnu
vnu_TOP   := tb_vnu
vnu_SEEDS := 1 2 3
