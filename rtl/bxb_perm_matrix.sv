// ============================================================================
// bxb_perm_matrix.sv : GF multiply or divide matrix of a constant
// ============================================================================

module bxb_perm_matrix
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
(
    input  field_e     field,
    input  sym_t       h,
    input  logic       invert,
    output gf_matrix_t matrix
);

  // ==========================================================================
  // Inverse from the log and antilog tables
  // ==========================================================================
  // log(1/h) = (q - 1) - log(h), which stays below the 512 antilog entries, so
  // the lookup needs no modulo.
  logic [7:0] log_h;
  logic [8:0] inv_index;
  sym_t       h_inv;
  sym_t       column0;

  always_comb begin
    case (field)
      GF16: begin
        log_h     = bxb_gf_tables_pkg::LOG_GF16[h];
        inv_index = 9'd15 - 9'(log_h);
        h_inv     = bxb_gf_tables_pkg::ALOG_GF16[inv_index];
      end
      GF64: begin
        log_h     = bxb_gf_tables_pkg::LOG_GF64[h];
        inv_index = 9'd63 - 9'(log_h);
        h_inv     = bxb_gf_tables_pkg::ALOG_GF64[inv_index];
      end
      default: begin
        log_h     = bxb_gf_tables_pkg::LOG_GF256[h];
        inv_index = 9'd255 - 9'(log_h);
        h_inv     = bxb_gf_tables_pkg::ALOG_GF256[inv_index];
      end
    endcase
  end

  // ==========================================================================
  // Columns c * alpha^k
  // ==========================================================================
  assign column0 = invert ? h_inv : h;
  assign matrix  = gf_columns(column0, field);

endmodule
