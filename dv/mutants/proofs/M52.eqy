# ============================================================================
# M52.eqy : mutant M52 of bxb_cnp_lane against the product
# ============================================================================

# Every output ring and V ring of a step has exactly two readers, so the
# mutant only swaps the two progress pointers of a front end, whose room
# test ANDs them. The rings, the ECN, the decision ports and the beat unit
# are the same in both designs and are read as black boxes. The front ends
# are flattened into the lane, so that the room tests are compared. The
# progress pointers and the per-reader fits are not matched by name, because
# their order is the difference.
[gold]
read_slang -D SYNTHESIS --blackboxed-module bxb_cnp_ring --blackboxed-module bxb_ecn --blackboxed-module bxb_cnp_dec --blackboxed-module bxb_cnp_port --blackboxed-module bxb_cnp_beat rtl/bxb_pkg.sv rtl/bxb_gf_tables_pkg.sv rtl/bxb_cnp_pkg.sv rtl/bxb_clk_gate.sv rtl/bxb_ecn.sv rtl/bxb_cnp_ring.sv rtl/bxb_cnp_dec.sv rtl/bxb_cnp_port.sv rtl/bxb_cnp_front.sv rtl/bxb_cnp_beat.sv rtl/bxb_cnp_lane.sv --top bxb_cnp_lane
prep -top bxb_cnp_lane
flatten
opt_clean

[gate]
read_slang -D SYNTHESIS --blackboxed-module bxb_cnp_ring --blackboxed-module bxb_ecn --blackboxed-module bxb_cnp_dec --blackboxed-module bxb_cnp_port --blackboxed-module bxb_cnp_beat build/mutants/M52/rtl/bxb_pkg.sv build/mutants/M52/rtl/bxb_gf_tables_pkg.sv build/mutants/M52/rtl/bxb_cnp_pkg.sv build/mutants/M52/rtl/bxb_clk_gate.sv build/mutants/M52/rtl/bxb_ecn.sv build/mutants/M52/rtl/bxb_cnp_ring.sv build/mutants/M52/rtl/bxb_cnp_dec.sv build/mutants/M52/rtl/bxb_cnp_port.sv build/mutants/M52/rtl/bxb_cnp_front.sv build/mutants/M52/rtl/bxb_cnp_beat.sv build/mutants/M52/rtl/bxb_cnp_lane.sv --top bxb_cnp_lane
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
group *

[strategy sat]
use sat
depth 1
