UNIT_TESTS += sched_sym
sched_sym_TOP   := tb_sched_sym
sched_sym_SEEDS := 1 2
