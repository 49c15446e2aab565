// ============================================================================
// bxb_codetab.sv : double-buffered code table with commit validation
// ============================================================================

module bxb_codetab
  import bxb_pkg::*;
  import bxb_host_pkg::*;
#(
    parameter cfg_t CFG       = CFG_DEFAULT,
    parameter type  ct_req_t  = bxb_pkg::ct_req_t,
    parameter type  ct_rsp_t  = bxb_pkg::ct_rsp_t,
    parameter type  enc_req_t = bxb_pkg::enc_ct_req_t,
    parameter type  enc_rsp_t = bxb_pkg::enc_ct_rsp_t,
    parameter type  solve_t   = bxb_pkg::enc_solve_t
) (
    input logic clk,
    input logic rst_n,

    // Host window, inactive slot of each code. A read is requested one
    // cycle before it takes place and its word is returned the cycle after.
    input  logic                     win_wr_valid,
    input  logic [       CODE_W-1:0] win_wr_code,
    input  logic [CT_WORD_IDX_W-1:0] win_wr_word,
    input  logic [    CT_WORD_W-1:0] win_wr_data,
    input  logic                     win_rd_valid,
    input  logic [       CODE_W-1:0] win_rd_code,
    input  logic [CT_WORD_IDX_W-1:0] win_rd_word,
    output logic [    CT_WORD_W-1:0] win_rd_data,
    input  logic                     commit_valid,
    input  logic [             15:0] commit_mask,

    // Per-code status
    output logic [15:0] code_active,
    output logic [15:0] code_valid,
    output logic [15:0] code_encodable,
    output logic [15:0] code_busy,

    // Descriptor validation
    input  logic       [CODE_W-1:0] lookup_code,
    output ct_lookup_t              lookup,
    input  logic                    hold_valid,
    input  logic       [CODE_W-1:0] hold_code,
    input  logic                    hold_slot,
    input  logic       [       1:0] release_valid,
    input  logic       [CODE_W-1:0] release_code [2],
    input  logic                    release_slot [2],

    // Scheduler row reads, one cycle latency
    input  logic    ct_req_valid,
    input  ct_req_t ct_req,
    output logic    ct_rsp_valid,
    output ct_rsp_t ct_rsp,

    // Encoder row reads, after the scheduler's
    input  logic     enc_req_valid,
    output logic     enc_req_ready,
    input  enc_req_t enc_req,
    output logic     enc_rsp_valid,
    output enc_rsp_t enc_rsp
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned CODES = CFG.codes;
  localparam int unsigned SLOTS = 2 * CODES;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned BLOCKS_MAX = CFG.mb_max * CFG.ports;
  localparam int unsigned WIN_DEPTH = SLOTS * BLOCKS_MAX;
  localparam int unsigned WIN_ADDR_W = $clog2(WIN_DEPTH);
  localparam int unsigned NB_MAX = CFG.nb_max;
  localparam int unsigned COL_SPAN = 2 ** COL_W;
  localparam int unsigned HOLD_W = 3;
  localparam int unsigned WEIGHT_W = 2;
  localparam int unsigned DC_MIN = 4;
  localparam int unsigned DC_MAX = CFG.ports;

  typedef logic [SLOT_W-1:0] slot_idx_t;

  typedef enum logic [3:0] {
    VAL_IDLE,
    VAL_HEADER,
    VAL_COUNT,
    VAL_COUNT_END,
    VAL_COLUMNS,
    VAL_ROWS,
    VAL_ROWS_END,
    VAL_SOLVE,
    VAL_DONE
  } val_state_e;

  // ==========================================================================
  // Per-slot state
  // ==========================================================================
  ct_header_t                header         [SLOTS];
  logic       [SYMIDX_W-1:0] slot_n         [SLOTS];
  logic       [SYMIDX_W-1:0] slot_k         [SLOTS];
  logic       [   SLOTS-1:0] slot_valid;
  logic       [   SLOTS-1:0] slot_encodable;
  solve_t                    slot_solve     [SLOTS];
  logic       [   CODES-1:0] active;
  logic       [   CODES-1:0] pending;
  logic       [  HOLD_W-1:0] hold_count     [SLOTS];

  function automatic slot_idx_t slot_index(input logic [CODE_W-1:0] code, input logic slot);
    return slot_idx_t'({code, slot});
  endfunction

  function automatic logic [WIN_ADDR_W-1:0] win_addr(input slot_idx_t index,
                                                     input logic [CT_BLOCK_IDX_W-1:0] block);
    return WIN_ADDR_W'(index) * WIN_ADDR_W'(BLOCKS_MAX) + WIN_ADDR_W'(block);
  endfunction

  // Z / 16, 1 to 4
  function automatic logic [2:0] z_units(input zsel_e zsel);
    return 3'(zsel) + 3'd1;
  endfunction

  function automatic logic [SYMIDX_W+2:0] times_z(input logic [SYMIDX_W-1:0] value,
                                                  input zsel_e zsel);
    logic [SYMIDX_W+2:0] scaled;
    case (zsel)
      Z16:     scaled = (SYMIDX_W + 3)'(value);
      Z32:     scaled = (SYMIDX_W + 3)'(value) << 1;
      Z48:     scaled = ((SYMIDX_W + 3)'(value) << 1) + (SYMIDX_W + 3)'(value);
      default: scaled = (SYMIDX_W + 3)'(value) << 2;
    endcase
    return scaled << 4;
  endfunction

  // ==========================================================================
  // Validation state
  // ==========================================================================
  val_state_e                      val_state;
  val_state_e                      val_state_next;
  logic       [        CODE_W-1:0] val_code;
  slot_idx_t                       val_slot;
  // Spare header bits are kept only for host read-back
  /* verilator lint_off UNUSEDSIGNAL */
  ct_header_t                      val_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            val_error;
  logic       [CT_BLOCK_IDX_W-1:0] issue_index;
  logic                            issue_done;
  logic                            data_valid;
  logic                            data_first;
  logic                            data_last;
  logic       [      WEIGHT_W-1:0] weight          [NB_MAX];
  logic       [      WEIGHT_W-1:0] seen            [NB_MAX];
  logic       [      SYMIDX_W-1:0] edge_base       [NB_MAX];
  logic       [      SYMIDX_W-1:0] edge_sum;
  logic       [         COL_W-1:0] column;
  logic       [         ROW_W-1:0] prev_row;
  logic       [         COL_W-1:0] prev_col;
  logic       [               3:0] row_blocks;
  row_info_t                       row_acc;
  logic       [         ROW_W-1:0] row_acc_row;

  logic                            val_busy;
  logic                            solve_done;
  logic                            solve_encodable;
  solve_t                          solve_result;
  logic       [        CODE_W-1:0] next_code;
  logic                            next_found;

  always_comb begin
    next_found = 1'b0;
    next_code  = '0;
    for (int code = CODES - 1; code >= 0; code--) begin
      if (pending[code]) begin
        next_found = 1'b1;
        next_code  = CODE_W'(code);
      end
    end
  end

  assign val_busy = (val_state != VAL_IDLE);

  // ==========================================================================
  // Window RAM, host reads win over validation reads
  // ==========================================================================
  logic                      win_ram_wr_en;
  logic [    WIN_ADDR_W-1:0] win_ram_wr_addr;
  logic                      win_ram_rd_next;
  logic [    WIN_ADDR_W-1:0] win_ram_rd_addr_next;
  logic [     CT_WORD_W-1:0] win_ram_rd_data;
  logic                      host_rd_q;
  logic [        CODE_W-1:0] host_rd_code_q;
  logic [ CT_WORD_IDX_W-1:0] host_rd_word_q;
  logic                      host_rd_block;
  logic                      host_rd_block_next;
  logic                      val_rd_want;
  logic                      val_rd_want_next;
  logic                      val_rd_go;
  logic [CT_BLOCK_IDX_W-1:0] issue_index_next;
  logic                      issue_done_next;
  logic [         CODES-1:0] active_next;
  logic                      host_rd_header_q;
  logic [     CT_WORD_W-1:0] host_header_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rd_q      <= 1'b0;
      host_rd_code_q <= '0;
      host_rd_word_q <= '0;
    end else begin
      host_rd_q <= win_rd_valid;
      if (win_rd_valid) begin
        host_rd_code_q <= win_rd_code;
        host_rd_word_q <= win_rd_word;
      end
    end
  end

  assign host_rd_block = host_rd_q && (host_rd_word_q != '0);
  assign val_rd_want = ((val_state == VAL_COUNT) || (val_state == VAL_ROWS)) && !issue_done;
  assign val_rd_go = val_rd_want && !host_rd_block;
  assign win_ram_wr_en = win_wr_valid && (win_wr_word != '0);
  assign win_ram_wr_addr = win_addr(
      slot_index(win_wr_code, !active[win_wr_code]), CT_BLOCK_IDX_W'(win_wr_word - 1'b1)
  );

  bxb_ram_1r1w #(
      .WIDTH     (CT_WORD_W),
      .DEPTH     (WIN_DEPTH),
      .READ_AHEAD(1'b1),
      .LATE_WRITE(1'b1)
  ) u_window (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (win_ram_wr_en),
      .wr_addr(win_ram_wr_addr),
      .wr_data(win_wr_data),
      .rd_en  (win_ram_rd_next),
      .rd_addr(win_ram_rd_addr_next),
      .rd_data(win_ram_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rd_header_q <= 1'b0;
      host_header_q    <= '0;
    end else begin
      host_rd_header_q <= host_rd_q && (host_rd_word_q == '0);
      if (host_rd_q && (host_rd_word_q == '0)) begin
        host_header_q <= header[slot_index(host_rd_code_q, !active[host_rd_code_q])];
      end
    end
  end

  assign win_rd_data = host_rd_header_q ? host_header_q : win_ram_rd_data;

  // ==========================================================================
  // Header checks
  // ==========================================================================
  ct_header_t                check_header;
  logic                      header_ok;
  logic       [SYMIDX_W+2:0] check_n;
  logic       [SYMIDX_W+2:0] check_edges;

  assign check_header = header[val_slot];
  assign check_n = times_z(SYMIDX_W'(check_header.nb), check_header.zsel);
  assign check_edges = times_z(SYMIDX_W'(check_header.blocks), check_header.zsel);
  assign header_ok    = (check_header.field != 2'd3)
                     && (check_header.mb != '0)
                     && (32'(check_header.mb) <= CFG.mb_max)
                     && (check_header.nb > COL_W'(check_header.mb))
                     && (32'(check_header.nb) <= CFG.nb_max)
                     && (32'(check_n) <= CFG.n_max)
                     && (check_header.blocks != '0)
                     && (32'(check_header.blocks) <= BLOCKS_MAX)
                     && (32'(check_edges) <= CFG.edge_max);

  // ==========================================================================
  // Block checks
  // ==========================================================================
  ct_block_t             block;
  logic                  block_ok;
  logic                  block_order_ok;
  logic                  block_new_row;
  logic                  h_in_field;
  logic                  row_count_ok;

  logic      [COL_W-1:0] block_col;

  assign block     = ct_block_t'(win_ram_rd_data);
  assign block_col = (32'(block.col) < NB_MAX) ? block.col : '0;

  // Column records over every column index
  // Entries past the end read column 0, as block_col does.
  logic [WEIGHT_W-1:0] weight_read   [COL_SPAN];
  logic [WEIGHT_W-1:0] seen_read     [COL_SPAN];
  logic [SYMIDX_W-1:0] edge_base_read[COL_SPAN];

  for (genvar index = 0; index < COL_SPAN; index++) begin : g_column_read
    localparam int unsigned KEPT = (index < NB_MAX) ? index : 0;
    assign weight_read[index]    = weight[KEPT];
    assign seen_read[index]      = seen[KEPT];
    assign edge_base_read[index] = edge_base[KEPT];
  end

  always_comb begin
    case (val_header.field)
      GF16:    h_in_field = (block.h[7:4] == '0);
      GF64:    h_in_field = (block.h[7:6] == '0);
      default: h_in_field = 1'b1;
    endcase
  end

  assign block_new_row = data_first || (block.row != prev_row);
  assign block_order_ok = data_first ? (block.row == '0)
                        : (block.row == prev_row) ? (block.col > prev_col)
                        : (block.row == prev_row + 1'b1);
  assign block_ok = (block.row < val_header.mb)
                 && (block.col < val_header.nb)
                 && (block.shift[5:4] <= 2'(val_header.zsel))
                 && (block.h != '0)
                 && h_in_field
                 && block_order_ok
                 && (weight_read[block_col] != 2'd3);
  assign row_count_ok = (row_blocks >= 4'(DC_MIN)) && (row_blocks <= 4'(DC_MAX));

  // Port entry of the current block for the row table
  port_info_t block_port;

  always_comb begin
    block_port           = '0;
    block_port.col       = block.col;
    block_port.shift     = block.shift;
    block_port.h         = block.h;
    block_port.dv        = weight_read[block_col];
    block_port.slot      = seen_read[block_col];
    block_port.edge_base = edge_base_read[block_col];
    block_port.node_base = SYMIDX_W'(block.col) * SYMIDX_W'(z_units(val_header.zsel));
  end

  // ==========================================================================
  // Validation sequence
  // ==========================================================================
  logic row_wr_en;
  logic val_finish;
  logic columns_end;

  assign row_wr_en   = ((val_state == VAL_ROWS) && data_valid && !data_first && block_new_row)
                    || (val_state == VAL_ROWS_END);
  assign val_finish = (val_state == VAL_DONE);
  assign columns_end = (val_state == VAL_COLUMNS) && (column == val_header.nb - 1'b1);

  always_comb begin
    val_state_next = val_state;
    case (val_state)
      VAL_IDLE: begin
        if (next_found) begin
          val_state_next = VAL_HEADER;
        end
      end
      VAL_HEADER: begin
        val_state_next = header_ok ? VAL_COUNT : VAL_DONE;
      end
      VAL_COUNT: begin
        if (data_valid && data_last) begin
          val_state_next = VAL_COUNT_END;
        end
      end
      VAL_COUNT_END: begin
        val_state_next = VAL_COLUMNS;
      end
      VAL_COLUMNS: begin
        if (columns_end) begin
          val_state_next = (val_error || (weight_read[column] < 2'd2)) ? VAL_DONE : VAL_ROWS;
        end
      end
      VAL_ROWS: begin
        if (data_valid && data_last) begin
          val_state_next = VAL_ROWS_END;
        end
      end
      VAL_ROWS_END: begin
        val_state_next = VAL_SOLVE;
      end
      VAL_SOLVE: begin
        if (solve_done) begin
          val_state_next = VAL_DONE;
        end
      end
      default: begin
        val_state_next = VAL_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      val_state   <= VAL_IDLE;
      val_code    <= '0;
      val_slot    <= '0;
      val_header  <= '0;
      val_error   <= 1'b0;
      issue_index <= '0;
      issue_done  <= 1'b0;
      data_valid  <= 1'b0;
      data_first  <= 1'b0;
      data_last   <= 1'b0;
      edge_sum    <= '0;
      column      <= '0;
      prev_row    <= '0;
      prev_col    <= '0;
      row_blocks  <= '0;
      row_acc     <= '0;
      row_acc_row <= '0;
      for (int col = 0; col < NB_MAX; col++) begin
        weight[col]    <= '0;
        seen[col]      <= '0;
        edge_base[col] <= '0;
      end
    end else begin
      val_state   <= val_state_next;

      // Block read pipeline
      data_valid  <= val_rd_go;
      issue_index <= issue_index_next;
      issue_done  <= issue_done_next;
      if (val_rd_go) begin
        data_first <= (issue_index == '0);
        data_last  <= (issue_index == val_header.blocks - 1'b1);
      end

      case (val_state)
        VAL_IDLE: begin
          if (next_found) begin
            val_code <= next_code;
            val_slot <= slot_index(next_code, !active[next_code]);
          end
        end

        VAL_HEADER: begin
          val_header <= check_header;
          val_error  <= !header_ok;
          row_blocks <= '0;
          for (int col = 0; col < NB_MAX; col++) begin
            weight[col] <= '0;
          end
        end

        // Pass 1: block checks, row and column weights
        VAL_COUNT: begin
          if (data_valid) begin
            if (!block_ok) begin
              val_error <= 1'b1;
            end
            if (!data_first && block_new_row && !row_count_ok) begin
              val_error <= 1'b1;
            end
            if (block_ok) begin
              weight[block_col] <= weight_read[block_col] + 1'b1;
            end
            if (block_new_row) begin
              row_blocks <= 4'd1;
            end else if (row_blocks != '1) begin
              row_blocks <= row_blocks + 1'b1;
            end
            prev_row <= block.row;
            prev_col <= block.col;
          end
        end

        VAL_COUNT_END: begin
          if (!row_count_ok || (prev_row != val_header.mb - 1'b1)) begin
            val_error <= 1'b1;
          end
          column   <= '0;
          edge_sum <= '0;
        end

        // Pass 2: column weights and edge bases
        VAL_COLUMNS: begin
          if (weight_read[column] < 2'd2) begin
            val_error <= 1'b1;
          end
          edge_base[column] <= edge_sum;
          edge_sum <= edge_sum + SYMIDX_W'(weight_read[column]) * SYMIDX_W'(z_units(
              val_header.zsel
          ));
          column <= column + 1'b1;
          if (column == val_header.nb - 1'b1) begin
            for (int col = 0; col < NB_MAX; col++) begin
              seen[col] <= '0;
            end
          end
        end

        // Pass 3: row table
        VAL_ROWS: begin
          if (data_valid) begin
            seen[block_col] <= seen_read[block_col] + 1'b1;
            prev_row        <= block.row;
            if (block_new_row) begin
              row_acc         <= '0;
              row_acc.dc      <= DC_W'(1);
              row_acc.port[0] <= block_port;
              row_acc_row     <= block.row;
            end else begin
              row_acc.dc                        <= row_acc.dc + 1'b1;
              row_acc.port[PORT_W'(row_acc.dc)] <= block_port;
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Next window read
  // ==========================================================================
  // Validation
  always_comb begin
    issue_index_next = issue_index;
    issue_done_next  = issue_done;
    if (val_rd_go) begin
      issue_index_next = issue_index + 1'b1;
      issue_done_next  = (issue_index == val_header.blocks - 1'b1);
    end
    if ((val_state == VAL_HEADER) || columns_end) begin
      issue_index_next = '0;
      issue_done_next  = 1'b0;
    end
  end

  // The RAM registers its read address, so the read of the next cycle is
  // decided here from the next state of the host request, the slots and the
  // validation sequence.

  // Slots
  always_comb begin
    active_next = active;
    if (val_finish) begin
      active_next[val_code] = !active[val_code];
    end
  end

  assign host_rd_block_next = win_rd_valid && (win_rd_word != '0);
  assign val_rd_want_next = ((val_state_next == VAL_COUNT) || (val_state_next == VAL_ROWS))
                         && !issue_done_next;
  assign win_ram_rd_next = host_rd_block_next || val_rd_want_next;
  assign win_ram_rd_addr_next = host_rd_block_next ? win_addr(
      slot_index(win_rd_code, !active_next[win_rd_code]), CT_BLOCK_IDX_W'(win_rd_word - 1'b1)
  ) : win_addr(
      val_slot, issue_index_next
  );

  // ==========================================================================
  // Encodability
  // ==========================================================================
  bxb_codetab_enc #(
      .CFG    (CFG),
      .solve_t(solve_t)
  ) u_solve (
      .clk        (clk),
      .rst_n      (rst_n),
      .field      (val_header.field),
      .zsel       (val_header.zsel),
      .mb         (val_header.mb),
      .nb         (val_header.nb),
      .clear      (val_state == VAL_HEADER),
      .block_valid((val_state == VAL_ROWS) && data_valid),
      .block      (block),
      .block_dv   (weight_read[block_col]),
      .start      (val_state == VAL_ROWS_END),
      .done       (solve_done),
      .encodable  (solve_encodable),
      .result     (solve_result)
  );

  // ==========================================================================
  // Slots, commits and holds
  // ==========================================================================
  logic [   CODES-1:0] commit_codes;
  logic [   SLOTS-1:0] header_write;
  logic [SYMIDX_W-1:0] result_n;
  logic [SYMIDX_W-1:0] result_k;

  assign commit_codes = commit_valid ? commit_mask[CODES-1:0] : '0;
  assign result_n = SYMIDX_W'(times_z(SYMIDX_W'(val_header.nb), val_header.zsel));
  assign result_k = SYMIDX_W'(times_z(
      SYMIDX_W'(val_header.nb - COL_W'(val_header.mb)), val_header.zsel
  ));

  always_comb begin
    header_write = '0;
    if (win_wr_valid && (win_wr_word == '0)) begin
      header_write[slot_index(win_wr_code, !active[win_wr_code])] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid     <= '0;
      slot_encodable <= '0;
      active         <= '0;
      pending        <= '0;
    end else begin
      pending <= (((val_state == VAL_IDLE) && next_found)
                  ? (pending & ~(CODES'(1) << next_code)) : pending) | commit_codes;
      active <= active_next;
      if (val_finish) begin
        slot_valid[val_slot] <= !val_error;
        slot_encodable[val_slot] <= !val_error && solve_encodable;
      end
    end
  end

  // Slot fields, one clock gate per slot
  for (genvar index = 0; index < SLOTS; index++) begin : g_slot
    bxb_codetab_slot #(
        .solve_t(solve_t)
    ) u_slot (
        .clk         (clk),
        .rst_n       (rst_n),
        .header_write(header_write[index]),
        .header_data (ct_header_t'(win_wr_data)),
        .result_write(val_finish && (val_slot == slot_idx_t'(index))),
        .result_solve(solve_result),
        .result_n    (result_n),
        .result_k    (result_k),
        .header      (header[index]),
        .constants   (slot_solve[index]),
        .n_sym       (slot_n[index]),
        .k_sym       (slot_k[index])
    );
  end

  for (genvar index = 0; index < SLOTS; index++) begin : g_hold
    logic up;
    logic down0;
    logic down1;

    assign up = hold_valid && (slot_index(hold_code, hold_slot) == slot_idx_t'(index));
    assign down0 = release_valid[0] && (slot_index(
        release_code[0], release_slot[0]
    ) == slot_idx_t'(index));
    assign down1 = release_valid[1] && (slot_index(
        release_code[1], release_slot[1]
    ) == slot_idx_t'(index));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_count[index] <= '0;
      end else begin
        hold_count[index] <= hold_count[index] + HOLD_W'(up) - HOLD_W'(down0) - HOLD_W'(down1);
      end
    end
  end

  // ==========================================================================
  // Status and lookup
  // ==========================================================================
  always_comb begin
    code_active    = '0;
    code_valid     = '0;
    code_encodable = '0;
    code_busy      = '0;
    for (int code = 0; code < CODES; code++) begin
      code_active[code] = active[code];
      code_valid[code] = slot_valid[slot_index(CODE_W'(code), active[code])];
      code_encodable[code] = slot_encodable[slot_index(CODE_W'(code), active[code])];
      code_busy[code]   = pending[code]
                       || (val_busy && (val_code == CODE_W'(code)))
                       || (hold_count[slot_index(CODE_W'(code), !active[code])] != '0);
    end
  end

  function automatic code_info_t slot_info(input slot_idx_t index);
    code_info_t info;
    info.valid     = slot_valid[index];
    info.encodable = slot_encodable[index];
    info.field     = header[index].field;
    info.zsel      = header[index].zsel;
    info.mb        = (ROW_W + 1)'(header[index].mb);
    info.nb        = (COL_W + 1)'(header[index].nb);
    return info;
  endfunction

  slot_idx_t lookup_index;

  assign lookup_index = slot_index(lookup_code, active[lookup_code]);

  always_comb begin
    lookup = '0;
    if (32'(lookup_code) < CODES) begin
      lookup.valid = slot_valid[lookup_index];
      lookup.slot  = active[lookup_code];
      lookup.info  = slot_info(lookup_index);
      lookup.n_sym = slot_n[lookup_index];
      lookup.k_sym = slot_k[lookup_index];
    end
  end

  // ==========================================================================
  // Row table, the scheduler wins the read port
  // ==========================================================================
  bxb_codetab_rows #(
      .CFG      (CFG),
      .ct_req_t (ct_req_t),
      .ct_rsp_t (ct_rsp_t),
      .enc_req_t(enc_req_t),
      .enc_rsp_t(enc_rsp_t),
      .solve_t  (solve_t)
  ) u_row_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_en        (row_wr_en),
      .wr_slot      (val_slot),
      .wr_row       (row_acc_row),
      .wr_data      (row_acc),
      .ct_req_valid (ct_req_valid),
      .ct_req       (ct_req),
      .ct_req_info  (slot_info(slot_index(ct_req.code, ct_req.slot))),
      .ct_rsp_valid (ct_rsp_valid),
      .ct_rsp       (ct_rsp),
      .enc_req_valid(enc_req_valid),
      .enc_req_ready(enc_req_ready),
      .enc_req      (enc_req),
      .enc_req_info (slot_info(slot_index(enc_req.code, enc_req.slot))),
      .enc_req_solve(slot_solve[slot_index(enc_req.code, enc_req.slot)]),
      .enc_rsp_valid(enc_rsp_valid),
      .enc_rsp      (enc_rsp)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // Sampling the reset in disable iff is not a synchronous use of it
  a_no_busy_write :
  assert property (@(posedge clk) disable iff (!rst_n) win_wr_valid |-> !code_busy[win_wr_code])
  else $error("bxb_codetab: window write to a busy code");

  a_no_busy_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   commit_valid |-> ((commit_mask & code_busy) == '0))
  else $error("bxb_codetab: commit of a busy code");

  a_window_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (win_wr_valid || win_rd_valid)
                   |-> (32'(win_wr_valid ? win_wr_word : win_rd_word) <= BLOCKS_MAX))
  else $error("bxb_codetab: window word out of range");

  a_hold_valid_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hold_valid |-> (hold_slot == active[hold_code]))
  else $error("bxb_codetab: hold taken on the inactive slot");

  for (genvar index = 0; index < SLOTS; index++) begin : g_hold_check
    a_hold_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (hold_count[index] == '0) |=> (hold_count[index] != '1))
    else $error("bxb_codetab: hold count released below zero");
  end

  a_encodable_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ((slot_encodable & ~slot_valid) == '0))
  else $error("bxb_codetab: invalid slot marked encodable");

  // The read decided a cycle early must be the one the current state asks for
  logic                  check_rd_q;
  logic [WIN_ADDR_W-1:0] check_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_rd_q   <= 1'b0;
      check_addr_q <= '0;
    end else begin
      check_rd_q   <= win_ram_rd_next;
      check_addr_q <= win_ram_rd_addr_next;
    end
  end

  a_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) check_rd_q == (host_rd_block || val_rd_go))
  else $error("bxb_codetab: window read decided ahead differs from the current request");

  a_read_ahead_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
                   check_rd_q |-> (check_addr_q == (host_rd_block ? win_addr(
      slot_index(host_rd_code_q, !active[host_rd_code_q]), CT_BLOCK_IDX_W'(host_rd_word_q - 1'b1)
  ) : win_addr(
      val_slot, issue_index
  ))))
  else $error("bxb_codetab: window address decided ahead differs from the current request");

  a_validated_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) val_finish |-> (hold_count[val_slot] == '0))
  else $error("bxb_codetab: validated slot is held by jobs");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
