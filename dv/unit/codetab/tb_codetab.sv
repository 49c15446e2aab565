// ============================================================================
// tb_codetab.sv : code table commits, validation and busy bits
// ============================================================================

module tb_codetab;

  import bxb_pkg::*;
  import bxb_host_pkg::*;

  localparam cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned CODES = CFG.codes;
  localparam int unsigned CYCLES_MAX = 400000;
  localparam int unsigned ROUNDS = 60;
  // Row reads answer two cycles after the request
  localparam int unsigned ROW_LATENCY = 2;

  // ==========================================================================
  // Code model, written from the interface specification
  // ==========================================================================
  typedef struct {
    int field;
    int zsel;
    int mb;
    int nb;
    int blocks;
    int row[$];
    int col[$];
    int shift[$];
    int h[$];
  } code_m;

  function automatic int z_of(input code_m code);
    return 16 * (code.zsel + 1);
  endfunction

  function automatic int q_of(input code_m code);
    return (code.field == 0) ? 16 : (code.field == 1) ? 64 : 256;
  endfunction

  function automatic bit model_valid(input code_m code);
    int row_weight[16];
    int col_weight[64];
    int z;
    z = z_of(code);
    if (code.field == 3) return 0;
    if (code.mb < 1 || code.mb > 12) return 0;
    if (code.nb <= code.mb || code.nb > 36) return 0;
    if (code.nb * z > 576) return 0;
    if (code.blocks < 1 || code.blocks > 96) return 0;
    if (code.blocks * z > 1152) return 0;
    foreach (row_weight[i]) row_weight[i] = 0;
    foreach (col_weight[i]) col_weight[i] = 0;
    for (int b = 0; b < code.blocks; b++) begin
      if (code.row[b] >= code.mb || code.col[b] >= code.nb) return 0;
      if (code.shift[b] >= z) return 0;
      if (code.h[b] == 0 || code.h[b] >= q_of(code)) return 0;
      if (b > 0) begin
        if (code.row[b] < code.row[b-1]) return 0;
        if (code.row[b] == code.row[b-1] && code.col[b] <= code.col[b-1]) return 0;
      end
      row_weight[code.row[b]]++;
      col_weight[code.col[b]]++;
    end
    for (int r = 0; r < code.mb; r++) begin
      if (row_weight[r] < 4 || row_weight[r] > 8) return 0;
    end
    for (int c = 0; c < code.nb; c++) begin
      if (col_weight[c] < 2 || col_weight[c] > 3) return 0;
    end
    return 1;
  endfunction

  // Rows for the scheduler port of a valid code
  function automatic row_info_t model_row(input code_m code, input int row);
    row_info_t info;
    int        weight[64];
    int        seen  [64];
    int        base  [64];
    int        sum;
    int        port;
    info = '0;
    foreach (weight[i]) begin
      weight[i] = 0;
      seen[i]   = 0;
    end
    for (int b = 0; b < code.blocks; b++) weight[code.col[b]]++;
    sum = 0;
    for (int c = 0; c < code.nb; c++) begin
      base[c] = sum;
      sum += (code.zsel + 1) * weight[c];
    end
    port = 0;
    for (int b = 0; b < code.blocks; b++) begin
      if (code.row[b] == row) begin
        info.port[port].col       = COL_W'(code.col[b]);
        info.port[port].shift     = SHIFT_W'(code.shift[b]);
        info.port[port].h         = SYM_W'(code.h[b]);
        info.port[port].dv        = 2'(weight[code.col[b]]);
        info.port[port].slot      = 2'(seen[code.col[b]]);
        info.port[port].edge_base = SYMIDX_W'(base[code.col[b]]);
        info.port[port].node_base = SYMIDX_W'(code.col[b] * (code.zsel + 1));
        port++;
      end
      seen[code.col[b]]++;
    end
    info.dc = DC_W'(port);
    return info;
  endfunction

  // Random code that is valid in most draws
  function automatic code_m random_code();
    code_m code;
    int    z;
    bit    used         [12];
    int    pick;
    int    blocks_by_row[12] [$];
    code.field = $urandom_range(0, 2);
    code.zsel = $urandom_range(0, 3);
    z = 16 * (code.zsel + 1);
    code.mb = $urandom_range(2, 4);
    code.nb = $urandom_range(code.mb + 2, (576 / z < 2 * code.mb + 2) ? 576 / z : 2 * code.mb + 2);
    if (code.nb <= code.mb) code.nb = code.mb + 1;
    for (int r = 0; r < 12; r++) blocks_by_row[r].delete();
    for (int c = 0; c < code.nb; c++) begin
      int dv;
      dv = (code.mb >= 3) ? $urandom_range(2, 3) : 2;
      foreach (used[i]) used[i] = 0;
      for (int k = 0; k < dv; k++) begin
        do pick = $urandom_range(0, code.mb - 1); while (used[pick]);
        used[pick] = 1;
        blocks_by_row[pick].push_back(c);
      end
    end
    code.blocks = 0;
    for (int r = 0; r < code.mb; r++) begin
      for (int i = 0; i < blocks_by_row[r].size(); i++) begin
        code.row.push_back(r);
        code.col.push_back(blocks_by_row[r][i]);
        code.shift.push_back($urandom_range(0, z - 1));
        code.h.push_back($urandom_range(1, (code.field == 0) ? 15 : (code.field == 1) ? 63 : 255));
        code.blocks++;
      end
    end
    return code;
  endfunction

  // One rule broken on purpose
  function automatic code_m break_code(input code_m code, input int rule);
    int b;
    b = $urandom_range(0, code.blocks - 1);
    case (rule)
      0: code.field = 3;
      1: code.h[b] = 0;
      2: code.h[b] = (code.field == 2) ? 0 : q_of(code) + $urandom_range(0, 15);
      3:
      if (code.zsel < 3) code.shift[b] = z_of(code) + $urandom_range(0, 63 - z_of(code));
      else code.h[b] = 0;
      4: code.col[b] = code.nb + $urandom_range(0, 63 - code.nb);
      5: code.nb = code.mb;
      6: code.blocks = code.blocks - 1;
      7:
      if (code.blocks > 1) begin
        int tmp;
        tmp = code.col[0];
        code.col[0] = code.col[1];
        code.col[1] = tmp;
        tmp = code.row[0];
        code.row[0] = code.row[1];
        code.row[1] = tmp;
      end
      8: code.mb = 13;
      9: code.blocks = 0;
      default: code.row[b] = code.mb + $urandom_range(0, 15 - code.mb);
    endcase
    return code;
  endfunction

  function automatic logic [23:0] header_word(input code_m code);
    return {1'b0, 7'(code.blocks), 2'b00, 6'(code.nb), 4'(code.mb), 2'(code.zsel), 2'(code.field)};
  endfunction

  function automatic logic [23:0] block_word(input code_m code, input int b);
    return {8'(code.h[b]), 6'(code.shift[b]), 6'(code.col[b]), 4'(code.row[b])};
  endfunction

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                            clk;
  logic                            rst_n;
  logic                            win_wr_valid;
  logic        [       CODE_W-1:0] win_wr_code;
  logic        [CT_WORD_IDX_W-1:0] win_wr_word;
  logic        [    CT_WORD_W-1:0] win_wr_data;
  logic                            win_rd_valid;
  logic        [       CODE_W-1:0] win_rd_code;
  logic        [CT_WORD_IDX_W-1:0] win_rd_word;
  logic        [    CT_WORD_W-1:0] win_rd_data;
  logic                            commit_valid;
  logic        [             15:0] commit_mask;
  logic        [             15:0] code_active;
  logic        [             15:0] code_valid;
  logic        [             15:0] code_encodable;
  logic        [             15:0] code_busy;
  logic        [       CODE_W-1:0] lookup_code;
  ct_lookup_t                      lookup;
  logic                            hold_valid;
  logic        [       CODE_W-1:0] hold_code;
  logic                            hold_slot;
  logic        [              1:0] release_valid;
  logic        [       CODE_W-1:0] release_code   [2];
  logic                            release_slot   [2];
  logic                            ct_req_valid;
  ct_req_t                         ct_req;
  logic                            ct_rsp_valid;
  ct_rsp_t                         ct_rsp;
  logic                            enc_req_valid;
  logic                            enc_req_ready;
  enc_ct_req_t                     enc_req;
  logic                            enc_rsp_valid;
  enc_ct_rsp_t                     enc_rsp;

  bxb_codetab #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .win_wr_valid  (win_wr_valid),
      .win_wr_code   (win_wr_code),
      .win_wr_word   (win_wr_word),
      .win_wr_data   (win_wr_data),
      .win_rd_valid  (win_rd_valid),
      .win_rd_code   (win_rd_code),
      .win_rd_word   (win_rd_word),
      .win_rd_data   (win_rd_data),
      .commit_valid  (commit_valid),
      .commit_mask   (commit_mask),
      .code_active   (code_active),
      .code_valid    (code_valid),
      .code_encodable(code_encodable),
      .code_busy     (code_busy),
      .lookup_code   (lookup_code),
      .lookup        (lookup),
      .hold_valid    (hold_valid),
      .hold_code     (hold_code),
      .hold_slot     (hold_slot),
      .release_valid (release_valid),
      .release_code  (release_code),
      .release_slot  (release_slot),
      .ct_req_valid  (ct_req_valid),
      .ct_req        (ct_req),
      .ct_rsp_valid  (ct_rsp_valid),
      .ct_rsp        (ct_rsp),
      .enc_req_valid (enc_req_valid),
      .enc_req_ready (enc_req_ready),
      .enc_req       (enc_req),
      .enc_rsp_valid (enc_rsp_valid),
      .enc_rsp       (enc_rsp)
  );

  // ==========================================================================
  // Clock, watchdog, checks
  // ==========================================================================
  int unsigned cycles;
  int unsigned errors;
  int unsigned checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLES_MAX) begin
      $display("FAIL codetab: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("codetab: %s", what);
    end
  endtask

  // ==========================================================================
  // Host actions
  // ==========================================================================
  code_m      model_code     [16] [2];
  bit         model_active   [16];
  bit         model_valid_bit[16] [2];
  int         model_hold     [16] [2];

  // Encodable flag and solve constants from the model's vectors; a random
  // code drawn here is only known to be not encodable when it is invalid
  bit         model_enc_known[16] [2];
  bit         model_enc      [16] [2];
  enc_solve_t model_solve    [16] [2];

  task automatic idle_inputs();
    win_wr_valid  <= 1'b0;
    win_rd_valid  <= 1'b0;
    commit_valid  <= 1'b0;
    hold_valid    <= 1'b0;
    release_valid <= '0;
    ct_req_valid  <= 1'b0;
    enc_req_valid <= 1'b0;
  endtask

  task automatic write_word(input int code, input int word, input logic [23:0] data);
    @(posedge clk);
    win_wr_valid <= 1'b1;
    win_wr_code  <= CODE_W'(code);
    win_wr_word  <= CT_WORD_IDX_W'(word);
    win_wr_data  <= data;
    @(posedge clk);
    win_wr_valid <= 1'b0;
  endtask

  task automatic read_word(input int code, input int word, output logic [23:0] data);
    @(posedge clk);
    win_rd_valid <= 1'b1;
    win_rd_code  <= CODE_W'(code);
    win_rd_word  <= CT_WORD_IDX_W'(word);
    @(posedge clk);
    win_rd_valid <= 1'b0;
    // The request leads the RAM read by one cycle
    @(posedge clk);
    #1 data = win_rd_data;
  endtask

  task automatic load_code(input int code, input code_m value);
    write_word(code, 0, header_word(value));
    for (int b = 0; b < value.blocks && b < 96; b++) begin
      write_word(code, 1 + b, block_word(value, b));
    end
    model_code[code][!model_active[code]] = value;
    model_enc_known[code][!model_active[code]] = 0;
  endtask

  // Longest validation of one code, one more cycle for each window read of a
  // block word accepted while it runs. Broken headers count at their field
  // widths.
  function automatic int validation_bound(input code_m value, input int block_reads);
    return 2 * ((value.blocks > 96) ? 96 : value.blocks) + ((value.nb > 63) ? 63 : value.nb)
        + ((value.mb > 15) ? 15 : value.mb) + z_of(value) + 24 + block_reads;
  endfunction

  function automatic bit model_busy(input int code, input bit pending);
    return pending || (model_hold[code][!model_active[code]] != 0);
  endfunction

  task automatic commit(input logic [15:0] mask);
    int waited;
    int bound;
    @(posedge clk);
    commit_valid <= 1'b1;
    commit_mask  <= mask;
    @(posedge clk);
    commit_valid <= 1'b0;
    // Busy while pending, checked the cycle after the commit
    #1;
    for (int code = 0; code < CODES; code++) begin
      if (mask[code]) check(code_busy[code], $sformatf("code %0d not busy after commit", code));
    end
    // Wait for every committed code, bounded by the documented limit
    waited = 0;
    bound  = 0;
    for (int code = 0; code < CODES; code++) begin
      if (mask[code]) begin
        code_m value;
        value = model_code[code][!model_active[code]];
        bound += validation_bound(value, 0);
        while (dut.pending[code] || (dut.val_busy && dut.val_code == CODE_W'(code))) begin
          @(posedge clk);
          waited++;
        end
        model_active[code] = !model_active[code];
        model_valid_bit[code][model_active[code]] =
            model_valid(model_code[code][model_active[code]]);
        if (!model_valid_bit[code][model_active[code]]) begin
          model_enc_known[code][model_active[code]] = 1;
          model_enc[code][model_active[code]]       = 0;
        end
      end
    end
    check(waited <= bound, $sformatf("validation took %0d cycles, limit %0d", waited, bound));
    @(posedge clk);
    #1;
  endtask

  // Reads one block word of a code's window until its validation ends. The
  // window shows the new slot until the active bit flips, then the old one.
  task automatic commit_while_reading(input int code, input int word);
    logic [23:0] new_word;
    logic [23:0] old_word;
    logic [23:0] data;
    bit          flipped;
    int          waited;
    int          block_reads;
    int          bound;
    new_word = block_word(model_code[code][!model_active[code]], word - 1);
    old_word = block_word(model_code[code][model_active[code]], word - 1);
    @(posedge clk);
    commit_valid <= 1'b1;
    commit_mask  <= 16'(1) << code;
    @(posedge clk);
    commit_valid <= 1'b0;
    flipped = 0;
    waited = 0;
    block_reads = 0;
    #1;
    fork
      // Validation time and the block reads this testbench gave meanwhile
      while (dut.pending[code] || (dut.val_busy && dut.val_code == CODE_W'(code))) begin
        @(posedge clk);
        waited++;
        if (win_rd_valid && (win_rd_word != '0)) block_reads++;
      end
      do begin
        repeat ($urandom_range(0, 2)) @(posedge clk);
        read_word(code, word, data);
        if (data != new_word) flipped = 1;
        check(data == (flipped ? old_word : new_word), $sformatf(
              "window word %0d of code %0d read %06h during its validation", word, code, data));
      end while (dut.pending[code] || (dut.val_busy && dut.val_code == CODE_W'(code)));
    join
    bound = validation_bound(model_code[code][!model_active[code]], block_reads);
    check(block_reads > 0, $sformatf("no window read during the validation of code %0d", code));
    check(waited <= bound, $sformatf(
          "validation with %0d window reads took %0d cycles, limit %0d", block_reads, waited, bound
          ));
    read_word(code, word, data);
    check(data == old_word, $sformatf("window word %0d of code %0d after its validation", word, code
          ));
    model_active[code] = !model_active[code];
    model_valid_bit[code][model_active[code]] = model_valid(model_code[code][model_active[code]]);
    if (!model_valid_bit[code][model_active[code]]) begin
      model_enc_known[code][model_active[code]] = 1;
      model_enc[code][model_active[code]]       = 0;
    end
  endtask

  // A host read in the cycle after a validation ends takes the new active bit
  int unsigned finish_reads;
  bit          finish_last;

  always @(posedge clk) begin
    if (dut.host_rd_block && finish_last) finish_reads++;
    finish_last = dut.val_finish;
  end

  task automatic check_status();
    #1;
    for (int code = 0; code < CODES; code++) begin
      check(code_active[code] == model_active[code], $sformatf("active bit of code %0d", code));
      check(code_valid[code] == model_valid_bit[code][model_active[code]], $sformatf(
            "valid bit of code %0d: got %0b", code, code_valid[code]));
      check(code_busy[code] == model_busy(code, 0), $sformatf("busy bit of code %0d", code));
      if (model_enc_known[code][model_active[code]]) begin
        check(code_encodable[code] == model_enc[code][model_active[code]], $sformatf(
              "encodable bit of code %0d: got %0b", code, code_encodable[code]));
      end
    end
  endtask

  task automatic check_lookup_and_rows(input int code);
    code_m value;
    bit    slot;
    slot = model_active[code];
    value = model_code[code][slot];
    lookup_code = CODE_W'(code);
    #1;
    check(lookup.valid == model_valid_bit[code][slot], "lookup valid");
    check(lookup.slot == slot, "lookup slot");
    if (!model_valid_bit[code][slot]) return;
    check(lookup.info.field == field_e'(value.field), "lookup field");
    check(lookup.info.zsel == zsel_e'(value.zsel), "lookup zsel");
    check(int'(lookup.info.mb) == value.mb && int'(lookup.info.nb) == value.nb, "lookup mb nb");
    check(int'(lookup.n_sym) == value.nb * z_of(value), "lookup N");
    check(int'(lookup.k_sym) == (value.nb - value.mb) * z_of(value), "lookup K");
    for (int row = 0; row < value.mb; row++) begin
      @(posedge clk);
      ct_req_valid <= 1'b1;
      ct_req.code  <= CODE_W'(code);
      ct_req.slot  <= slot;
      ct_req.row   <= ROW_W'(row);
      @(posedge clk);
      ct_req_valid <= 1'b0;
      repeat (ROW_LATENCY - 1) @(posedge clk);
      #1;
      check(ct_rsp_valid, "row response valid");
      check(ct_rsp.row == model_row(value, row), $sformatf(
            "row %0d of code %0d: got %h want %h", row, code, ct_rsp.row, model_row(value, row)));
      check(ct_rsp.code.valid && (int'(ct_rsp.code.mb) == value.mb), "row response code info");
    end
  endtask

  task automatic hold(input int code, input bit slot);
    @(posedge clk);
    hold_valid <= 1'b1;
    hold_code  <= CODE_W'(code);
    hold_slot  <= slot;
    @(posedge clk);
    hold_valid <= 1'b0;
    model_hold[code][slot]++;
  endtask

  task automatic release_both(input int code0, input bit slot0, input int code1, input bit slot1);
    @(posedge clk);
    release_valid   <= 2'b11;
    release_code[0] <= CODE_W'(code0);
    release_slot[0] <= slot0;
    release_code[1] <= CODE_W'(code1);
    release_slot[1] <= slot1;
    @(posedge clk);
    release_valid <= '0;
    model_hold[code0][slot0]--;
    model_hold[code1][slot1]--;
  endtask

  // ==========================================================================
  // Encoder row reads beside scheduler reads
  // ==========================================================================
  int unsigned enc_rsp_seen;
  int unsigned enc_wait_seen;
  enc_ct_req_t enc_sent      [$];
  ct_req_t     sched_sent    [$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (enc_req_valid && ct_req_valid) begin
        check(!enc_req_ready, "encoder request taken beside a scheduler request");
        enc_wait_seen++;
      end
      if (enc_req_valid && enc_req_ready) enc_sent.push_back(enc_req);
    end
  end

  // Encoder responses in request order, checked against the model
  always @(posedge clk) begin
    if (rst_n && enc_rsp_valid) begin
      enc_ct_req_t sent;
      code_m       value;
      check(enc_sent.size() != 0, "encoder response without a request");
      if (enc_sent.size() != 0) begin
        sent  = enc_sent.pop_front();
        value = model_code[sent.code][sent.slot];
        enc_rsp_seen++;
        check(enc_rsp.row == model_row(value, int'(sent.row)), $sformatf(
              "encoder row %0d of code %0d", sent.row, sent.code));
        check(
            enc_rsp.code.valid == model_valid_bit[sent.code][sent.slot]
              && int'(enc_rsp.code.mb) == value.mb && int'(enc_rsp.code.nb) == value.nb,
            "encoder response code info");
        if (model_enc_known[sent.code][sent.slot]) begin
          check(enc_rsp.code.encodable == model_enc[sent.code][sent.slot], $sformatf(
                "encoder response encodable bit of code %0d", sent.code));
          if (model_enc[sent.code][sent.slot]) begin
            check(enc_rsp.parity == model_solve[sent.code][sent.slot], $sformatf(
                  "solve constants of code %0d: got %p want %p",
                  sent.code,
                  enc_rsp.parity,
                  model_solve[sent.code][sent.slot]
                  ));
          end
        end
      end
    end
  end

  // Every row once through the encoder port, random scheduler reads of the
  // same slot competing for the row table
  task automatic encoder_rows(input int code);
    bit    slot;
    code_m value;
    bit    done;
    slot  = model_active[code];
    value = model_code[code][slot];
    done  = 0;
    fork
      begin
        for (int row = 0; row < value.mb; row++) begin
          if ($urandom_range(0, 2) == 0) @(posedge clk);
          enc_req_valid <= 1'b1;
          enc_req.code  <= CODE_W'(code);
          enc_req.slot  <= slot;
          enc_req.row   <= ROW_W'(row);
          do @(posedge clk); while (!enc_req_ready);
          enc_req_valid <= 1'b0;
        end
        repeat (2) @(posedge clk);
        done = 1;
      end
      begin
        while (!done) begin
          ct_req_valid <= ($urandom_range(0, 1) == 1);
          ct_req.code  <= CODE_W'(code);
          ct_req.slot  <= slot;
          ct_req.row   <= ROW_W'($urandom_range(0, value.mb - 1));
          @(posedge clk);
          if (ct_req_valid) sched_sent.push_back(ct_req);
          #1;
          if (ct_rsp_valid && sched_sent.size() != 0) begin
            ct_req_t sent;
            sent = sched_sent.pop_front();
            check(ct_rsp.row == model_row(value, int'(sent.row)),
                  "scheduler row beside encoder reads");
          end
        end
        ct_req_valid <= 1'b0;
        @(posedge clk);
        sched_sent.delete();
      end
    join
    check(enc_sent.size() == 0, "encoder responses missing");
  endtask

  // Codes of the model's vector file, one per commit
  task automatic vector_codes(input string path, output int count);
    int    fd;
    string word;
    string label;
    count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check(0, $sformatf("cannot open %s", path));
      return;
    end
    forever begin
      code_m      value;
      int         flag;
      int         c;
      int         kappa;
      int         beta;
      int         tau;
      int         delta;
      int         len;
      int         code;
      enc_solve_t constants;
      if ($fscanf(fd, "%s", word) != 1) begin
        check(0, "vector file ends without its end line");
        break;
      end
      if (word == "end") break;
      if (word != "code" || $fscanf(
              fd,
              "%s %d %d %d %d %d %d %d %d %d %d %d %d",
              label,
              value.field,
              value.zsel,
              value.mb,
              value.nb,
              value.blocks,
              flag,
              c,
              kappa,
              beta,
              tau,
              delta,
              len
          ) != 13) begin
        check(0, $sformatf("unparsed vector line after code %0d", count));
        break;
      end
      for (int b = 0; b < value.blocks; b++) begin
        int row;
        int col;
        int shift;
        int h;
        if ($fscanf(fd, "%d %d %d %d", row, col, shift, h) != 4) begin
          check(0, $sformatf("unparsed block of code %s", label));
          break;
        end
        value.row.push_back(row);
        value.col.push_back(col);
        value.shift.push_back(shift);
        value.h.push_back(h);
      end
      check(model_valid(value), $sformatf("vector code %s is not valid", label));
      code = count % CODES;
      load_code(code, value);
      constants.c                                = SYM_W'(c);
      constants.kappa                            = SYM_W'(kappa);
      constants.beta                             = SYM_W'(beta);
      constants.tau                              = SHIFT_W'(tau);
      constants.delta                            = SHIFT_W'(delta);
      constants.len                              = ENC_LEN_W'(len);
      model_enc_known[code][!model_active[code]] = 1;
      model_enc[code][!model_active[code]]       = (flag != 0);
      model_solve[code][!model_active[code]]     = constants;
      commit(16'(1) << code);
      check_status();
      lookup_code = CODE_W'(code);
      #1;
      check(lookup.info.encodable == (flag != 0), $sformatf("lookup encodable bit of %s", label));
      encoder_rows(code);
      count++;
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int unsigned valid_seen;
  int unsigned invalid_seen;
  int unsigned vectors_seen;

  initial begin
    int    seed;
    code_m value;
    logic [23:0] data;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors = 0;
    checks = 0;
    cycles = 0;
    finish_reads = 0;
    finish_last = 0;
    foreach (model_active[c]) begin
      model_active[c] = 0;
      for (int s = 0; s < 2; s++) begin
        model_valid_bit[c][s] = 0;
        model_hold[c][s]      = 0;
      end
    end
    idle_inputs();
    lookup_code = '0;
    ct_req      = '0;
    enc_req     = '0;
    foreach (model_enc_known[c]) begin
      for (int s = 0; s < 2; s++) begin
        model_enc_known[c][s] = 1;
        model_enc[c][s]       = 0;
        model_solve[c][s]     = '0;
      end
    end
    win_wr_code = '0;
    win_wr_word = '0;
    win_wr_data = '0;
    win_rd_code = '0;
    win_rd_word = '0;
    commit_mask = '0;
    hold_code   = '0;
    hold_slot   = 1'b0;
    foreach (release_code[i]) begin
      release_code[i] = '0;
      release_slot[i] = 1'b0;
    end
    // A falling edge after time 0, so the asynchronous reset acts at once
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check_status();

    // Random codes, some broken, one or two per commit
    for (int round = 0; round < ROUNDS; round++) begin
      int          codes_now[2];
      logic [15:0] mask;
      mask = '0;
      codes_now[0] = $urandom_range(0, CODES - 1);
      codes_now[1] = (codes_now[0] + $urandom_range(1, CODES - 1)) % CODES;
      for (int k = 0; k < (round % 3 == 2 ? 2 : 1); k++) begin
        do value = random_code(); while (!model_valid(value));
        if ($urandom_range(0, 2) == 0) value = break_code(value, $urandom_range(0, 10));
        load_code(codes_now[k], value);
        mask[codes_now[k]] = 1'b1;
        // Read back two words of the inactive slot
        read_word(codes_now[k], 0, data);
        check(data == header_word(value), "header read back");
        if (value.blocks > 0 && value.blocks <= 96) begin
          read_word(codes_now[k], value.blocks, data);
          check(data == block_word(value, value.blocks - 1), "block read back");
        end
      end
      commit(mask);
      check_status();
      for (int k = 0; k < 2; k++) begin
        if (mask[codes_now[k]]) begin
          if (model_valid_bit[codes_now[k]][model_active[codes_now[k]]]) valid_seen++;
          else invalid_seen++;
          check_lookup_and_rows(codes_now[k]);
        end
      end
    end

    // Window reads while a validation ends, on codes with both slots loaded
    for (int round = 0; round < 32; round++) begin
      int code;
      code = $urandom_range(0, CODES - 1);
      for (int version = 0; version < 2; version++) begin
        do value = random_code(); while (!model_valid(value) || value.blocks < 1);
        load_code(code, value);
        if (version == 0) commit(16'(1) << code);
        else commit_while_reading(code, 1);
      end
      check_status();
    end
    check(finish_reads > 0, "no window read in the cycle after a validation ended");

    // Encodable flags and solve constants of the model's codes
    begin
      string path;
      int    count;
      if (!$value$plusargs("vectors=%s", path)) begin
        check(0, "no +vectors file");
      end else begin
        vector_codes(path, count);
        check(count >= 40, $sformatf("only %0d vector codes", count));
        check(enc_rsp_seen > 100 && enc_wait_seen > 20, $sformatf(
              "encoder port: %0d responses, %0d waits", enc_rsp_seen, enc_wait_seen));
        vectors_seen = count;
      end
    end

    // Jobs hold the active slot across a commit, so the code stays busy
    begin
      int code;
      bit old_slot;
      code = 5;
      do value = random_code(); while (!model_valid(value));
      load_code(code, value);
      commit(16'(1) << code);
      old_slot = model_active[code];
      hold(code, old_slot);
      hold(code, old_slot);
      check_status();
      do value = random_code(); while (!model_valid(value));
      load_code(code, value);
      commit(16'(1) << code);
      check_status();
      check(code_busy[code], "busy while jobs hold the old slot");
      hold(code, model_active[code]);
      release_both(code, old_slot, code, model_active[code]);
      check_status();
      check(code_busy[code], "busy while one job still holds the old slot");
      @(posedge clk);
      release_valid   <= 2'b01;
      release_code[0] <= CODE_W'(code);
      release_slot[0] <= old_slot;
      @(posedge clk);
      release_valid <= '0;
      model_hold[code][old_slot]--;
      check_status();
      check(!code_busy[code], "free once every job released");
    end

    // Reset marks every code invalid again
    rst_n <= 1'b0;
    @(posedge clk);
    foreach (model_active[c]) begin
      model_active[c] = 0;
      for (int s = 0; s < 2; s++) begin
        model_valid_bit[c][s] = 0;
        model_hold[c][s]      = 0;
        model_enc_known[c][s] = 1;
        model_enc[c][s]       = 0;
      end
    end
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check_status();

    check(valid_seen > 10 && invalid_seen > 5, $sformatf(
          "too few outcomes: %0d valid %0d invalid", valid_seen, invalid_seen));
    if (errors == 0) begin
      $display("PASS codetab (%0d checks, %0d valid and %0d invalid commits, %0d model codes)",
               checks, valid_seen, invalid_seen, vectors_seen);
    end else begin
      $display("FAIL codetab: %0d errors", errors);
      $error("codetab failed");
    end
    $finish;
  end

endmodule
