// ============================================================================
// bxb_perm_matrix.sv : GF multiply or divide matrix of a constant
// ============================================================================

module bxb_perm_matrix
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
(
    // Clock and reset of the assertions only
    input  logic       clk,
    input  logic       rst_n,
    input  field_e     field,
    input  sym_t       h,
    input  logic       invert,
    output gf_matrix_t matrix
);

  // ==========================================================================
  // Inverse tables
  // ==========================================================================
  // log(1/h) = (q - 1) - log(h), which stays below the 512 antilog entries, so
  // the lookup needs no modulo. Both lookups are folded at elaboration into
  // one table per field, so the coefficient sees a single lookup.
  typedef sym_t inverse_table_t[256];

  // The function runs only at elaboration, so its lines are kept out of the
  // coverage counts
  /* verilator coverage_off */
  function automatic inverse_table_t inverse_table(input field_e f);
    inverse_table_t       table_out;
    logic           [7:0] log_h;
    logic           [8:0] inv_index;
    for (int unsigned value = 0; value < 256; value++) begin
      case (f)
        GF16: begin
          log_h            = bxb_gf_tables_pkg::LOG_GF16[value];
          inv_index        = 9'd15 - 9'(log_h);
          table_out[value] = bxb_gf_tables_pkg::ALOG_GF16[inv_index];
        end
        GF64: begin
          log_h            = bxb_gf_tables_pkg::LOG_GF64[value];
          inv_index        = 9'd63 - 9'(log_h);
          table_out[value] = bxb_gf_tables_pkg::ALOG_GF64[inv_index];
        end
        default: begin
          log_h            = bxb_gf_tables_pkg::LOG_GF256[value];
          inv_index        = 9'd255 - 9'(log_h);
          table_out[value] = bxb_gf_tables_pkg::ALOG_GF256[inv_index];
        end
      endcase
    end
    return table_out;
  endfunction
  /* verilator coverage_on */

  localparam inverse_table_t INV_GF16 = inverse_table(GF16);
  localparam inverse_table_t INV_GF64 = inverse_table(GF64);
  localparam inverse_table_t INV_GF256 = inverse_table(GF256);

  // ==========================================================================
  // Columns c * alpha^k
  // ==========================================================================
  // Each field forms its own matrix and the field only selects at the end,
  // because the field arrives with the coefficient and would otherwise lead
  // the lookup.
  gf_matrix_t matrix_gf16;
  gf_matrix_t matrix_gf64;
  gf_matrix_t matrix_gf256;

  assign matrix_gf16  = gf_columns(invert ? INV_GF16[h] : h, GF16);
  assign matrix_gf64  = gf_columns(invert ? INV_GF64[h] : h, GF64);
  assign matrix_gf256 = gf_columns(invert ? INV_GF256[h] : h, GF256);

  always_comb begin
    case (field)
      GF16:    matrix = matrix_gf16;
      GF64:    matrix = matrix_gf64;
      default: matrix = matrix_gf256;
    endcase
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // The reference multiplies bit by bit and reduces by the full primitive
  // polynomial, and it inverts by h^(q-2), so it shares neither the tables
  // nor the column recurrence of the design.
  function automatic int unsigned reference_bits(input field_e f);
    case (f)
      GF16:    return 4;
      GF64:    return 6;
      default: return 8;
    endcase
  endfunction

  function automatic logic [15:0] reference_poly(input field_e f);
    case (f)
      GF16:    return 16'h0013;
      GF64:    return 16'h0043;
      default: return 16'h011d;
    endcase
  endfunction

  function automatic sym_t reference_mul(input sym_t a, input sym_t b, input field_e f);
    logic [15:0] product;
    int unsigned bits;
    bits    = reference_bits(f);
    product = '0;
    for (int unsigned i = 0; i < SYM_W; i++) begin
      if (b[i]) begin
        product = product ^ (16'(a) << i);
      end
    end
    for (int i = 15; i >= int'(bits); i--) begin
      if (product[i]) begin
        product = product ^ (reference_poly(f) << (i - int'(bits)));
      end
    end
    return sym_t'(product);
  endfunction

  function automatic sym_t reference_inverse(input sym_t a, input field_e f);
    sym_t        power;
    sym_t        square;
    int unsigned remaining;
    power     = 8'd1;
    square    = a;
    remaining = (1 << reference_bits(f)) - 2;
    while (remaining != 0) begin
      if (remaining[0]) begin
        power = reference_mul(power, square, f);
      end
      square    = reference_mul(square, square, f);
      remaining = remaining >> 1;
    end
    return power;
  endfunction

  function automatic gf_matrix_t reference_matrix(input sym_t value, input logic inverse,
                                                  input field_e f);
    gf_matrix_t reference;
    sym_t       constant;
    constant = inverse ? reference_inverse(value, f) : value;
    for (int unsigned k = 0; k < BITS_MAX; k++) begin
      reference[k] = (k < reference_bits(f)) ? reference_mul(constant, sym_t'(1 << k), f) : '0;
    end
    return reference;
  endfunction

  logic operand_ok;

  assign operand_ok = !$isunknown(
      {field, h, invert}
  ) && (field inside {GF16, GF64, GF256}) && (h != '0) && ((32'(h) >> reference_bits(
      field
  )) == 0);

  /* verilator lint_off SYNCASYNCNET */
  // Sampling the reset in disable iff is not a synchronous use of it
  a_reference_product :
  assert property (@(posedge clk) disable iff (!rst_n) operand_ok |-> (matrix == reference_matrix(
      h, invert, field
  )))
  else $error("bxb_perm_matrix: matrix of h %0h invert %0b differs from the reference", h, invert);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
