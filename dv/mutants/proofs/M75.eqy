# ============================================================================
# M75.eqy : mutant M75 of bxb_perm against the product
# ============================================================================

# The mutant gives the request of an absent V1 the count all ones instead
# of 0. The count travels with its absent flag through the read shifter,
# the output register of the permutation and the beat window of the VNU
# lane, which reads it only through use1, and use1 is low for an absent V1.
# In pass 2 both designs take the count from the channel record.
# Both designs are read through the wrapper of M75_bound.sv, which builds
# the decoder core at four lanes as in CFG_REDUCED. Messages keep up to 32
# entries, so the two-beat window register is built as in the product. The
# changed line and its absent flag are the same for every bank, so four
# lanes cover it. The scheduler, the message memory, the CNP, the sorting
# networks of the VNU and the clock gates are the same in both designs and
# are read as black boxes, so their outputs are free and equal and their
# inputs are compared.
# The request wires from bank_req to the window, head_count1, head_absent1
# and use1 are not matched, so each absent flag stays in the partition of
# its count, and depth 4 covers the two registers on that path. The solver
# loads every register on each step. A register that holds keeps a count
# beside its own flag, so holding adds no case. Each matched wire is
# one partition. The two GF product registers of the permutation are the
# same logic in both designs but stalled the SAT solver, so they are proved
# on the structurally hashed graph instead.
# This proof does not count for the row. It also passes on a copy with the
# change of M07 (V2 of a present list driven 0), which the dec test kills.
# The SAT strategy starts every register undefined and accepts any gate
# value where the gold bit is undefined, and the gold registers of the
# request path, clocked by the boxed clock gates, were never defined within
# the steps checked, so no change of a request field can fail it.
[gold]
read_slang --keep-hierarchy -D SYNTHESIS rtl/bxb_pkg.sv rtl/bxb_gf_tables_pkg.sv rtl/bxb_cnp_pkg.sv rtl/bxb_sched_pkg.sv rtl/bxb_ram_pkg.sv rtl/bxb_clk_gate.sv rtl/bxb_ram_1r1w.sv rtl/bxb_fifo.sv rtl/bxb_perm_shift.sv rtl/bxb_perm_matrix.sv rtl/bxb_perm.sv rtl/bxb_msgmem.sv rtl/bxb_sched_table.sv rtl/bxb_sched_hazard.sv rtl/bxb_sched_soft.sv rtl/bxb_sched_issue.sv rtl/bxb_sched_write.sv rtl/bxb_sched_synd.sv rtl/bxb_sched_sym.sv rtl/bxb_sched_out.sv rtl/bxb_sched_frame.sv rtl/bxb_sched.sv rtl/bxb_vnu_sortnet.sv rtl/bxb_vnu_lane.sv rtl/bxb_vnu_tags.sv rtl/bxb_vnu.sv rtl/bxb_ecn.sv rtl/bxb_cnp_ring.sv rtl/bxb_cnp_dec.sv rtl/bxb_cnp_port.sv rtl/bxb_cnp_front.sv rtl/bxb_cnp_beat.sv rtl/bxb_cnp_lane.sv rtl/bxb_cnp_ctl.sv rtl/bxb_cnp.sv rtl/bxb_dec_path.sv rtl/bxb_dec.sv dv/mutants/proofs/M75_bound.sv --top bxb_dec_lanes_bound
hierarchy -top bxb_dec_lanes_bound
blackbox bxb_sched$* bxb_msgmem$* bxb_cnp$* bxb_vnu_sortnet$* bxb_clk_gate$*
prep -top bxb_dec_lanes_bound
flatten
opt_clean

[gate]
read_slang --keep-hierarchy -D SYNTHESIS build/mutants/M75/rtl/bxb_pkg.sv build/mutants/M75/rtl/bxb_gf_tables_pkg.sv build/mutants/M75/rtl/bxb_cnp_pkg.sv build/mutants/M75/rtl/bxb_sched_pkg.sv build/mutants/M75/rtl/bxb_ram_pkg.sv build/mutants/M75/rtl/bxb_clk_gate.sv build/mutants/M75/rtl/bxb_ram_1r1w.sv build/mutants/M75/rtl/bxb_fifo.sv build/mutants/M75/rtl/bxb_perm_shift.sv build/mutants/M75/rtl/bxb_perm_matrix.sv build/mutants/M75/rtl/bxb_perm.sv build/mutants/M75/rtl/bxb_msgmem.sv build/mutants/M75/rtl/bxb_sched_table.sv build/mutants/M75/rtl/bxb_sched_hazard.sv build/mutants/M75/rtl/bxb_sched_soft.sv build/mutants/M75/rtl/bxb_sched_issue.sv build/mutants/M75/rtl/bxb_sched_write.sv build/mutants/M75/rtl/bxb_sched_synd.sv build/mutants/M75/rtl/bxb_sched_sym.sv build/mutants/M75/rtl/bxb_sched_out.sv build/mutants/M75/rtl/bxb_sched_frame.sv build/mutants/M75/rtl/bxb_sched.sv build/mutants/M75/rtl/bxb_vnu_sortnet.sv build/mutants/M75/rtl/bxb_vnu_lane.sv build/mutants/M75/rtl/bxb_vnu_tags.sv build/mutants/M75/rtl/bxb_vnu.sv build/mutants/M75/rtl/bxb_ecn.sv build/mutants/M75/rtl/bxb_cnp_ring.sv build/mutants/M75/rtl/bxb_cnp_dec.sv build/mutants/M75/rtl/bxb_cnp_port.sv build/mutants/M75/rtl/bxb_cnp_front.sv build/mutants/M75/rtl/bxb_cnp_beat.sv build/mutants/M75/rtl/bxb_cnp_lane.sv build/mutants/M75/rtl/bxb_cnp_ctl.sv build/mutants/M75/rtl/bxb_cnp.sv build/mutants/M75/rtl/bxb_dec_path.sv build/mutants/M75/rtl/bxb_dec.sv dv/mutants/proofs/M75_bound.sv --top bxb_dec_lanes_bound
hierarchy -top bxb_dec_lanes_bound
blackbox bxb_sched$* bxb_msgmem$* bxb_cnp$* bxb_vnu_sortnet$* bxb_clk_gate$*
prep -top bxb_dec_lanes_bound
flatten
opt_clean

[match *]
gold-nomatch u_dec.u_path.u_perm.bank_req
gate-nomatch u_dec.u_path.u_perm.bank_req
gold-nomatch u_dec.u_path.u_perm.u_rd_shift.in_data
gate-nomatch u_dec.u_path.u_perm.u_rd_shift.in_data
gold-nomatch u_dec.u_path.u_perm.u_rd_shift.out_data
gate-nomatch u_dec.u_path.u_perm.u_rd_shift.out_data
gold-nomatch u_dec.u_path.u_perm.rd_lane
gate-nomatch u_dec.u_path.u_perm.rd_lane
gold-nomatch u_dec.u_path.u_perm.rd_out_req
gate-nomatch u_dec.u_path.u_perm.rd_out_req
gold-nomatch u_dec.u_path.vnu_in_req
gate-nomatch u_dec.u_path.vnu_in_req
gold-nomatch u_dec.vnu_in_req
gate-nomatch u_dec.vnu_in_req
gold-nomatch u_dec.u_vnu.in_req
gate-nomatch u_dec.u_vnu.in_req
gold-nomatch u_dec.u_vnu.g_lane*.u_lane.in_req
gate-nomatch u_dec.u_vnu.g_lane*.u_lane.in_req
gold-nomatch u_dec.u_vnu.g_lane*.u_lane.window
gate-nomatch u_dec.u_vnu.g_lane*.u_lane.window
gold-nomatch u_dec.u_vnu.g_lane*.u_lane.head_count1
gate-nomatch u_dec.u_vnu.g_lane*.u_lane.head_count1
gold-nomatch u_dec.u_vnu.g_lane*.u_lane.head_absent1
gate-nomatch u_dec.u_vnu.g_lane*.u_lane.head_absent1
gold-nomatch u_dec.u_vnu.g_lane*.u_lane.use1
gate-nomatch u_dec.u_vnu.g_lane*.u_lane.use1

[collect *]
group /(.*)/ \1

[strategy sat]
use sat
depth 4

[strategy gf]
use sby
pin bxb_dec_lanes_bound.u_dec.u_path.u_perm.mul_out_msg
pin bxb_dec_lanes_bound.u_dec.u_path.u_perm.div_msg_qq
engine abc pdr
