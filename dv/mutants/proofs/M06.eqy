# ============================================================================
# M06.eqy : mutant M06 of bxb_dec_path against the product
# ============================================================================

# Submodules that are the same in both designs and have no type parameter
# (the CNP lanes, rings, ports and decision, the variable-node lanes, the
# permutation matrix, the syndrome and hazard units) are read as black boxes,
# so that only their inputs are compared. The path and the CNP are flattened
# into the decoder, where every lane's last flag is the one register of
# bxb_cnp.
[gold]
read_slang -D SYNTHESIS --blackboxed-module bxb_perm_matrix --blackboxed-module bxb_vnu_lane --blackboxed-module bxb_cnp_lane --blackboxed-module bxb_cnp_ring --blackboxed-module bxb_cnp_port --blackboxed-module bxb_cnp_dec --blackboxed-module bxb_sched_hazard --blackboxed-module bxb_sched_synd rtl/bxb_pkg.sv rtl/bxb_gf_tables_pkg.sv rtl/bxb_cnp_pkg.sv rtl/bxb_sched_pkg.sv rtl/bxb_ram_pkg.sv rtl/bxb_clk_gate.sv rtl/bxb_ram_1r1w.sv rtl/bxb_fifo.sv rtl/bxb_perm_shift.sv rtl/bxb_perm_matrix.sv rtl/bxb_perm.sv rtl/bxb_msgmem.sv rtl/bxb_sched_table.sv rtl/bxb_sched_hazard.sv rtl/bxb_sched_soft.sv rtl/bxb_sched_issue.sv rtl/bxb_sched_write.sv rtl/bxb_sched_synd.sv rtl/bxb_sched_sym.sv rtl/bxb_sched_out.sv rtl/bxb_sched_frame.sv rtl/bxb_sched.sv rtl/bxb_vnu_sortnet.sv rtl/bxb_vnu_lane.sv rtl/bxb_vnu_tags.sv rtl/bxb_vnu.sv rtl/bxb_ecn.sv rtl/bxb_cnp_ring.sv rtl/bxb_cnp_dec.sv rtl/bxb_cnp_port.sv rtl/bxb_cnp_front.sv rtl/bxb_cnp_beat.sv rtl/bxb_cnp_lane.sv rtl/bxb_cnp_ctl.sv rtl/bxb_cnp.sv rtl/bxb_dec_path.sv rtl/bxb_dec.sv --top bxb_dec
prep -top bxb_dec
flatten
opt_clean

[gate]
read_slang -D SYNTHESIS --blackboxed-module bxb_perm_matrix --blackboxed-module bxb_vnu_lane --blackboxed-module bxb_cnp_lane --blackboxed-module bxb_cnp_ring --blackboxed-module bxb_cnp_port --blackboxed-module bxb_cnp_dec --blackboxed-module bxb_sched_hazard --blackboxed-module bxb_sched_synd build/mutants/M06/rtl/bxb_pkg.sv build/mutants/M06/rtl/bxb_gf_tables_pkg.sv build/mutants/M06/rtl/bxb_cnp_pkg.sv build/mutants/M06/rtl/bxb_sched_pkg.sv build/mutants/M06/rtl/bxb_ram_pkg.sv build/mutants/M06/rtl/bxb_clk_gate.sv build/mutants/M06/rtl/bxb_ram_1r1w.sv build/mutants/M06/rtl/bxb_fifo.sv build/mutants/M06/rtl/bxb_perm_shift.sv build/mutants/M06/rtl/bxb_perm_matrix.sv build/mutants/M06/rtl/bxb_perm.sv build/mutants/M06/rtl/bxb_msgmem.sv build/mutants/M06/rtl/bxb_sched_table.sv build/mutants/M06/rtl/bxb_sched_hazard.sv build/mutants/M06/rtl/bxb_sched_soft.sv build/mutants/M06/rtl/bxb_sched_issue.sv build/mutants/M06/rtl/bxb_sched_write.sv build/mutants/M06/rtl/bxb_sched_synd.sv build/mutants/M06/rtl/bxb_sched_sym.sv build/mutants/M06/rtl/bxb_sched_out.sv build/mutants/M06/rtl/bxb_sched_frame.sv build/mutants/M06/rtl/bxb_sched.sv build/mutants/M06/rtl/bxb_vnu_sortnet.sv build/mutants/M06/rtl/bxb_vnu_lane.sv build/mutants/M06/rtl/bxb_vnu_tags.sv build/mutants/M06/rtl/bxb_vnu.sv build/mutants/M06/rtl/bxb_ecn.sv build/mutants/M06/rtl/bxb_cnp_ring.sv build/mutants/M06/rtl/bxb_cnp_dec.sv build/mutants/M06/rtl/bxb_cnp_port.sv build/mutants/M06/rtl/bxb_cnp_front.sv build/mutants/M06/rtl/bxb_cnp_beat.sv build/mutants/M06/rtl/bxb_cnp_lane.sv build/mutants/M06/rtl/bxb_cnp_ctl.sv build/mutants/M06/rtl/bxb_cnp.sv build/mutants/M06/rtl/bxb_dec_path.sv build/mutants/M06/rtl/bxb_dec.sv --top bxb_dec
prep -top bxb_dec
flatten
opt_clean

[collect *]
group *

[strategy sat]
use sat
depth 1
