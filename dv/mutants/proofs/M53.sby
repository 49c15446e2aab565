# ============================================================================
# M53.sby : hazard mask of mutant M53 and of the product on ready cycles
# ============================================================================

# The hazard tracker reads its node mask only on ready cycles, through the
# conflict test of the issue decision and the set of an issue. Both designs
# must hold there the mask of the held placement; M53.eqy proves the rest.

[tasks]
gold
mutant

[options]
mode prove
# The clock gates are read as a latch and an AND, so one cycle is two steps
multiclock on
timeout 1200

[engines]
abc pdr

[script]
gold:   read_slang -D SYNTHESIS bxb_pkg.sv bxb_gf_tables_pkg.sv bxb_sched_pkg.sv bxb_clk_gate.sv gold/bxb_sched_issue.sv M53_fresh.sv --top bxb_sched_issue_fresh
mutant: read_slang -D SYNTHESIS bxb_pkg.sv bxb_gf_tables_pkg.sv bxb_sched_pkg.sv bxb_clk_gate.sv mutant/bxb_sched_issue.sv M53_fresh.sv --top bxb_sched_issue_fresh
prep -top bxb_sched_issue_fresh

[files]
rtl/bxb_pkg.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_sched_pkg.sv
rtl/bxb_clk_gate.sv
gold/bxb_sched_issue.sv rtl/bxb_sched_issue.sv
mutant/bxb_sched_issue.sv build/mutants/M53/rtl/bxb_sched_issue.sv
dv/mutants/proofs/M53_fresh.sv
