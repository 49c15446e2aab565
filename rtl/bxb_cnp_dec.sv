// ============================================================================
// bxb_cnp_dec.sv : decision unit of one CNP port
// ============================================================================

module bxb_cnp_dec
  import bxb_pkg::*;
#(
    parameter  cfg_t        CFG    = CFG_DEFAULT,
    parameter  int unsigned SLOTS  = CNP_CHECKS,
    localparam int unsigned NM_MAX = CFG.nm_max,
    localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic clk,
    input logic rst_n,

    output logic [SLOT_W-1:0] next_slot,
    output logic              next_lap,
    input  logic              next_arrived,
    input  logic              next_active,

    output logic    [SLOT_W-1:0] cur_slot,
    input  field_e               field,
    input  offset_t              offset,
    input  entry_t  [NM_MAX-1:0] u_entries,
    input  count_t               u_count,
    input  logic                 u_done,
    input  entry_t  [NM_MAX-1:0] v_entries,
    input  count_t               v_count,
    input  logic                 v_done,

    output logic              res_valid,
    output logic [SLOT_W-1:0] res_slot,
    output sym_t              res_sym
);

  localparam int unsigned IDX_W = $clog2(NM_MAX);
  localparam int unsigned TOTAL_W = LDR_W + 1;

  typedef logic [TOTAL_W-1:0] total_t;

  typedef struct packed {
    logic valid;
    ldr_t ldr;
    sym_t sym;
  } cand_t;

  // ==========================================================================
  // Gamma of a message from its count and last LDR
  // ==========================================================================
  function automatic ldr_t gamma(input count_t count, input ldr_t last_ldr, input field_e gf,
                                 input offset_t add);
    logic [8:0] q;
    logic [7:0] missing;
    logic [7:0] log_missing;
    logic [8:0] sum;
    case (gf)
      GF16:    q = 9'd16;
      GF64:    q = 9'd64;
      default: q = 9'd256;
    endcase
    if (9'(count) >= q) begin
      return ldr_t'(LDR_MAX);
    end
    missing     = 8'(q - 9'(count));
    log_missing = bxb_gf_tables_pkg::LQ[missing];
    sum         = 9'(last_ldr) + ((log_missing > 8'(add)) ? 9'(log_missing - 8'(add)) : 9'd0);
    return (sum > 9'(LDR_MAX)) ? ldr_t'(LDR_MAX) : ldr_t'(sum);
  endfunction

  function automatic logic smaller(input total_t a_total, input sym_t a_sym, input total_t b_total,
                                   input sym_t b_sym);
    return {a_total, a_sym} < {b_total, b_sym};
  endfunction

  function automatic ldr_t last_ldr(input entry_t [NM_MAX-1:0] entries, input count_t count);
    return (count != '0) ? entries[IDX_W'(count-1'b1)].ldr : '0;
  endfunction

  // ==========================================================================
  // Check sequencing
  // ==========================================================================
  logic                busy;
  logic   [   IDX_W:0] ptr;
  logic   [NM_MAX-1:0] hit;
  logic                best_valid;
  total_t              best_total;
  sym_t                best_sym;
  logic                rd_valid;
  sym_t                rd_sym;
  ldr_t                rd_ldr;
  ldr_t                gamma_u;
  logic                read;
  logic                handoff;
  logic                start;
  logic                skip;

  assign read    = busy && u_done && (COUNT_W'(ptr) < v_count);
  assign handoff = busy && u_done && v_done && (COUNT_W'(ptr) == v_count) && !rd_valid;
  assign start   = next_arrived && next_active && (!busy || handoff);
  assign skip    = next_arrived && !next_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      cur_slot  <= '0;
      next_slot <= '0;
      next_lap  <= 1'b0;
      ptr       <= '0;
      rd_valid  <= 1'b0;
    end else begin
      if (start || skip) begin
        if (next_slot == SLOT_W'(SLOTS - 1)) begin
          next_slot <= '0;
          next_lap  <= !next_lap;
        end else begin
          next_slot <= next_slot + 1'b1;
        end
      end
      if (start) begin
        busy     <= 1'b1;
        cur_slot <= next_slot;
        ptr      <= '0;
      end else if (handoff) begin
        busy <= 1'b0;
      end else if (read) begin
        ptr <= ptr + 1'b1;
      end
      rd_valid <= read && !start;
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      rd_sym <= v_entries[IDX_W'(ptr)].sym;
      rd_ldr <= v_entries[IDX_W'(ptr)].ldr;
    end
    gamma_u <= gamma(u_count, last_ldr(u_entries, u_count), field, offset);
  end

  // ==========================================================================
  // Symbols of V against U
  // ==========================================================================
  logic   [NM_MAX-1:0] match;
  ldr_t                match_ldr;
  total_t              total;

  always_comb begin
    match     = '0;
    match_ldr = '0;
    for (int e = 0; e < NM_MAX; e++) begin
      match[e] = (COUNT_W'(e) < u_count) && (u_entries[e].sym == rd_sym);
      match_ldr |= match[e] ? u_entries[e].ldr : '0;
    end
    total = total_t'(rd_ldr) + ((match != '0) ? total_t'(match_ldr) : total_t'(gamma_u));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid <= 1'b0;
    end else if (start) begin
      best_valid <= 1'b0;
    end else if (rd_valid) begin
      best_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      hit <= '0;
    end else if (rd_valid) begin
      hit <= hit | match;
      if (!best_valid || smaller(total, rd_sym, best_total, best_sym)) begin
        best_total <= total;
        best_sym   <= rd_sym;
      end
    end
  end

  // ==========================================================================
  // Symbols of U missing from V
  // ==========================================================================
  // The minimum over U is split at PARTS partial results so that the view
  // read and the first levels fit the handoff cycle; the rest follows in the
  // final cycle beside gamma.
  localparam int unsigned PARTS = (NM_MAX >= 8) ? NM_MAX / 8 : 1;

  function automatic cand_t pick(input cand_t a, input cand_t b);
    if (!b.valid || (a.valid && ({a.ldr, a.sym} <= {b.ldr, b.sym}))) begin
      return a;
    end
    return b;
  endfunction

  cand_t u_part[PARTS];

  always_comb begin
    cand_t level[NM_MAX];
    for (int e = 0; e < NM_MAX; e++) begin
      level[e].valid = (COUNT_W'(e) < u_count) && !hit[e];
      level[e].ldr   = u_entries[e].ldr;
      level[e].sym   = u_entries[e].sym;
    end
    for (int width = NM_MAX; width > PARTS; width = (width + 1) / 2) begin
      for (int k = 0; k < (width + 1) / 2; k++) begin
        level[k] = (2 * k + 1 < width) ? pick(level[2*k], level[2*k+1]) : level[2*k];
      end
    end
    for (int k = 0; k < PARTS; k++) begin
      u_part[k] = level[k];
    end
  end

  // ==========================================================================
  // Final compare
  // ==========================================================================
  logic                 final_valid;
  logic    [SLOT_W-1:0] final_slot;
  cand_t                final_part    [PARTS];
  total_t               final_total;
  sym_t                 final_sym;
  ldr_t                 final_v_last;
  count_t               final_v_count;
  field_e               final_field;
  offset_t              final_offset;
  cand_t                final_u;
  total_t               u_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid <= 1'b0;
      res_valid   <= 1'b0;
    end else begin
      final_valid <= handoff;
      res_valid   <= final_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (handoff) begin
      final_slot    <= cur_slot;
      final_part    <= u_part;
      final_total   <= best_total;
      final_sym     <= best_sym;
      final_v_last  <= last_ldr(v_entries, v_count);
      final_v_count <= v_count;
      final_field   <= field;
      final_offset  <= offset;
    end
  end

  always_comb begin
    final_u = final_part[0];
    for (int k = 1; k < PARTS; k++) begin
      final_u = pick(final_u, final_part[k]);
    end
  end

  assign u_total = total_t'(final_u.ldr) + total_t'(gamma(
      final_v_count, final_v_last, final_field, final_offset
  ));

  always_ff @(posedge clk) begin
    if (final_valid) begin
      res_slot <= final_slot;
      res_sym <= (final_u.valid && smaller(
          u_total, final_u.sym, final_total, final_sym
      )) ? final_u.sym : final_sym;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_v_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) handoff |-> best_valid)
  else $error("bxb_cnp_dec: empty V message");

  a_single_match :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> $onehot0(match))
  else $error("bxb_cnp_dec: U holds a symbol twice");

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> !$isunknown(res_sym))
  else $error("bxb_cnp_dec: unknown decision");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
