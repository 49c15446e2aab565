UNIT_TESTS += prim_ram_sp_macro
prim_ram_sp_macro_TOP   := tb_prim_ram_sp
prim_ram_sp_macro_SEEDS := 1 2 3
