UNIT_TESTS += regs
regs_TOP   := tb_regs
regs_SEEDS := 1 2 3
