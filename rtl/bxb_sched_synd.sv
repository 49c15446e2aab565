// ============================================================================
// bxb_sched_synd.sv : incremental syndrome of the stored decisions
// ============================================================================

module bxb_sched_synd
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    parameter  cfg_t        CFG   = CFG_DEFAULT,
    localparam int unsigned LANES = CFG.lanes
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each unit takes the settings it needs
    input  frame_cfg_t             cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  col_slot_t              col_table  [CFG.nb_max][3],
    // Write slot, one cycle ahead of the decision change
    input  logic                   upd_valid,
    input  port_addr_t             upd_addr,
    input  logic       [COL_W-1:0] upd_col,
    input  logic       [      1:0] upd_dv,
    input  logic                   upd_mark,
    input  logic                   delta_valid,
    input  sym_t                   delta      [     LANES],
    // Zero test after each marked write
    output logic                   zero_valid,
    output logic                   zero_all,
    output logic                   busy
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned BLOCKS_MAX = 64 / LANES;
  localparam int unsigned BLOCK_W = (BLOCKS_MAX > 1) ? $clog2(BLOCKS_MAX) : 1;
  localparam int unsigned DEPTH = CFG.mb_max * BLOCKS_MAX;
  localparam int unsigned ENTRY_IDX_W = $clog2(DEPTH);
  localparam int unsigned COL_SPAN = 2 ** COL_W;

  typedef struct packed {
    logic                   valid;
    logic [ENTRY_IDX_W-1:0] entry;
    sym_t                   value;
  } synd_upd_t;

  // ==========================================================================
  // Column lookup and coefficient matrices
  // ==========================================================================
  logic             s1_valid;
  logic             s1_mark;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the block indices place a check
  port_addr_t       s1_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [1:0] s1_dv;
  col_slot_t        s1_slot  [3];
  gf_matrix_t       s1_matrix[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_mark  <= 1'b0;
    end else begin
      s1_valid <= upd_valid;
      s1_mark  <= upd_mark;
    end
  end

  // Column records over every column index
  // The column register is read in every cycle but loaded only with a write
  // slot, and reset leaves it open. An index past the table reads the entry
  // half the span below it, so the top index bit selects only among the
  // last columns. S1 does not load those reads.
  col_slot_t col_read[COL_SPAN][3];

  for (genvar col = 0; col < COL_SPAN; col++) begin : g_col_read
    localparam int unsigned FOLDED = col % (COL_SPAN / 2);
    localparam int unsigned KEPT = (col < CFG.nb_max) ? col :
        (FOLDED < CFG.nb_max) ? FOLDED : CFG.nb_max - 1;
    for (genvar x = 0; x < 3; x++) begin : g_slot_read
      assign col_read[col][x] = col_table[KEPT][x];
    end
  end

  logic s1_clk;

  bxb_clk_gate u_s1_gate (
      .clk        (clk),
      .enable     (upd_valid),
      .test_enable(1'b0),
      .clk_gated  (s1_clk)
  );

  always_ff @(posedge s1_clk) begin
    s1_addr <= upd_addr;
    s1_dv   <= upd_dv;
    for (int unsigned x = 0; x < 3; x++) begin
      s1_slot[x]   <= col_read[upd_col][x];
      s1_matrix[x] <= gf_columns(col_read[upd_col][x].h, cfg.field);
    end
  end

  // ==========================================================================
  // Products, check positions and node-to-check rotation
  // ==========================================================================
  logic      [GROUP_W:0] blocks;
  logic                  s2_mark;
  synd_upd_t             s2_upd  [3][LANES];

  assign blocks = circulant_blocks(cfg.zsel, LANE_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_mark <= 1'b0;
    end else begin
      s2_mark <= s1_mark;
    end
  end

  for (genvar x = 0; x < 3; x++) begin : g_slot
    synd_upd_t              node_upd [LANES];
    synd_upd_t              check_upd[LANES];
    logic      [LANE_W-1:0] rot;

    assign rot = LANE_W'(s1_slot[x].shift);

    // Check t = (v - s) mod Z of the node v in bank b
    always_comb begin
      for (int unsigned b = 0; b < LANES; b++) begin
        logic [  GROUP_W:0] block;
        logic [  GROUP_W:0] shift_block;
        logic [  GROUP_W:0] borrow;
        logic [GROUP_W+1:0] diff;
        block       = (32'(s1_addr.wrap) <= b) ? (GROUP_W + 1)'(s1_addr.block_upper)
                                               : (GROUP_W + 1)'(s1_addr.block_lower);
        shift_block = (GROUP_W + 1)'(s1_slot[x].shift >> LANE_W);
        borrow = (GROUP_W + 1)'(b < 32'(rot));
        diff = (GROUP_W + 2)'(block) - (GROUP_W + 2)'(shift_block) - (GROUP_W + 2)'(borrow);
        if (diff[GROUP_W+1]) begin
          diff = diff + (GROUP_W + 2)'(blocks);
        end
        node_upd[b].valid = s1_valid && delta_valid && (2'(x) < s1_dv);
        node_upd[b].entry = ENTRY_IDX_W'({s1_slot[x].row, BLOCK_W'(diff)});
        node_upd[b].value = gf_apply(s1_matrix[x], delta[b]);
      end
    end

    bxb_perm_shift #(
        .LANES   (LANES),
        .elem_t  (synd_upd_t),
        .TO_BANKS(1'b0)
    ) u_rotate (
        .clk     (clk),
        .rst_n   (rst_n),
        .rot     (rot),
        .in_data (node_upd),
        .out_data(check_upd)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s2_upd[x] <= '{default: '0};
      end else begin
        s2_upd[x] <= check_upd;
      end
    end
  end

  // ==========================================================================
  // Syndromes, one bank per check lane
  // ==========================================================================
  logic             s3_mark;
  logic             s4_mark;
  logic [LANES-1:0] bank_nonzero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_mark <= 1'b0;
      s4_mark <= 1'b0;
    end else begin
      s3_mark <= s2_mark;
      s4_mark <= s3_mark;
    end
  end

  for (genvar c = 0; c < LANES; c++) begin : g_bank
    sym_t             synd      [DEPTH];
    logic [DEPTH-1:0] nonzero;
    logic             bank_load;
    logic             bank_clk;

    // The bank is clocked only when it takes an update or a clear. An entry
    // without a change holds, so the gate changes no value.
    assign bank_load = clear || s2_upd[0][c].valid || s2_upd[1][c].valid || s2_upd[2][c].valid;

    bxb_clk_gate u_gate (
        .clk        (clk),
        .enable     (bank_load),
        .test_enable(1'b0),
        .clk_gated  (bank_clk)
    );

    for (genvar e = 0; e < DEPTH; e++) begin : g_entry
      sym_t change;

      always_comb begin
        change = '0;
        for (int unsigned x = 0; x < 3; x++) begin
          if (s2_upd[x][c].valid && s2_upd[x][c].entry == ENTRY_IDX_W'(e)) begin
            change = change ^ s2_upd[x][c].value;
          end
        end
      end

      always_ff @(posedge bank_clk or negedge rst_n) begin
        if (!rst_n) begin
          synd[e]    <= '0;
          nonzero[e] <= 1'b0;
        end else if (clear) begin
          synd[e]    <= '0;
          nonzero[e] <= 1'b0;
        end else begin
          synd[e]    <= synd[e] ^ change;
          nonzero[e] <= ((synd[e] ^ change) != '0);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_nonzero[c] <= 1'b0;
      end else begin
        bank_nonzero[c] <= |nonzero;
      end
    end
  end

  // ==========================================================================
  // Zero test
  // ==========================================================================
  // The mark reaches the answer register one cycle after the bank flags
  // include its own update.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_valid <= 1'b0;
      zero_all   <= 1'b0;
    end else begin
      zero_valid <= s4_mark;
      zero_all   <= ~|bank_nonzero;
    end
  end

  assign busy = s1_valid || s1_mark || s2_mark || s3_mark || s4_mark ||
                (|{s2_upd[0][0].valid, s2_upd[1][0].valid, s2_upd[2][0].valid});

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Check banks with two updates of one entry, or one past the table
  logic [LANES-1:0] upd_twice;
  logic [LANES-1:0] upd_outside;

  always_comb begin
    for (int unsigned c = 0; c < LANES; c++) begin
      upd_twice[c]   = 1'b0;
      upd_outside[c] = 1'b0;
      for (int unsigned x = 0; x < 3; x++) begin
        for (int unsigned y = x + 1; y < 3; y++) begin
          if (s2_upd[x][c].valid && s2_upd[y][c].valid &&
              s2_upd[x][c].entry == s2_upd[y][c].entry) begin
            upd_twice[c] = 1'b1;
          end
        end
        if (s2_upd[x][c].valid && 32'(s2_upd[x][c].entry) >= DEPTH) begin
          upd_outside[c] = 1'b1;
        end
      end
    end
  end

  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_distinct_entries :
  assert property (@(posedge clk) disable iff (!rst_n) upd_twice == '0)
  else $error("bxb_sched_synd: banks %b update one check twice", upd_twice);

  a_entry_range :
  assert property (@(posedge clk) disable iff (!rst_n) upd_outside == '0)
  else $error("bxb_sched_synd: banks %b update a check outside the table", upd_outside);

  a_col_range :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid |-> (32'(upd_col) < CFG.nb_max))
  else $error("bxb_sched_synd: write slot of column %0d past the column table", upd_col);

  a_delta_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) delta_valid |-> s1_valid)
  else $error("bxb_sched_synd: decision change without its write slot");

  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !busy)
  else $error("bxb_sched_synd: cleared with updates in flight");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
