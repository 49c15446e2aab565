# ============================================================================
# M53.eqy : mutant M53 of bxb_sched_issue against the product
# ============================================================================

# The mutant also raises need_load outside the mask stage. need_load is read
# only by the hazard tracker, so it is not compared here, and the conflict
# answer reaches the issue decision through the wrapper of M53_observe.sv,
# which gives each design its own free answer on cycles that are not ready.
# M53.sby proves that the mask held on ready cycles is the same.
[gold]
read_slang -D SYNTHESIS -G GATE=0 rtl/bxb_pkg.sv rtl/bxb_gf_tables_pkg.sv rtl/bxb_sched_pkg.sv rtl/bxb_clk_gate.sv rtl/bxb_sched_issue.sv dv/mutants/proofs/M53_observe.sv --top bxb_sched_issue_observe
prep -top bxb_sched_issue_observe

[gate]
read_slang -D SYNTHESIS -G GATE=1 build/mutants/M53/rtl/bxb_pkg.sv build/mutants/M53/rtl/bxb_gf_tables_pkg.sv build/mutants/M53/rtl/bxb_sched_pkg.sv build/mutants/M53/rtl/bxb_clk_gate.sv build/mutants/M53/rtl/bxb_sched_issue.sv dv/mutants/proofs/M53_observe.sv --top bxb_sched_issue_observe
prep -top bxb_sched_issue_observe

[match *]
gold-nomatch need_load
gate-nomatch need_load
gold-nomatch u_issue.need_load
gate-nomatch u_issue.need_load
gold-nomatch conflict_seen
gate-nomatch conflict_seen
gold-nomatch u_issue.conflict
gate-nomatch u_issue.conflict

[collect *]
group *

[strategy sat]
use sat
depth 1
