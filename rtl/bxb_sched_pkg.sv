// ============================================================================
// bxb_sched_pkg.sv : decoder control types and address arithmetic
// ============================================================================

// Every unit uses a different subset of these constants
/* verilator lint_off UNUSEDPARAM */
package bxb_sched_pkg;

  import bxb_pkg::*;

  // ==========================================================================
  // Sizes shared by the control units
  // ==========================================================================
  localparam int unsigned LANE_W_MAX = 4;  // up to 16 lanes
  localparam int unsigned GROUP_W = 4;  // group index, Z/lanes up to 16
  localparam int unsigned EDGE_IDX_W = 11;  // lane-local edge index
  localparam int unsigned EDGE_ROW_W = 10;  // edge index div 3
  localparam int unsigned EDGE_BANKS = 3;

  // Pipeline depths of bxb_perm, which the scheduler tracks in lockstep
  localparam int unsigned PERM_RD_LATENCY = 1;
  localparam int unsigned PERM_MUL_LATENCY = 2;
  localparam int unsigned PERM_DIV_LATENCY = 3;

  // Readout of an intrinsic word, request to data, with the bank mux registered
  localparam int unsigned SYM_RD_LATENCY = 2;

  // ==========================================================================
  // Group tag carried through the VNU and the CNP
  // ==========================================================================
  typedef struct packed {
    logic [ROW_W-1:0]   layer;
    logic [GROUP_W-1:0] group;
    logic [PORT_W-1:0]  port;
    logic [DC_W-1:0]    dc;
    sym_t               h;
    logic               iter_last;  // last group of its iteration
  } dec_tag_t;

  // ==========================================================================
  // Frame settings taken from the job
  // ==========================================================================
  typedef struct packed {
    field_e            field;
    zsel_e             zsel;
    logic [NM_W-1:0]   nm;
    offset_t           offset;
    logic              minmax;
    logic [ROW_W:0]    mb;
    logic [COL_W:0]    nb;
    logic [ITER_W-1:0] iters;
    logic              early_stop;
  } frame_cfg_t;

  // Finished frame handed to the output stage
  typedef struct packed {
    logic [SEQ_W-1:0]      seq;
    logic [AXI_ADDR_W-1:0] dec_addr;
    logic                  crc_check;
    field_e                field;
    zsel_e                 zsel;
    logic [ROW_W:0]        mb;
    logic [COL_W:0]        nb;
    logic                  half;
    logic [ITER_W-1:0]     iters;
    logic                  success;
    logic                  aborted;
    logic                  sym_out;
    logic [NM_W-1:0]       sym_k;
    logic [AXI_ADDR_W-1:0] sym_addr;
  } frame_rec_t;

  // One block of a column, seen from the syndrome
  typedef struct packed {
    logic [ROW_W-1:0]   row;
    logic [SHIFT_W-1:0] shift;
    sym_t               h;
  } col_slot_t;

  // Read control common to all lanes of one VNU beat
  typedef struct packed {
    logic       first;
    logic       last;
    logic [1:0] dv;
    logic       absent1;
    logic       absent2;
    logic       soft_pass;  // soft pass beat
    logic       pass2;      // V1 from the stored pass-1 list
  } rd_ctl_t;

  // ==========================================================================
  // Slot placement of one port of one group, bank domain
  // ==========================================================================
  // Banks at or above wrap hold block bq of the column, banks below it hold
  // block bq + 1 (mod Z/lanes).
  typedef struct packed {
    logic [LANE_W_MAX-1:0] wrap;
    logic [GROUP_W-1:0]    block_upper;
    logic [GROUP_W-1:0]    block_lower;
    logic [SYMIDX_W-1:0]   node_upper;
    logic [SYMIDX_W-1:0]   node_lower;
    logic [EDGE_ROW_W-1:0] row_upper;
    logic [1:0]            bank_upper;
    logic [EDGE_ROW_W-1:0] row_lower;
    logic [1:0]            bank_lower;
  } port_addr_t;

  // The same placement before the edge indices are split into row and bank
  typedef struct packed {
    logic [LANE_W_MAX-1:0] wrap;
    logic [GROUP_W-1:0]    block_upper;
    logic [GROUP_W-1:0]    block_lower;
    logic [SYMIDX_W-1:0]   node_upper;
    logic [SYMIDX_W-1:0]   node_lower;
    logic [EDGE_IDX_W-1:0] edge_upper;
    logic [EDGE_IDX_W-1:0] edge_lower;
  } port_edges_t;

  // Edge slot location: RAM bank (index mod 3) and row (index div 3)
  typedef struct packed {
    logic [EDGE_ROW_W-1:0] row;
    logic [1:0]            bank;
  } slot_loc_t;

  // ==========================================================================
  // Message memory requests, one per bank
  // ==========================================================================
  typedef struct packed {
    logic [SYMIDX_W-1:0] node;   // lane-local node index
    logic                beat;
    slot_loc_t           v1;
    logic                v2_en;
    slot_loc_t           v2;
  } mem_rd_req_t;

  typedef struct packed {
    logic [SYMIDX_W-1:0] node;
    logic                beat;
    slot_loc_t           slot;
    logic                dec_en;  // decision and count with the first beat
  } mem_wr_req_t;

  // Soft pass write into the decode half, same node and beat in every bank
  typedef struct packed {
    logic [SYMIDX_W-1:0] node;
    logic                beat;
  } soft_wr_req_t;

  // Readout of one intrinsic word by the output stage
  typedef struct packed {
    logic                  half;
    logic [LANE_W_MAX-1:0] bank;
    logic [SYMIDX_W-1:0]   node;
    logic                  beat;
  } sym_rd_req_t;

  // ==========================================================================
  // Arithmetic
  // ==========================================================================

  // Reciprocal multiply, exact for every index below 2048
  function automatic slot_loc_t div3(input logic [EDGE_IDX_W-1:0] index);
    logic      [EDGE_IDX_W+10-1:0] product;
    logic      [   EDGE_IDX_W-1:0] row;
    logic      [              1:0] rest;
    slot_loc_t                     loc;
    product  = (EDGE_IDX_W + 10)'(index) * (EDGE_IDX_W + 10)'(683);
    row      = EDGE_IDX_W'(product >> 11);
    rest     = 2'(index - EDGE_IDX_W'(row + (row << 1)));
    loc.row  = EDGE_ROW_W'(row);
    loc.bank = rest[1:0];
    return loc;
  endfunction

  // Location of slot x of a node whose slot 0 sits at base
  function automatic slot_loc_t slot_step(input slot_loc_t base, input logic [1:0] slot);
    logic [2:0] bank;
    slot_loc_t loc;
    bank = 3'(base.bank) + 3'(slot);
    loc  = base;
    if (bank >= 3'd3) begin
      loc.bank = 2'(bank - 3'd3);
      loc.row  = base.row + 1'b1;
    end else begin
      loc.bank = bank[1:0];
    end
    return loc;
  endfunction

  // Blocks of lanes nodes in one circulant
  function automatic logic [GROUP_W:0] circulant_blocks(input zsel_e zsel,
                                                        input int unsigned lane_w);
    return (GROUP_W + 1)'((int'(zsel) + 1) << (LANE_W_MAX - lane_w));
  endfunction

  // Placement of the lanes nodes that one port of group g reaches
  /* verilator lint_off UNUSEDSIGNAL */
  // Column, coefficient and slot of the port do not affect its placement
  function automatic port_edges_t port_edges(input port_info_t info,
                                             input logic [GROUP_W-1:0] group, input zsel_e zsel,
                                             input int unsigned lane_w);
    logic        [     GROUP_W:0] blocks;
    logic        [     GROUP_W:0] block;
    logic        [     GROUP_W:0] block_next;
    logic        [  SYMIDX_W-1:0] node_base;
    logic        [EDGE_IDX_W-1:0] edge_base;
    port_edges_t                  edges;

    blocks = circulant_blocks(zsel, lane_w);
    block  = (GROUP_W + 1)'(group) + (GROUP_W + 1)'(info.shift >> lane_w);
    if (block >= blocks) begin
      block = block - blocks;
    end
    block_next = block + 1'b1;
    if (block_next == blocks) begin
      block_next = '0;
    end

    node_base         = info.node_base << (LANE_W_MAX - lane_w);
    edge_base         = EDGE_IDX_W'(info.edge_base) << (LANE_W_MAX - lane_w);

    edges.wrap        = LANE_W_MAX'(info.shift & SHIFT_W'((1 << lane_w) - 1));
    edges.block_upper = GROUP_W'(block);
    edges.block_lower = GROUP_W'(block_next);
    edges.node_upper  = node_base + SYMIDX_W'(block);
    edges.node_lower  = node_base + SYMIDX_W'(block_next);
    edges.edge_upper  = edge_base + EDGE_IDX_W'(block) * EDGE_IDX_W'(info.dv);
    edges.edge_lower  = edge_base + EDGE_IDX_W'(block_next) * EDGE_IDX_W'(info.dv);
    return edges;
  endfunction

  function automatic port_addr_t port_place(input port_edges_t edges);
    slot_loc_t  loc_upper;
    slot_loc_t  loc_lower;
    port_addr_t addr;

    loc_upper        = div3(edges.edge_upper);
    loc_lower        = div3(edges.edge_lower);

    addr.wrap        = edges.wrap;
    addr.block_upper = edges.block_upper;
    addr.block_lower = edges.block_lower;
    addr.node_upper  = edges.node_upper;
    addr.node_lower  = edges.node_lower;
    addr.row_upper   = loc_upper.row;
    addr.bank_upper  = loc_upper.bank;
    addr.row_lower   = loc_lower.row;
    addr.bank_lower  = loc_lower.bank;
    return addr;
  endfunction

  function automatic port_addr_t port_addr(input port_info_t info, input logic [GROUP_W-1:0] group,
                                           input zsel_e zsel, input int unsigned lane_w);
    return port_place(port_edges(info, group, zsel, lane_w));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Other slots of a node, V1 from the earlier block row
  function automatic logic [1:0] other_slot(input logic [1:0] slot, input logic second);
    if (!second) begin
      return (slot == 2'd0) ? 2'd1 : 2'd0;
    end
    return (slot == 2'd2) ? 2'd1 : 2'd2;
  endfunction

  // ==========================================================================
  // GF(2^m) helpers
  // ==========================================================================
  function automatic sym_t field_poly(input field_e field);
    case (field)
      GF16:    return 8'h03;
      GF64:    return 8'h03;
      default: return 8'h1d;
    endcase
  endfunction

  function automatic sym_t field_top(input field_e field);
    case (field)
      GF16:    return 8'h08;
      GF64:    return 8'h20;
      default: return 8'h80;
    endcase
  endfunction

  function automatic sym_t field_mask(input field_e field);
    case (field)
      GF16:    return 8'h0f;
      GF64:    return 8'h3f;
      default: return 8'hff;
    endcase
  endfunction

  // Multiply by alpha
  function automatic sym_t times_alpha(input sym_t value, input field_e field);
    sym_t shifted;
    shifted = (value << 1) & field_mask(field);
    if ((value & field_top(field)) != '0) begin
      shifted = shifted ^ field_poly(field);
    end
    return shifted;
  endfunction

  typedef logic [BITS_MAX-1:0][SYM_W-1:0] gf_matrix_t;

  // Columns c * alpha^k, zero above the field width
  function automatic gf_matrix_t gf_columns(input sym_t column0, input field_e field);
    gf_matrix_t matrix;
    sym_t       column;
    column = column0;
    for (int unsigned k = 0; k < BITS_MAX; k++) begin
      matrix[k] = (k < field_bits(field)) ? column : '0;
      column    = times_alpha(column, field);
    end
    return matrix;
  endfunction

  function automatic sym_t gf_apply(input gf_matrix_t matrix, input sym_t value);
    sym_t product;
    product = '0;
    for (int unsigned k = 0; k < BITS_MAX; k++) begin
      if (value[k]) begin
        product = product ^ matrix[k];
      end
    end
    return product;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
