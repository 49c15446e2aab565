UNIT_TESTS += prim_fifo
prim_fifo_TOP   := tb_prim_fifo
prim_fifo_SEEDS := 1 2 3
