# ============================================================================
# M52.eqy : mutant M52 of bxb_cnp_lane against the product
# ============================================================================

# Every output ring and V ring of a step has exactly two readers, so the
# mutant only swaps the two progress pointers of a front end, whose room
# test ANDs them. The rings, the ECNs, the decision ports, the beat unit and
# the clock gates are the same in both designs and are read as black boxes,
# each with the port widths of its instance. The front ends are flattened
# into the lane, so that the room tests are compared. The progress pointers
# and the per-reader fits are not matched by name, because their order is
# the difference. One partition a step keeps both the partition step and
# each SAT step small, because the ring reads of a front end are wide.
[gold]
read_slang --keep-hierarchy -D SYNTHESIS rtl/bxb_pkg.sv rtl/bxb_gf_tables_pkg.sv rtl/bxb_cnp_pkg.sv rtl/bxb_clk_gate.sv rtl/bxb_ecn.sv rtl/bxb_cnp_ring.sv rtl/bxb_cnp_dec.sv rtl/bxb_cnp_port.sv rtl/bxb_cnp_front.sv rtl/bxb_cnp_beat.sv rtl/bxb_cnp_lane.sv --top bxb_cnp_lane
hierarchy -top bxb_cnp_lane
blackbox bxb_cnp_ring$* bxb_ecn$* bxb_cnp_port$* bxb_cnp_beat$* bxb_clk_gate$*
prep -top bxb_cnp_lane
flatten
opt_clean

[gate]
read_slang --keep-hierarchy -D SYNTHESIS build/mutants/M52/rtl/bxb_pkg.sv build/mutants/M52/rtl/bxb_gf_tables_pkg.sv build/mutants/M52/rtl/bxb_cnp_pkg.sv build/mutants/M52/rtl/bxb_clk_gate.sv build/mutants/M52/rtl/bxb_ecn.sv build/mutants/M52/rtl/bxb_cnp_ring.sv build/mutants/M52/rtl/bxb_cnp_dec.sv build/mutants/M52/rtl/bxb_cnp_port.sv build/mutants/M52/rtl/bxb_cnp_front.sv build/mutants/M52/rtl/bxb_cnp_beat.sv build/mutants/M52/rtl/bxb_cnp_lane.sv --top bxb_cnp_lane
hierarchy -top bxb_cnp_lane
blackbox bxb_cnp_ring$* bxb_ecn$* bxb_cnp_port$* bxb_cnp_beat$* bxb_clk_gate$*
prep -top bxb_cnp_lane
flatten
opt_clean

[match *]
gold-nomatch *reader_progress
gold-nomatch *v_progress
gold-nomatch *out_progress
gold-nomatch *fits
gate-nomatch *reader_progress
gate-nomatch *v_progress
gate-nomatch *out_progress
gate-nomatch *fits

[collect *]
group /g_step\[0\]\..*/
group /g_step\[1\]\..*/
group /g_step\[2\]\..*/
group /g_step\[3\]\..*/
group /g_step\[4\]\..*/
group /g_step\[5\]\..*/
group /g_step\[6\]\..*/
group /g_step\[7\]\..*/
group /g_step\[8\]\..*/
group /g_step\[9\]\..*/
group /g_step\[10\]\..*/
group /g_step\[11\]\..*/
group /g_step\[12\]\..*/
group /g_step\[13\]\..*/
group /g_step\[14\]\..*/
group /g_step\[15\]\..*/
group /g_step\[16\]\..*/
group /g_step\[17\]\..*/
group /g_ring\[.*/
group /g_port\[.*/
group /[^g].*/

[strategy sat]
use sat
depth 1
