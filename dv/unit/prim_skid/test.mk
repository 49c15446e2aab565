UNIT_TESTS += prim_skid
prim_skid_TOP   := tb_prim_skid
prim_skid_SEEDS := 1 2 3
