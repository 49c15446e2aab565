UNIT_TESTS += sched_frame
sched_frame_TOP   := tb_sched_frame
sched_frame_SEEDS := 1
