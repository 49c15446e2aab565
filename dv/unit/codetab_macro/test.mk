UNIT_TESTS += codetab_macro
codetab_macro_TOP      := tb_codetab
codetab_macro_SEEDS    := 1 2 3
codetab_macro_PRE      := codetab-vectors
codetab_macro_PLUSARGS  = +vectors=$(CODETAB_VECTORS)/codetab.vec
