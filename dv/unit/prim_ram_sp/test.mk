UNIT_TESTS += prim_ram_sp
prim_ram_sp_TOP   := tb_prim_ram_sp
prim_ram_sp_SEEDS := 1 2 3
