UNIT_TESTS += cnp
cnp_TOP   := tb_cnp
cnp_SEEDS := 1 2 3

# Seed 3 alone gives the Verilator counts of all three, and runs in Verilator
# take three times as long as in the simulator
cnp_VSEEDS := 3

# The C++ of this model is built at -O1 rather than the default -O0,
# because its runs take about a minute; against -Os it took a quarter less
# compile time
cnp_VMAKE := OPT_FAST=-O1

# The loop budget at GF(64), dc 8, nm 17, repeated in both modes. It stays
# out of the test target for its run time, about four minutes in the
# simulator and three to four times that in Verilator.
EXTRA_TESTS       += cnp_nm17
cnp_nm17_TOP      := tb_cnp
cnp_nm17_F        := dv/unit/cnp/cnp.f
cnp_nm17_VSHARE   := cnp
cnp_nm17_SEEDS    := 1
cnp_nm17_PLUSARGS := +nm17_repeats=24

# Hunt for the longest credit loop at nm 17 to 32, GF(64) and GF(256), in
# both modes, with each credit held LOOP_OUTSIDE cycles so that the credits
# fill. It stays out of the test target. The Verilator error limit is
# raised so that every case runs after a failure, and the Verilator run
# needs a RUN_TIMEOUT above the default, about 1,100 s of processor time.
EXTRA_TESTS       += cnp_hunt
cnp_hunt_TOP      := tb_cnp
cnp_hunt_F        := dv/unit/cnp/cnp.f
cnp_hunt_VSHARE   := cnp
cnp_hunt_SEEDS    := 1
cnp_hunt_PLUSARGS := +hunt_checks=16 +verilator+error+limit+100
