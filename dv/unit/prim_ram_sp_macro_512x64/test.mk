UNIT_TESTS += prim_ram_sp_macro_512x64
prim_ram_sp_macro_512x64_TOP   := tb_prim_ram_sp
prim_ram_sp_macro_512x64_SEEDS := 1 2 3
