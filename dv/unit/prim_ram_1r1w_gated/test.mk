UNIT_TESTS += prim_ram_1r1w_gated
prim_ram_1r1w_gated_TOP   := tb_prim_ram_1r1w
prim_ram_1r1w_gated_SEEDS := 1 2 3
