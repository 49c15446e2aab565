// ============================================================================
// tb_dec_pkg.sv : codes, frames and expected messages of tb_dec
// ============================================================================

// Members of these classes are read and written through handles in tb_dec,
// which the unused-signal check does not follow
/* verilator lint_off UNUSEDSIGNAL */
// One package holds every class of the vectors
/* verilator lint_off DECLFILENAME */
package tb_dec_pkg;
  import bxb_pkg::*;
  import bxb_tb_code_pkg::*;

  localparam int unsigned LANE_COUNT = 16;
  localparam int unsigned ENTRY_COUNT = 32;

  // Record kinds of the condensed model trace
  localparam int unsigned KIND_VNU_OUT = 0;
  localparam int unsigned KIND_WR_MSG = 3;
  localparam int unsigned KIND_DECISION = 4;
  localparam int unsigned KIND_ITERATION = 5;

  typedef logic [SYM_W-1:0] msg_sym_t[LANE_COUNT][ENTRY_COUNT];
  typedef logic [LDR_W-1:0] msg_ldr_t[LANE_COUNT][ENTRY_COUNT];

  // ==========================================================================
  // Expected messages of one group: every port and lane of one check group
  // ==========================================================================
  class dec_group;
    int unsigned       iter;
    int unsigned       layer;
    int unsigned       group;
    int unsigned       dc;
    bit                optional;
    int unsigned       vnu_count[PORT_COUNT] [LANE_COUNT];
    msg_sym_t          vnu_sym  [PORT_COUNT];
    msg_ldr_t          vnu_ldr  [PORT_COUNT];
    int unsigned       wr_count [PORT_COUNT] [LANE_COUNT];
    msg_sym_t          wr_sym   [PORT_COUNT];
    msg_ldr_t          wr_ldr   [PORT_COUNT];
    logic        [7:0] decision [PORT_COUNT] [LANE_COUNT];
    bit                wr_seen  [PORT_COUNT];
    int unsigned       wr_done;

    function new(int unsigned iteration, int unsigned block_row, int unsigned group_index);
      iter    = iteration;
      layer   = block_row;
      group   = group_index;
      dc      = 0;
      wr_done = 0;
      foreach (wr_seen[p]) wr_seen[p] = 1'b0;
    endfunction
  endclass

  // ==========================================================================
  // Frame: job, load data, expected outcome and messages
  // ==========================================================================
  class dec_frame;
    int unsigned       id;
    int unsigned       code_index;
    int unsigned       test;
    int unsigned       nm;
    int unsigned       iter_max;
    int unsigned       flags;
    int unsigned       offset;
    int unsigned       punct_start;
    int unsigned       punct_len;
    int unsigned       short_start;
    int unsigned       short_len;
    bit                dma_err;
    int unsigned       exp_iters;
    int unsigned       exp_status;
    int unsigned       exp_cpl;
    bit                exp_success;
    int unsigned       sym_k;
    chan_t             chan        [];
    logic        [7:0] list_sym    [];
    logic        [4:0] list_ldr    [];
    logic        [7:0] decisions   [];
    int unsigned       soft_count  [];
    logic        [4:0] soft_gamma  [];
    logic        [7:0] soft_sym    [];
    logic        [4:0] soft_ldr    [];
    dec_group          groups      [$ ];
    int unsigned       mandatory;
    int unsigned       errors;

    function void read(vector_file file, vector_code codes[$]);
      int unsigned n;
      int unsigned records;
      dec_group    current;
      id          = file.next();
      code_index  = file.next();
      test        = file.next();
      nm          = file.next();
      iter_max    = file.next();
      flags       = file.next();
      offset      = file.next();
      punct_start = file.next();
      punct_len   = file.next();
      short_start = file.next();
      short_len   = file.next();
      dma_err     = file.next() != 0;
      exp_iters   = file.next();
      exp_status  = file.next();
      exp_cpl     = file.next();
      exp_success = file.next() != 0;
      sym_k       = file.next();
      errors      = 0;
      if (code_index >= codes.size()) begin
        file.broken = 1'b1;
        return;
      end
      n         = codes[code_index].n();
      chan      = new[n];
      list_sym  = new[n * nm];
      list_ldr  = new[n * nm];
      decisions = new[n];
      for (int unsigned s = 0; s < n; s++) begin
        chan[s]        = '0;
        chan[s].forced = file.next() != 0;
        chan[s].hard   = sym_t'(file.next());
        for (int b = 0; b < BITS_MAX; b++) chan[s].mag[b] = LDR_W'(file.next());
      end
      for (int unsigned s = 0; s < n * nm; s++) begin
        list_sym[s] = 8'(file.next());
        list_ldr[s] = 5'(file.next());
      end
      for (int unsigned s = 0; s < n; s++) decisions[s] = 8'(file.next());

      // Extrinsic list E(n) of every symbol, count, gamma and nm entries
      if (flags[5]) begin
        if (sym_k == 0 || sym_k > nm) begin
          file.broken = 1'b1;
          return;
        end
        soft_count = new[n];
        soft_gamma = new[n];
        soft_sym   = new[n * nm];
        soft_ldr   = new[n * nm];
        for (int unsigned s = 0; s < n; s++) begin
          soft_count[s] = file.next();
          soft_gamma[s] = 5'(file.next());
          for (int unsigned i = 0; i < nm; i++) begin
            soft_sym[s*nm+i] = 8'(file.next());
            soft_ldr[s*nm+i] = 5'(file.next());
          end
        end
      end

      records = file.next();
      current = null;
      for (int unsigned r = 0; r < records && !file.broken; r++) begin
        int unsigned kind;
        int unsigned iter;
        int unsigned layer;
        int unsigned group;
        int unsigned lane;
        int unsigned port;
        int unsigned count;
        kind = file.next();
        iter = file.next();
        if (kind == KIND_ITERATION) begin
          void'(file.next());
          continue;
        end
        layer = file.next();
        group = file.next();
        lane  = file.next();
        port  = file.next();
        if (lane >= LANE_COUNT || port >= PORT_COUNT) begin
          file.broken = 1'b1;
          break;
        end
        if (current == null || current.iter != iter || current.layer != layer ||
            current.group != group) begin
          current          = new(iter, layer, group);
          current.optional = iter > exp_iters;
          groups.push_back(current);
        end
        if (port + 1 > current.dc) current.dc = port + 1;
        count = file.next();
        case (kind)
          KIND_VNU_OUT: begin
            current.vnu_count[port][lane] = count;
            for (int unsigned i = 0; i < count; i++) begin
              current.vnu_sym[port][lane][i] = 8'(file.next());
              current.vnu_ldr[port][lane][i] = 5'(file.next());
            end
          end
          KIND_WR_MSG: begin
            current.wr_count[port][lane] = count;
            for (int unsigned i = 0; i < count; i++) begin
              current.wr_sym[port][lane][i] = 8'(file.next());
              current.wr_ldr[port][lane][i] = 5'(file.next());
            end
          end
          KIND_DECISION: current.decision[port][lane] = 8'(count);
          default: file.broken = 1'b1;
        endcase
      end
      mandatory = 0;
      foreach (groups[g]) if (!groups[g].optional) mandatory++;
    endfunction

    function bit sym_out();
      return flags[5];
    endfunction

    // Bytes per symbol record, count and gamma and sym_k entries in 16-byte beats
    function int unsigned sym_stride();
      return 16 * ((2 + 2 * sym_k + 15) / 16);
    endfunction

    function bit shortened(int unsigned symbol);
      return symbol >= short_start && symbol < short_start + short_len;
    endfunction
  endclass

  // ==========================================================================
  // Whole vector file
  // ==========================================================================
  function automatic bit read_vectors(input string path, ref vector_code codes[$],
                                      ref dec_frame frames[$]);
    vector_file  file;
    int unsigned code_count;
    int unsigned frame_count;
    file = new(path);
    if (!file.read_header(code_count, frame_count)) return 1'b0;
    for (int unsigned c = 0; c < code_count; c++) begin
      vector_code code;
      code = new();
      code.read(file);
      codes.push_back(code);
    end
    for (int unsigned f = 0; f < frame_count && !file.broken; f++) begin
      dec_frame frame;
      frame = new();
      frame.read(file, codes);
      frames.push_back(frame);
    end
    if (file.fd != 0) $fclose(file.fd);
    return !file.broken;
  endfunction

endpackage
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */
