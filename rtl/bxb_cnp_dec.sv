// ============================================================================
// bxb_cnp_dec.sv : decision unit of one CNP port
// ============================================================================

module bxb_cnp_dec
  import bxb_pkg::*;
#(
    parameter  cfg_t        CFG     = CFG_DEFAULT,
    parameter  int unsigned SLOTS   = CNP_CHECKS,
    parameter  int unsigned U_DEPTH = CNP_ENTRIES,
    localparam int unsigned NM_MAX  = CFG.nm_max,
    localparam int unsigned SLOT_W  = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned IDX_W   = $clog2(NM_MAX)
) (
    input logic clk,
    input logic rst_n,

    output logic [SLOT_W-1:0] next_slot,
    output logic              next_lap,
    input  logic              next_arrived,
    input  logic              next_active,
    output logic              take,
    output logic              busy,

    output logic    [    SLOT_W-1:0] cur_slot,
    input  field_e                   field,
    input  offset_t                  offset,
    input  logic                     minmax,
    input  ldr_t                     u_ldr     [U_DEPTH],
    input  sym_t                     u_sym     [U_DEPTH],
    input  logic    [CNP_ADDR_W-1:0] u_base,
    input  count_t                   u_count,
    input  logic                     u_done,
    output logic    [     IDX_W-1:0] v_index,
    input  entry_t                   v_entry,
    input  ldr_t                     v_last_ldr,
    input  count_t                   v_count,
    input  logic                     v_done,

    output logic              res_valid,
    output logic [SLOT_W-1:0] res_slot,
    output sym_t              res_sym
);

  localparam int unsigned TOTAL_W = LDR_W + 1;
  localparam int unsigned WINDOW = 32;
  localparam int unsigned WINDOWS = U_DEPTH / WINDOW;
  localparam int unsigned WINDOW_W = (WINDOWS > 1) ? $clog2(WINDOWS) : 1;
  localparam int unsigned LOW_W = $clog2(WINDOW);

  typedef logic [TOTAL_W-1:0] total_t;

  typedef struct packed {
    logic valid;
    ldr_t ldr;
    sym_t sym;
  } cand_t;

  // ==========================================================================
  // Gamma of a message from its count and last LDR
  // ==========================================================================
  // The mode picks the addend rather than the result, so the select sits
  // beside the ring read of the last LDR and not behind the adder.
  function automatic ldr_t gamma(input count_t count, input ldr_t last_ldr, input field_e gf,
                                 input offset_t add, input logic mm);
    logic [8:0] q;
    logic [7:0] missing;
    logic [7:0] log_missing;
    logic [8:0] distance;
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
    distance    = (log_missing > 8'(add)) ? 9'(log_missing - 8'(add)) : 9'd0;
    sum         = 9'(last_ldr) + (mm ? 9'(add) : distance);
    return (sum > 9'(LDR_MAX)) ? ldr_t'(LDR_MAX) : ldr_t'(sum);
  endfunction

  function automatic logic smaller(input total_t a_total, input sym_t a_sym, input total_t b_total,
                                   input sym_t b_sym);
    return {a_total, a_sym} < {b_total, b_sym};
  endfunction

  // ==========================================================================
  // Check sequencing
  // ==========================================================================
  logic   [       IDX_W:0] ptr;
  logic                    u_ready;
  logic   [    WINDOW-1:0] cand;
  logic   [  WINDOW_W-1:0] window;
  logic                    best_valid;
  total_t                  best_total;
  sym_t                    best_sym;
  logic                    rd_valid;
  sym_t                    rd_sym;
  ldr_t                    rd_ldr;
  ldr_t                    gamma_u;
  logic                    read;
  logic                    handoff;
  logic                    start;
  logic                    skip;
  logic   [  WINDOW_W-1:0] u_window;
  logic   [CNP_ADDR_W-1:0] u_last;

  // The U candidates are registered once U is complete, so reads of V start
  // a cycle later
  assign read    = busy && u_ready && (COUNT_W'(ptr) < v_count);
  assign handoff = busy && u_ready && v_done && (COUNT_W'(ptr) == v_count) && !rd_valid;
  assign start   = next_arrived && next_active && (!busy || handoff);
  assign skip    = next_arrived && !next_active;
  assign take    = start || skip;
  assign v_index = IDX_W'(ptr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      cur_slot  <= '0;
      next_slot <= '0;
      next_lap  <= 1'b0;
      ptr       <= '0;
      rd_valid  <= 1'b0;
      u_ready   <= 1'b0;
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
        u_ready  <= 1'b0;
      end else if (busy && u_done && !u_ready) begin
        u_ready <= 1'b1;
      end else if (handoff) begin
        busy <= 1'b0;
      end else if (read) begin
        ptr <= ptr + 1'b1;
      end
      rd_valid <= read && !start;
    end
  end

  // Last entry of U. A complete block holds 1 to 32 entries inside one
  // window, so only the low bits of the count are ORed in. The window is
  // clamped to the ring for the cycles in which no block is complete and the
  // value is unused.
  assign u_window = (32'(u_base >> LOW_W) < WINDOWS) ? WINDOW_W'(u_base >> LOW_W) : '0;
  assign u_last   = CNP_ADDR_W'({u_window, u_base[LOW_W-1:0] | LOW_W'(u_count - 1'b1)});

  always_ff @(posedge clk) begin
    if (read) begin
      rd_sym <= v_entry.sym;
      rd_ldr <= v_entry.ldr;
    end
    gamma_u <= gamma(u_count, u_ldr[u_last], field, offset, minmax);
  end

  // ==========================================================================
  // Window of the U block
  // ==========================================================================
  // A block of at most 32 entries starts at a multiple of its size, so it
  // lies inside one aligned 32-entry window of the ring. The window is chosen
  // by a register loaded with the candidate mask.
  ldr_t w_ldr[WINDOW];
  sym_t w_sym[WINDOW];

  always_comb begin
    for (int e = 0; e < WINDOW; e++) begin
      w_ldr[e] = '0;
      w_sym[e] = '0;
      for (int w = 0; w < WINDOWS; w++) begin
        if (window == WINDOW_W'(w)) begin
          w_ldr[e] = u_ldr[w*WINDOW+e];
          w_sym[e] = u_sym[w*WINDOW+e];
        end
      end
    end
  end

  // ==========================================================================
  // Symbols of V against U
  // ==========================================================================
  logic   [WINDOW-1:0] match;
  ldr_t                match_ldr;
  total_t              total;

  always_comb begin
    match     = '0;
    match_ldr = '0;
    for (int e = 0; e < WINDOW; e++) begin
      match[e] = cand[e] && (w_sym[e] == rd_sym);
      match_ldr |= match[e] ? w_ldr[e] : '0;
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

  // Entries of the block inside the window
  localparam int unsigned BLOCK_W = LOW_W + 2;

  logic [BLOCK_W-1:0] block_first;
  logic [BLOCK_W-1:0] block_end;

  assign block_first = BLOCK_W'(u_base[LOW_W-1:0]);
  assign block_end   = block_first + BLOCK_W'(u_count);

  // The window is reset and loaded from the clamped window, so it never
  // selects past the ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window <= '0;
    end else if (busy && u_done && !u_ready) begin
      window <= u_window;
    end
  end

  always_ff @(posedge clk) begin
    if (busy && u_done && !u_ready) begin
      for (int e = 0; e < WINDOW; e++) begin
        cand[e] <= (block_first <= BLOCK_W'(e)) && (BLOCK_W'(e) < block_end);
      end
    end else if (rd_valid) begin
      cand <= cand & ~match;
      if (!best_valid || smaller(total, rd_sym, best_total, best_sym)) begin
        best_total <= total;
        best_sym   <= rd_sym;
      end
    end
  end

  // ==========================================================================
  // Symbols of U missing from V
  // ==========================================================================
  // The minimum over the remaining candidates is split at PARTS partial
  // results in the handoff cycle, reduced in the next and compared with V
  // in the third, to keep each cycle short.
  localparam int unsigned PARTS = 4;

  function automatic cand_t pick(input cand_t a, input cand_t b);
    if (!b.valid || (a.valid && ({a.ldr, a.sym} <= {b.ldr, b.sym}))) begin
      return a;
    end
    return b;
  endfunction

  cand_t u_part[PARTS];

  always_comb begin
    cand_t level[WINDOW];
    for (int e = 0; e < WINDOW; e++) begin
      level[e].valid = cand[e];
      level[e].ldr   = w_ldr[e];
      level[e].sym   = w_sym[e];
    end
    for (int width = WINDOW; width > PARTS; width = (width + 1) / 2) begin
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
  logic                 part_valid;
  logic    [SLOT_W-1:0] part_slot;
  cand_t                part_u       [PARTS];
  total_t               part_total;
  sym_t                 part_sym;
  ldr_t                 part_v_last;
  count_t               part_v_count;
  field_e               part_field;
  offset_t              part_offset;
  logic                 part_minmax;
  logic                 final_valid;
  logic    [SLOT_W-1:0] final_slot;
  cand_t                final_u;
  ldr_t                 final_gamma;
  total_t               final_total;
  sym_t                 final_sym;
  cand_t                part_best;
  total_t               u_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid  <= 1'b0;
      final_valid <= 1'b0;
      res_valid   <= 1'b0;
    end else begin
      part_valid  <= handoff;
      final_valid <= part_valid;
      res_valid   <= final_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (handoff) begin
      part_slot    <= cur_slot;
      part_u       <= u_part;
      part_total   <= best_total;
      part_sym     <= best_sym;
      part_v_last  <= v_last_ldr;
      part_v_count <= v_count;
      part_field   <= field;
      part_offset  <= offset;
      part_minmax  <= minmax;
    end
  end

  // Balanced tree, lower index on the left, so ties keep the first group
  always_comb begin
    cand_t level[PARTS];
    level = part_u;
    for (int width = PARTS; width > 1; width = (width + 1) / 2) begin
      for (int k = 0; k < (width + 1) / 2; k++) begin
        level[k] = (2 * k + 1 < width) ? pick(level[2*k], level[2*k+1]) : level[2*k];
      end
    end
    part_best = level[0];
  end

  always_ff @(posedge clk) begin
    if (part_valid) begin
      final_slot  <= part_slot;
      final_u     <= part_best;
      final_gamma <= gamma(part_v_count, part_v_last, part_field, part_offset, part_minmax);
      final_total <= part_total;
      final_sym   <= part_sym;
    end
  end

  assign u_total = total_t'(final_u.ldr) + total_t'(final_gamma);

  always_ff @(posedge clk) begin
    if (final_valid) begin
      res_slot <= final_slot;
      res_sym <= (final_u.valid && smaller(
          u_total, final_u.sym, final_total, final_sym
      )) ? final_u.sym : final_sym;
    end
  end

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if (U_DEPTH % WINDOW != 0 || U_DEPTH > (1 << CNP_ADDR_W)) begin : g_bad_depth
    $error(
        "bxb_cnp_dec: U depth %0d not a multiple of %0d up to %0d", U_DEPTH, WINDOW, 1 << CNP_ADDR_W
    );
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

  a_block_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && u_done && !u_ready |-> (32'(u_base) + 32'(u_count) <= U_DEPTH) && (u_count != '0)
                                  && (32'(u_base) % WINDOW + 32'(u_count) <= WINDOW))
  else $error("bxb_cnp_dec: U block past the ring, across a window or empty");

  a_last_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
                   read |-> (32'(u_last) == 32'(u_base) + 32'(u_count) - 1))
  else $error("bxb_cnp_dec: last U entry outside its block");

  // Windows past the ring take the default of w_ldr and w_sym
  a_window_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(window) < WINDOWS)
  else $error("bxb_cnp_dec: U window past the ring");

  // Gamma of U by the formula of each mode, with the select on the result
  function automatic ldr_t mode_gamma(input count_t count, input ldr_t last_ldr, input field_e gf,
                                      input offset_t add, input logic mm);
    int unsigned q;
    int          value;
    q = (gf == GF16) ? 16 : ((gf == GF64) ? 64 : 256);
    if (32'(count) >= q) begin
      return ldr_t'(LDR_MAX);
    end
    if (mm) begin
      value = int'(last_ldr) + int'(add);
    end else begin
      value = int'(bxb_gf_tables_pkg::LQ[q-32'(count)]) - int'(add);
      value = int'(last_ldr) + ((value > 0) ? value : 0);
    end
    return ldr_t'((value > int'(LDR_MAX)) ? int'(LDR_MAX) : value);
  endfunction

  a_gamma_u_mode :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> gamma_u == mode_gamma(
      u_count, u_ldr[u_last], field, offset, minmax
  ))
  else $error("bxb_cnp_dec: gamma of U differs from the gamma of the check's mode");

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> !$isunknown(res_sym))
  else $error("bxb_cnp_dec: unknown decision");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
