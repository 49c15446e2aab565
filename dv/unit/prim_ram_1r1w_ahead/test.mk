UNIT_TESTS += prim_ram_1r1w_ahead
prim_ram_1r1w_ahead_TOP   := tb_prim_ram_1r1w
prim_ram_1r1w_ahead_SEEDS := 1 2 3
