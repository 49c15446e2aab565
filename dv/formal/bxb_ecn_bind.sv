// ============================================================================
// bxb_ecn_bind.sv : output rules bound into every elementary step
// ============================================================================

bind bxb_ecn bxb_ecn_checker #(
    .SLOTS (SLOTS),
    .NM_MAX(NM_MAX)
) u_ecn_checker (.*);
