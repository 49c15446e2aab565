// ============================================================================
// bxb_enc_pkg.sv : encoder beat types and GF helpers
// ============================================================================

// Every encoder unit uses a different subset of these helpers
/* verilator lint_off UNUSEDPARAM */
package bxb_enc_pkg;

  import bxb_pkg::*;
  import bxb_sched_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned LANES = ENC_LANES;
  localparam int unsigned SET_W = $clog2(ENC_SETS);
  localparam int unsigned Z_MAX = 64;
  localparam int unsigned ZIDX_W = $clog2(Z_MAX);
  localparam int unsigned GRP_MAX = Z_MAX / LANES;
  localparam int unsigned GRP_W = $clog2(GRP_MAX);
  localparam int unsigned LANE_W = $clog2(LANES);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [ZIDX_W-1:0] zidx_t;
  typedef logic [GRP_W-1:0] grp_t;

  // 16 symbols, symbol k in bits [8k+7:8k]
  typedef sym_t [LANES-1:0] lanes_t;

  // Pass-2 coefficients of one block row
  typedef struct packed {
    sym_t               mu;
    sym_t               lambda;
    sym_t               phi;
    logic [SHIFT_W-1:0] shift_f;
  } coef_t;

  // Row of a code as pass 1 consumes it
  typedef struct packed {
    set_t                               set;
    logic [ROW_W-1:0]                   row;
    logic                               last;
    logic [PORT_W-1:0]                  info_last;  // information blocks minus one
    port_info_t [CFG_DEFAULT.ports-1:0] port;
    sym_t                               weight;
  } enc_row_t;

  // ==========================================================================
  // Circulant sizes
  // ==========================================================================
  // Beats per circulant, 1 to 4
  function automatic logic [GRP_W:0] groups(input zsel_e zsel);
    return (GRP_W + 1)'(zsel) + 1'b1;
  endfunction

  function automatic logic [ZIDX_W:0] z_size(input zsel_e zsel);
    return {groups(zsel), 4'b0000};
  endfunction

  // (a - b) mod Z for a, b below Z
  function automatic zidx_t sub_mod(input zidx_t a, input zidx_t b, input zsel_e zsel);
    logic [ZIDX_W:0] diff;
    diff = (ZIDX_W + 1)'(a) - (ZIDX_W + 1)'(b);
    if (a < b) begin
      diff = diff + z_size(zsel);
    end
    return zidx_t'(diff);
  endfunction

  // ==========================================================================
  // Lanes
  // ==========================================================================
  // Lane k takes symbol k + shift of lo followed by hi
  function automatic lanes_t window(input lanes_t lo, input lanes_t hi,
                                    input logic [LANE_W-1:0] shift);
    lanes_t              out;
    logic   [LANE_W-1:0] index;
    for (int unsigned k = 0; k < LANES; k++) begin
      index  = LANE_W'(k) + shift;
      out[k] = (k + 32'(shift) < LANES) ? lo[index] : hi[index];
    end
    return out;
  endfunction

  function automatic lanes_t apply_lanes(input gf_matrix_t matrix, input lanes_t value);
    lanes_t out;
    for (int unsigned k = 0; k < LANES; k++) begin
      out[k] = gf_apply(matrix, value[k]);
    end
    return out;
  endfunction

  function automatic lanes_t mask_lanes(input lanes_t value, input field_e field);
    lanes_t out;
    for (int unsigned k = 0; k < LANES; k++) begin
      out[k] = value[k] & field_mask(field);
    end
    return out;
  endfunction

  // ==========================================================================
  // Logs, modulo q - 1
  // ==========================================================================
  function automatic logic [7:0] field_order(input field_e field);
    case (field)
      GF16:    return 8'd15;
      GF64:    return 8'd63;
      default: return 8'd255;
    endcase
  endfunction

  function automatic logic [7:0] gf_log(input field_e field, input sym_t value);
    case (field)
      GF16:    return bxb_gf_tables_pkg::LOG_GF16[value];
      GF64:    return bxb_gf_tables_pkg::LOG_GF64[value];
      default: return bxb_gf_tables_pkg::LOG_GF256[value];
    endcase
  endfunction

  // The tables repeat with period q - 1, so any index below 512 is taken as is
  function automatic sym_t gf_alog(input field_e field, input logic [8:0] index);
    case (field)
      GF16:    return bxb_gf_tables_pkg::ALOG_GF16[index];
      GF64:    return bxb_gf_tables_pkg::ALOG_GF64[index];
      default: return bxb_gf_tables_pkg::ALOG_GF256[index];
    endcase
  endfunction

  function automatic logic [7:0] log_add(input field_e field, input logic [7:0] a,
                                         input logic [7:0] b);
    logic [8:0] sum;
    sum = 9'(a) + 9'(b);
    if (sum >= 9'(field_order(field))) begin
      sum = sum - 9'(field_order(field));
    end
    return 8'(sum);
  endfunction

  function automatic logic [7:0] log_neg(input field_e field, input logic [7:0] a);
    return (a == '0) ? '0 : field_order(field) - a;
  endfunction

  // antilog(a - b) for logs a and b
  function automatic sym_t gf_ratio(input field_e field, input logic [7:0] a, input logic [7:0] b);
    return gf_alog(field, 9'(a) + 9'(field_order(field)) - 9'(b));
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
