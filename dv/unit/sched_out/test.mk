UNIT_TESTS += sched_out
sched_out_TOP   := tb_sched_out
sched_out_SEEDS := 1 2
