// ============================================================================
// M49_bound.sv : window bound of bxb_cnp_dec for the M49 proof
// ============================================================================

module bxb_cnp_dec_window_bound #(
    parameter int unsigned WINDOWS  = 5,
    parameter int unsigned WINDOW_W = 3
) (
    input  logic [WINDOW_W-1:0] raw,
    output logic [WINDOW_W-1:0] bounded
);

  // The bound that a_window_in_ring asserts in the CNP tests
  assign bounded = (32'(raw) < WINDOWS) ? raw : '0;

endmodule

bind bxb_cnp_dec bxb_cnp_dec_window_bound #(
    .WINDOWS (WINDOWS),
    .WINDOW_W(WINDOW_W)
) u_window_bound (
    .raw    (),
    .bounded()
);
