UNIT_TESTS += sched
sched_TOP   := tb_sched
sched_SEEDS := 1 2 3
