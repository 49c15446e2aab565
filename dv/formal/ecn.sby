# ============================================================================
# ecn.sby : elementary step at GF(16), nm_max = 4, two slots, four bubbles
# ============================================================================

[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 2
# The step's clock gates are read as a latch and an AND, so one cycle is two steps
multiclock on
prove: timeout 600
bmc: mode bmc
bmc: depth 16
bmc: timeout 600

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS bxb_pkg.sv bxb_gf_tables_pkg.sv bxb_clk_gate.sv bxb_ecn.sv bxb_ecn_checker.sv bxb_ecn_formal.sv --top bxb_ecn_formal
prep -top bxb_ecn_formal

[files]
rtl/bxb_pkg.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_ecn.sv
dv/formal/bxb_ecn_checker.sv
dv/formal/bxb_ecn_formal.sv
