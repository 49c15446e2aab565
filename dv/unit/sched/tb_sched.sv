// ============================================================================
// tb_sched.sv : decoder control with modelled VNU and CNP
// ============================================================================

/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
// Reference arithmetic uses plain integers sized for any code
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNDRIVEN */
// Code and frame classes live beside the testbench and are filled through
// their handles
/* verilator lint_off MULTIDRIVENPROC */
// Monitors share the scoreboard counters and queues, with blocking updates
module tb_sched;

  import bxb_pkg::*;
  import bxb_sched_pkg::*;

  localparam cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned FRAMES = 9;
  localparam int unsigned CYCLES_MAX = 400000;

  // ==========================================================================
  // Field and CRC references
  // ==========================================================================
  function automatic int field_m(int field);
    return (field == 0) ? 4 : (field == 1) ? 6 : 8;
  endfunction

  function automatic int gf_mul(int a, int b, int field);
    int m;
    int poly;
    int product;
    m       = field_m(field);
    poly    = (field == 0) ? 'h13 : (field == 1) ? 'h43 : 'h11d;
    product = 0;
    for (int i = 0; i < m; i++) begin
      if (((b >> i) & 1) != 0) product = product ^ a;
      a = a << 1;
      if ((a & (1 << m)) != 0) a = a ^ poly;
    end
    return product;
  endfunction

  function automatic int gf_div(int a, int h, int field);
    for (int x = 0; x < (1 << field_m(field)); x++) begin
      if (gf_mul(x, h, field) == a) return x;
    end
    return -1;
  endfunction

  function automatic bit [31:0] crc32(bit [7:0] bytes[$], int count);
    bit [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      crc = crc ^ 32'(bytes[i]);
      for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  // ==========================================================================
  // Codes and frames
  // ==========================================================================
  class code_c;
    int field;
    int z;
    int mb;
    int nb;
    bit present[12][36];
    int shift[12][36];
    int h[12][36];
    int dv[36];
    int slot[12][36];
    int edge_base[36];
    int dc[12];
    int port_col[12][8];

    function void derive();
      int base;
      base = 0;
      for (int r = 0; r < mb; r++) begin
        dc[r] = 0;
        for (int j = 0; j < nb; j++) begin
          if (present[r][j]) begin
            port_col[r][dc[r]] = j;
            dc[r]++;
          end
        end
      end
      for (int j = 0; j < nb; j++) begin
        dv[j] = 0;
        for (int r = 0; r < mb; r++) begin
          if (present[r][j]) begin
            slot[r][j] = dv[j];
            dv[j]++;
          end
        end
        edge_base[j] = base;
        base += (z / 16) * dv[j];
      end
    endfunction

    function int n();
      return nb * z;
    endfunction
    function int k();
      return (nb - mb) * z;
    endfunction

    // Node reached by lane k of group g through port p of row r
    function int node(int r, int p, int g, int lane);
      int j;
      j = port_col[r][p];
      return j * z + (g * LANES + lane + shift[r][j]) % z;
    endfunction

    function bit valid();
      int edges;
      edges = 0;
      for (int r = 0; r < mb; r++) if (dc[r] < 4 || dc[r] > 8) return 0;
      for (int j = 0; j < nb; j++) begin
        if (dv[j] < 2 || dv[j] > 3) return 0;
        edges += dv[j] * z;
      end
      return (edges <= 1152) && (n() <= 576);
    endfunction
  endclass

  function automatic code_c random_code(int field, int z, int mb);
    code_c code;
    int    tries;
    for (tries = 0; tries < 10000; tries++) begin
      code       = new();
      code.field = field;
      code.z     = z;
      code.mb    = mb;
      code.nb    = $urandom_range(mb + 2, (576 / z < 3 * mb) ? 576 / z : 3 * mb);
      for (int j = 0; j < code.nb; j++) begin
        int weight;
        weight = (mb >= 3 && $urandom_range(0, 2) == 0) ? 3 : 2;
        for (int w = 0; w < weight; w++) begin
          int r;
          do r = $urandom_range(0, mb - 1); while (code.present[r][j]);
          code.present[r][j] = 1'b1;
          code.shift[r][j]   = $urandom_range(0, z - 1);
          code.h[r][j]       = $urandom_range(1, (1 << field_m(field)) - 1);
        end
      end
      code.derive();
      if (code.valid()) return code;
    end
    $fatal(1, "tb_sched: no code found");
    return code;
  endfunction

  // Z = 16 and dc = 8, each pair of rows on eight columns of its own. Two
  // rows put every node in both layers. With six, the first layer of an
  // iteration shares no node with the layers in flight.
  function automatic code_c paired_code(int field, int mb);
    code_c code;
    code       = new();
    code.field = field;
    code.z     = 16;
    code.mb    = mb;
    code.nb    = 4 * mb;
    for (int r = 0; r < mb; r++) begin
      for (int j = 8 * (r / 2); j < 8 * (r / 2) + 8; j++) begin
        code.present[r][j] = 1'b1;
        code.shift[r][j]   = $urandom_range(0, 15);
        code.h[r][j]       = $urandom_range(1, (1 << field_m(field)) - 1);
      end
    end
    code.derive();
    return code;
  endfunction

  class frame_c;
    int           index;
    code_c        code;
    int           nm;
    int           offset;
    bit           minmax;
    int           iters;
    bit           early_stop;
    bit           crc_check;
    bit           write_err;
    bit           abort;
    bit           abort_sweep;
    int           abort_group;
    logic  [63:0] dec_addr;
    beat_t        intr        [576] [  2];
    chan_t        chan        [576];
    int           target      [ 33] [576];
    // Outcome, filled while the frame runs
    int           ref_dec     [576];
    int           stop_iter;
    bit           aborted;
    bit           zero_at_end;
    // Without early stop a test can answer after the next iteration's first
    // writes, so its expected answer is taken at the iteration's last check
    bit           zero_marks  [  $];

    function int beats();
      return (nm > 16) ? 2 : 1;
    endfunction
    function int groups();
      return code.z / LANES;
    endfunction
  endclass

  frame_c frames[FRAMES];

  // Bits in order, the first in the low bit of the first byte
  function automatic void to_bytes(input bit bits[$], input int count, output bit [7:0] bytes[$]);
    bytes.delete();
    for (int i = 0; i < count; i++) begin
      bit [7:0] value;
      for (int b = 0; b < 8; b++) value[b] = bits[i*8+b];
      bytes.push_back(value);
    end
  endfunction

  // Random information with its CRC-32 in the last four bytes
  function automatic void plant_crc(frame_c f, int t);
    int m;
    int kbits;
    int kbytes;
    bit bits[$];
    bit [7:0] bytes[$];
    bit [31:0] crc;
    m      = field_m(f.code.field);
    kbits  = f.code.k() * m;
    kbytes = kbits / 8;
    for (int b = 0; b < kbits; b++) bits.push_back(1'($urandom()));
    to_bytes(bits, kbytes, bytes);
    crc = crc32(bytes, kbytes - 4);
    for (int b = 0; b < 32; b++) bits[(kbytes-4)*8+b] = crc[b];
    for (int n = 0; n < f.code.k(); n++) begin
      int value;
      value = 0;
      for (int b = 0; b < m; b++) value |= int'(bits[n*m+b]) << b;
      f.target[t][n] = value;
    end
  endfunction

  function automatic frame_c make_frame(int index, int kind, code_c previous);
    frame_c f;
    int     field;
    int     q;
    f       = new();
    f.index = index;
    field   = (kind == 5) ? $urandom_range(1, 2) : $urandom_range(0, 2);
    case (kind)
      0, 7: f.code = paired_code(field, 6);
      6: f.code = paired_code(field, 2);
      3, 4:
      f.code = (previous != null && kind == 4) ? previous :
          random_code(field, 16 * $urandom_range(1, 4), 3);
      default: f.code = random_code(field, 16 * $urandom_range(1, 4), $urandom_range(2, 4));
    endcase
    field = f.code.field;
    q = 1 << field_m(field);
    f.nm = (kind == 0 || kind == 6 || kind == 7) ? 4 : (kind == 5) ?
        $urandom_range(17, (q < 32) ? q : 32) : $urandom_range(4, (q < 32) ? q : 32);
    f.offset = $urandom_range(0, 15);
    f.minmax = 1'($urandom());
    f.iters = (kind == 0) ? 5 : (kind == 2) ? 2 : $urandom_range(3, 5);
    f.early_stop = (kind != 2 && kind != 7);
    f.crc_check = (kind == 2) ? 1'b1 : 1'($urandom());
    f.write_err = (kind == 5);
    f.abort = (kind == 3 || kind == 8);
    f.abort_sweep = (kind == 8);
    f.abort_group = $urandom_range(1, 2 * f.code.mb * f.groups());
    f.dec_addr = {$urandom(), $urandom()} & ~64'hF;
    for (int n = 0; n < f.code.n(); n++) begin
      for (int b = 0; b < 2; b++) begin
        for (int e = 0; e < 16; e++) begin
          f.intr[n][b][e].sym = sym_t'($urandom_range(0, q - 1));
          f.intr[n][b][e].ldr = ldr_t'($urandom());
        end
      end
      f.chan[n]        = '0;
      f.chan[n].forced = 1'($urandom_range(0, 15) == 0);
      f.chan[n].hard   = sym_t'($urandom_range(0, q - 1));
      f.chan[n].mag    = {$urandom(), $urandom()};
      f.ref_dec[n]     = 0;
    end
    // Random words, a codeword at the stopping iteration
    for (int t = 1; t <= f.iters; t++) begin
      for (int n = 0; n < f.code.n(); n++) f.target[t][n] = $urandom_range(1, q - 1);
    end
    if (kind == 0) begin
      for (int n = 0; n < f.code.n(); n++) f.target[2][n] = 0;
    end else if (kind == 2) begin
      plant_crc(f, f.iters);
    end else if (!f.abort) begin
      int t;
      t = $urandom_range(1, f.iters);
      for (int n = 0; n < f.code.n(); n++) f.target[t][n] = 0;
    end
    f.stop_iter = 0;
    return f;
  endfunction

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                    clk;
  logic                    rst_n;
  logic                    job_valid;
  logic                    job_ready;
  job_t                    job;
  logic                    result_valid;
  logic                    result_ready;
  result_t                 result;
  logic                    abort_valid;
  logic       [ SEQ_W-1:0] abort_seq;
  logic                    load_valid          [LANES];
  load_beat_t              load_beat           [LANES];
  logic                    load_done;
  logic                    load_free;
  logic                    load_claim;
  logic                    load_release;
  logic       [SYMIDX_W:0] load_limit;
  logic                    load_free_idle;
  logic                    sym_dma_cmd_valid;
  logic                    sym_dma_cmd_ready;
  dma_cmd_t                sym_dma_cmd;
  logic                    sym_dma_wdata_valid;
  logic                    sym_dma_wdata_ready;
  dma_wdata_t              sym_dma_wdata;
  logic                    sym_dma_wrsp_valid;
  logic                    sym_dma_wrsp_ready;
  dma_wrsp_t               sym_dma_wrsp;
  ldr_t                    vnu_out_gamma       [LANES];
  logic                    ct_req_valid;
  ct_req_t                 ct_req;
  logic                    ct_rsp_valid;
  ct_rsp_t                 ct_rsp;
  logic                    dma_cmd_valid;
  logic                    dma_cmd_ready;
  dma_cmd_t                dma_cmd;
  logic                    dma_wdata_valid;
  logic                    dma_wdata_ready;
  dma_wdata_t              dma_wdata;
  logic                    dma_wrsp_valid;
  logic                    dma_wrsp_ready;
  dma_wrsp_t               dma_wrsp;
  mode_t                   mode;
  logic                    vnu_in_valid;
  dec_tag_t                vnu_in_tag;
  vnu_req_t                vnu_in_req          [LANES];
  logic                    vnu_out_valid;
  dec_tag_t                vnu_out_tag;
  msg_beat_t               vnu_out_msg         [LANES];
  logic                    cnp_in_valid;
  check_ctl_t              cnp_in_ctl;
  dec_tag_t                cnp_in_tag;
  msg_beat_t               cnp_in_msg          [LANES];
  logic                    cnp_credit;
  logic                    cnp_out_valid;
  logic                    cnp_out_ready;
  logic       [PORT_W-1:0] cnp_out_port;
  dec_tag_t                cnp_out_tag;
  cnp_beat_t               cnp_out_msg         [LANES];

  bxb_dec_path #(
      .CFG(CFG)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_valid          (job_valid),
      .job_ready          (job_ready),
      .job                (job),
      .result_valid       (result_valid),
      .result_ready       (result_ready),
      .result             (result),
      .abort_valid        (abort_valid),
      .abort_seq          (abort_seq),
      .load_valid         (load_valid),
      .load_beat          (load_beat),
      .load_done          (load_done),
      .load_free          (load_free),
      .load_claim         (load_claim),
      .load_release       (load_release),
      .load_limit         (load_limit),
      .load_free_idle     (load_free_idle),
      .ct_req_valid       (ct_req_valid),
      .ct_req             (ct_req),
      .ct_rsp_valid       (ct_rsp_valid),
      .ct_rsp             (ct_rsp),
      .dma_cmd_valid      (dma_cmd_valid),
      .dma_cmd_ready      (dma_cmd_ready),
      .dma_cmd            (dma_cmd),
      .dma_wdata_valid    (dma_wdata_valid),
      .dma_wdata_ready    (dma_wdata_ready),
      .dma_wdata          (dma_wdata),
      .dma_wrsp_valid     (dma_wrsp_valid),
      .dma_wrsp_ready     (dma_wrsp_ready),
      .dma_wrsp           (dma_wrsp),
      .sym_dma_cmd_valid  (sym_dma_cmd_valid),
      .sym_dma_cmd_ready  (sym_dma_cmd_ready),
      .sym_dma_cmd        (sym_dma_cmd),
      .sym_dma_wdata_valid(sym_dma_wdata_valid),
      .sym_dma_wdata_ready(sym_dma_wdata_ready),
      .sym_dma_wdata      (sym_dma_wdata),
      .sym_dma_wrsp_valid (sym_dma_wrsp_valid),
      .sym_dma_wrsp_ready (sym_dma_wrsp_ready),
      .sym_dma_wrsp       (sym_dma_wrsp),
      .mode               (mode),
      .vnu_in_valid       (vnu_in_valid),
      .vnu_in_tag         (vnu_in_tag),
      .vnu_in_req         (vnu_in_req),
      .vnu_out_valid      (vnu_out_valid),
      .vnu_out_tag        (vnu_out_tag),
      .vnu_out_msg        (vnu_out_msg),
      .vnu_out_gamma      (vnu_out_gamma),
      .cnp_in_valid       (cnp_in_valid),
      .cnp_in_ctl         (cnp_in_ctl),
      .cnp_in_tag         (cnp_in_tag),
      .cnp_in_msg         (cnp_in_msg),
      .cnp_credit         (cnp_credit),
      .cnp_out_valid      (cnp_out_valid),
      .cnp_out_ready      (cnp_out_ready),
      .cnp_out_port       (cnp_out_port),
      .cnp_out_tag        (cnp_out_tag),
      .cnp_out_msg        (cnp_out_msg)
  );

  // Syndromes and zero tests seen from inside
  sym_t dut_synd[LANES][CFG.mb_max * (64 / LANES)];
  for (genvar c = 0; c < LANES; c++) begin : g_peek
    assign dut_synd[c] = dut.u_sched.u_synd.g_bank[c].synd;
  end

  logic zero_valid;
  logic zero_all;
  assign zero_valid = dut.u_sched.zero_valid;
  assign zero_all   = dut.u_sched.zero_all;

  // ==========================================================================
  // Clock, watchdog, errors
  // ==========================================================================
  int unsigned cycles;
  int unsigned errors;
  int unsigned checks;
  int unsigned hazard_stalls;
  int unsigned held_cycles;
  int unsigned free_cycles;
  int unsigned record_waits;
  int unsigned result_hold;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLES_MAX) begin
      $display("FAIL sched: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors < 30) $error("sched: %s", what);
  endtask

  // ==========================================================================
  // Code table
  // ==========================================================================
  // The code table answers two cycles after the request
  logic    ct_early_valid;
  ct_rsp_t ct_early;

  always @(posedge clk) begin
    if (!rst_n) begin
      ct_early_valid <= 1'b0;
      ct_rsp_valid   <= 1'b0;
    end else begin
      ct_early_valid <= ct_req_valid;
      ct_rsp_valid   <= ct_early_valid;
      ct_rsp         <= ct_early;
      if (ct_req_valid) begin
        frame_c    f;
        row_info_t row;
        int        r;
        f = frames[ct_req.code];
        r = ct_req.row;
        row = '0;
        row.dc = DC_W'(f.code.dc[r]);
        for (int p = 0; p < f.code.dc[r]; p++) begin
          int j;
          j                     = f.code.port_col[r][p];
          row.port[p].col       = COL_W'(j);
          row.port[p].shift     = SHIFT_W'(f.code.shift[r][j]);
          row.port[p].h         = sym_t'(f.code.h[r][j]);
          row.port[p].dv        = 2'(f.code.dv[j]);
          row.port[p].slot      = 2'(f.code.slot[r][j]);
          row.port[p].edge_base = SYMIDX_W'(f.code.edge_base[j]);
          row.port[p].node_base = SYMIDX_W'(j * f.code.z / 16);
        end
        ct_early     <= '0;
        ct_early.row <= row;
      end
    end
  end

  // ==========================================================================
  // Load path and jobs
  // ==========================================================================
  int loaded;
  int started;

  initial begin
    loaded       = 0;
    job_valid    = 1'b0;
    job          = '0;
    load_done    = 1'b0;
    load_claim   = 1'b0;
    load_release = 1'b0;
    for (int b = 0; b < LANES; b++) begin
      load_valid[b] = 1'b0;
      load_beat[b]  = '0;
    end
    // The frames are made at time zero, and reset ends later
    #2;
    wait (rst_n === 1'b1);
    for (int fi = 0; fi < FRAMES; fi++) begin
      frame_c f;
      f = frames[fi];
      @(posedge clk);
      while (load_free !== 1'b1) @(posedge clk);
      #1;
      load_claim = 1'b1;
      @(posedge clk);
      #1;
      load_claim = 1'b0;
      for (int a = 0; a < f.code.n() / LANES; a++) begin
        for (int bt = 0; bt < f.beats(); bt++) begin
          #1;
          if (32'(load_limit) < (a + 1) * LANES) begin
            $error("tb_sched: load limit %0d below node %0d", load_limit, (a + 1) * LANES - 1);
            errors++;
          end
          for (int b = 0; b < LANES; b++) begin
            int n;
            n                    = a * LANES + b;
            load_valid[b]        = 1'b1;
            load_beat[b].node    = SYMIDX_W'(a);
            load_beat[b].beat    = 1'(bt);
            load_beat[b].last    = (bt == f.beats() - 1);
            load_beat[b].entries = f.intr[n][bt];
            load_beat[b].chan    = f.chan[n];
          end
          @(posedge clk);
        end
      end
      #1;
      for (int b = 0; b < LANES; b++) load_valid[b] = 1'b0;
      load_done = 1'b1;
      @(posedge clk);
      #1;
      load_done            = 1'b0;
      job                  = '0;
      job.seq              = SEQ_W'(fi);
      job.code             = CODE_W'(fi);
      job.slot             = 1'b0;
      job.info.valid       = 1'b1;
      job.info.field       = field_e'(f.code.field);
      job.info.zsel        = zsel_e'(f.code.z / 16 - 1);
      job.info.mb          = f.code.mb;
      job.info.nb          = f.code.nb;
      job.nm               = NM_W'(f.nm);
      job.offset           = offset_t'(f.offset);
      job.minmax           = f.minmax;
      job.iters            = ITER_W'(f.iters);
      job.flags.early_stop = f.early_stop;
      job.flags.crc_check  = f.crc_check;
      job.dec_addr         = f.dec_addr;
      job_valid            = 1'b1;
      @(posedge clk);
      while (job_ready !== 1'b1) @(posedge clk);
      #1 job_valid = 1'b0;
      loaded++;
    end
  end

  // ==========================================================================
  // Decode progress of the frame in the decode half
  // ==========================================================================
  int     dec_index;
  frame_c dec_frame;
  int     vnu_beat_index;
  int     vnu_group_index;
  int     last_group_cycle;
  int     out_check_index;
  int     zero_answers;
  bit     abort_sent;

  // Edge messages as last written, with the frame that wrote them
  beat_t  ref_edge         [576][3] [2];
  count_t ref_edge_count   [576][3];
  int     ref_edge_frame   [576][3];

  // One-cycle abort request, driven away from the clock edge
  task automatic send_abort(int index);
    abort_sent = 1;
    fork
      begin
        #1;
        abort_valid = 1'b1;
        abort_seq   = SEQ_W'(index);
        @(posedge clk);
        #1 abort_valid = 1'b0;
      end
    join_none
  endtask

  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready) begin
      dec_index = started;
      dec_frame = frames[started];
      started++;
      vnu_beat_index   = 0;
      vnu_group_index  = 0;
      out_check_index  = 0;
      zero_answers     = 0;
      abort_sent       = 0;
      last_group_cycle = -1000;
      // Abort in the cycle after the start, while the code table sweep runs,
      // and keep the output stage busy with the previous frame's result, so
      // that the stopped frame's record has to wait
      if (dec_frame.abort_sweep) begin
        result_hold = cycles + 64;
        send_abort(dec_frame.index);
      end
    end
  end

  function automatic int group_iter(frame_c f, int index);
    return index / (f.code.mb * f.groups());
  endfunction

  // Reference syndrome of the decisions stored so far
  function automatic bit ref_synd_zero(frame_c f, output int synd[768]);
    bit zero;
    zero = 1'b1;
    for (int r = 0; r < f.code.mb; r++) begin
      for (int t = 0; t < f.code.z; t++) begin
        int s;
        s = 0;
        for (int j = 0; j < f.code.nb; j++) begin
          if (f.code.present[r][j]) begin
            s ^= gf_mul(f.code.h[r][j], f.ref_dec[j*f.code.z+(t+f.code.shift[r][j])%f.code.z],
                        f.code.field);
          end
        end
        synd[r*f.code.z+t] = s;
        if (s != 0) zero = 1'b0;
      end
    end
    return zero;
  endfunction

  // ==========================================================================
  // VNU model: checks every read beat, returns the intrinsic list as U
  // ==========================================================================
  dec_tag_t  vnu_pipe_tag  [VNU_LATENCY];
  logic      vnu_pipe_valid[VNU_LATENCY];
  msg_beat_t vnu_pipe_msg  [VNU_LATENCY] [LANES];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < VNU_LATENCY; i++) vnu_pipe_valid[i] <= 1'b0;
    end else begin
      for (int i = VNU_LATENCY - 1; i > 0; i--) begin
        vnu_pipe_valid[i] <= vnu_pipe_valid[i-1];
        vnu_pipe_tag[i]   <= vnu_pipe_tag[i-1];
        vnu_pipe_msg[i]   <= vnu_pipe_msg[i-1];
      end
      vnu_pipe_valid[0] <= vnu_in_valid;
      vnu_pipe_tag[0]   <= vnu_in_tag;
      for (int k = 0; k < LANES; k++) begin
        vnu_pipe_msg[0][k].first   <= vnu_in_req[k].first;
        vnu_pipe_msg[0][k].last    <= vnu_in_req[k].last;
        vnu_pipe_msg[0][k].count   <= count_t'(dec_frame == null ? 0 : dec_frame.nm);
        vnu_pipe_msg[0][k].entries <= vnu_in_req[k].intr;
      end
      if (vnu_in_valid) check_vnu_beat();
    end
  end

  assign vnu_out_valid       = vnu_pipe_valid[VNU_LATENCY-1];
  assign vnu_out_tag         = vnu_pipe_tag[VNU_LATENCY-1];
  assign vnu_out_msg         = vnu_pipe_msg[VNU_LATENCY-1];

  // No frame of this test asks for the symbol output
  assign vnu_out_gamma       = '{default: '0};
  assign sym_dma_cmd_ready   = 1'b1;
  assign sym_dma_wdata_ready = 1'b1;
  assign sym_dma_wrsp_valid  = 1'b0;
  assign sym_dma_wrsp        = '0;

  always @(posedge clk) begin
    if (rst_n && (sym_dma_cmd_valid || sym_dma_wdata_valid || dut.soft_busy)) begin
      $error("tb_sched: symbol output or soft pass of an unflagged frame");
      errors++;
    end
  end

  task automatic check_vnu_beat();
    frame_c f;
    int     per_group;
    int     group_index;
    int     iter;
    int     layer;
    int     g;
    int     port;
    int     beat;
    f           = dec_frame;
    per_group   = 0;
    group_index = vnu_group_index;
    iter        = group_iter(f, group_index);
    layer       = (group_index / f.groups()) % f.code.mb;
    g           = group_index % f.groups();
    port        = (vnu_beat_index / f.beats());
    beat        = vnu_beat_index % f.beats();
    checks++;

    // A frame stopped in the sweep issues nothing
    if (f.abort_sweep) begin
      fail($sformatf("frame %0d read a group after its abort in the sweep", f.index));
    end

    // Order of groups, ports and beats
    if (vnu_in_tag.layer != layer || vnu_in_tag.group != g || vnu_in_tag.port != port) begin
      fail($sformatf(
           "frame %0d read order: got layer %0d group %0d port %0d, expected %0d %0d %0d",
           f.index,
           vnu_in_tag.layer,
           vnu_in_tag.group,
           vnu_in_tag.port,
           layer,
           g,
           port
           ));
    end
    if (port == 0 && beat == 0) begin
      if (cycles - last_group_cycle < f.nm + 4) begin
        fail($sformatf("groups %0d cycles apart, nm + 4 is %0d", cycles - last_group_cycle, f.nm + 4
             ));
      end
      last_group_cycle = cycles;
    end
    if (iter >= f.iters) fail("group read past the iteration limit");
    if (mode.field != field_e'(f.code.field) || mode.nm != NM_W'(f.nm) ||
        mode.offset != offset_t'(f.offset) || mode.minmax != f.minmax) begin
      fail($sformatf(
           "frame %0d VNU mode field %0d nm %0d offset %0d minmax %0d",
           f.index,
           mode.field,
           mode.nm,
           mode.offset,
           mode.minmax
           ));
    end

    for (int k = 0; k < LANES; k++) begin
      int j;
      int n;
      int s;
      int x1;
      int x2;
      bit absent1;
      bit absent2;
      j = f.code.port_col[layer][port];
      n = f.code.node(layer, port, g, k);
      s = f.code.slot[layer][j];
      x1 = (s == 0) ? 1 : 0;
      x2 = (s == 2) ? 1 : 2;
      absent1 = (iter == 0) && (x1 > s);
      absent2 = (iter == 0) && (f.code.dv[j] == 3) && (x2 > s);
      if (vnu_in_req[k].intr !== f.intr[n][beat])
        fail($sformatf("lane %0d node %0d intrinsic beat", k, n));
      if (vnu_in_req[k].chan !== f.chan[n])
        fail($sformatf("lane %0d node %0d channel record", k, n));
      if (vnu_in_req[k].dv != f.code.dv[j]) fail($sformatf("lane %0d dv", k));
      if (vnu_in_req[k].first != (beat == 0) || vnu_in_req[k].last != (beat == f.beats() - 1)) begin
        fail($sformatf("lane %0d beat flags", k));
      end
      if (vnu_in_req[k].absent1 != absent1 || vnu_in_req[k].absent2 != absent2) begin
        fail($sformatf(
             "frame %0d iteration %0d lane %0d absent flags %b%b expected %b%b",
             f.index,
             iter,
             k,
             vnu_in_req[k].absent1,
             vnu_in_req[k].absent2,
             absent1,
             absent2
             ));
      end
      // After an abort the squashed writes leave the references stale
      if (!(f.abort && abort_sent)) begin
        if (!absent1 && ref_edge_frame[n][x1] == f.index &&
            (vnu_in_req[k].v1 !== ref_edge[n][x1][beat] || vnu_in_req[k].count1 !== ref_edge_count[n][x1])) begin
          fail($sformatf(
               "frame %0d lane %0d node %0d slot %0d: V1 is not the last write", f.index, k, n, x1
               ));
        end
        if (!absent1 && ref_edge_frame[n][x1] != f.index) begin
          fail($sformatf("frame %0d node %0d slot %0d read before its first write", f.index, n, x1
               ));
        end
        if (f.code.dv[j] == 3 && !absent2 &&
            (vnu_in_req[k].v2 !== ref_edge[n][x2][beat] || vnu_in_req[k].count2 !== ref_edge_count[n][x2] ||
             ref_edge_frame[n][x2] != f.index)) begin
          fail($sformatf(
               "frame %0d lane %0d node %0d slot %0d: V2 is not the last write", f.index, k, n, x2
               ));
        end
      end
      if (absent1 && (vnu_in_req[k].v1 !== '0 || vnu_in_req[k].count1 !== '0))
        fail("absent V1 not empty");
    end

    vnu_beat_index++;
    if (vnu_beat_index == f.code.dc[layer] * f.beats()) begin
      vnu_beat_index = 0;
      vnu_group_index++;
    end

    // Abort part way through the frame
    if (f.abort && !abort_sent && vnu_group_index == f.abort_group) send_abort(f.index);
  endtask

  // ==========================================================================
  // CNP model: collects checks, answers in order with ports shuffled
  // ==========================================================================
  typedef struct {
    dec_tag_t tag;
    int       frame;
    int       index;
    int       ready_cycle;
  } check_t;

  check_t in_queue    [$];
  int     in_port;
  int     in_beat;
  int     checks_held;

  always @(posedge clk) begin
    if (rst_n && cnp_in_valid) begin
      frame_c f;
      int     layer;
      int     g;
      int     j;
      f     = dec_frame;
      layer = cnp_in_tag.layer;
      g     = cnp_in_tag.group;
      if (in_port == 0 && in_beat == 0) checks_held++;
      if (checks_held > CNP_CHECKS) fail("more checks in the CNP than credits");
      if (cnp_in_ctl.port != in_port || cnp_in_ctl.dc != f.code.dc[layer] || cnp_in_ctl.mode.nm != f.nm ||
          cnp_in_ctl.mode.field != field_e'(f.code.field) ||
          cnp_in_ctl.mode.offset != offset_t'(f.offset) || cnp_in_ctl.mode.minmax != f.minmax) begin
        fail($sformatf("CNP control port %0d", in_port));
      end
      j = f.code.port_col[layer][in_port];
      for (int k = 0; k < LANES; k++) begin
        int n;
        n = f.code.node(layer, in_port, g, k);
        if (cnp_in_msg[k].count != f.nm) fail("CNP input count");
        for (int e = 0; e < 16; e++) begin
          if (cnp_in_msg[k].entries[e].sym != gf_mul(
                  f.intr[n][in_beat][e].sym, f.code.h[layer][j], f.code.field
              ) || cnp_in_msg[k].entries[e].ldr != f.intr[n][in_beat][e].ldr) begin
            fail($sformatf("CNP input lane %0d node %0d entry %0d not h times U", k, n, e));
            break;
          end
        end
      end
      in_beat++;
      if (in_beat == f.beats()) begin
        in_beat = 0;
        in_port++;
      end
      if (in_port == f.code.dc[layer]) begin
        check_t c;
        in_port = 0;
        c.tag = cnp_in_tag;
        c.tag.port = '0;
        c.frame = f.index;
        c.ready_cycle = cycles +
            ((f.code.z == 16 && f.nm == 4) ? $urandom_range(1, 3) : $urandom_range(1, 24));
        in_queue.push_back(c);
      end
    end
  end

  // Output driver
  typedef struct {
    int        port;
    int        beat;
    cnp_beat_t msg[LANES];
  } out_beat_t;

  out_beat_t out_beats [$];
  check_t    out_check;
  bit        out_busy;

  task automatic build_check(check_t c);
    frame_c f;
    int     layer;
    int     order [8];
    int     dc;
    f     = frames[c.frame];
    layer = c.tag.layer;
    dc    = f.code.dc[layer];
    for (int p = 0; p < dc; p++) order[p] = p;
    for (int p = dc - 1; p > 0; p--) begin
      int other;
      int keep;
      other        = $urandom_range(0, p);
      keep         = order[p];
      order[p]     = order[other];
      order[other] = keep;
    end
    for (int i = 0; i < dc; i++) begin
      int        p;
      int        q;
      int        count;
      cnp_beat_t msg   [2][LANES];
      p     = order[i];
      q     = 1 << field_m(f.code.field);
      count = $urandom_range(1, f.nm);
      for (int k = 0; k < LANES; k++) begin
        int ldr;
        ldr = 0;
        for (int bt = 0; bt < 2; bt++) begin
          msg[bt][k].first    = (bt == 0);
          msg[bt][k].last     = (bt == f.beats() - 1);
          msg[bt][k].count    = count_t'(count);
          msg[bt][k].decision = '0;
          for (int e = 0; e < 16; e++) begin
            msg[bt][k].entries[e].sym = sym_t'($urandom_range(0, q - 1));
            msg[bt][k].entries[e].ldr = ldr_t'(ldr);
            ldr = (ldr + $urandom_range(0, 2) > 31) ? 31 : ldr + $urandom_range(0, 2);
          end
        end
      end
      for (int bt = 0; bt < f.beats(); bt++) begin
        out_beat_t ob;
        ob.port = p;
        ob.beat = bt;
        ob.msg  = msg[bt];
        out_beats.push_back(ob);
      end
    end
  endtask

  // Decisions come from the frame's plan for the iteration of the check
  always @(posedge clk) begin
    if (!rst_n) begin
      cnp_out_valid <= 1'b0;
      cnp_credit    <= 1'b0;
      out_busy = 1'b0;
    end else begin
      cnp_credit <= 1'b0;
      if (cnp_out_valid && cnp_out_ready) begin
        accept_beat(out_beats[0]);
        void'(out_beats.pop_front());
        if (out_beats.size() == 0) begin
          out_busy = 1'b0;
          cnp_credit <= 1'b1;
          checks_held--;
        end
      end
      if (!out_busy && in_queue.size() != 0 && cycles >= in_queue[0].ready_cycle) begin
        out_check = in_queue.pop_front();
        build_check(out_check);
        out_busy = 1'b1;
      end
      if (out_busy) begin
        frame_c f;
        int     iter;
        int     layer;
        int     g;
        f     = frames[out_check.frame];
        iter  = group_iter(f, out_check_index) + 1;
        layer = out_check.tag.layer;
        g     = out_check.tag.group;
        cnp_out_valid <= 1'b1;
        cnp_out_port  <= PORT_W'(out_beats[0].port);
        cnp_out_tag   <= out_check.tag;
        for (int k = 0; k < LANES; k++) begin
          int j;
          int n;
          j = f.code.port_col[layer][out_beats[0].port];
          n = f.code.node(layer, out_beats[0].port, g, k);
          cnp_out_msg[k] <= out_beats[0].msg[k];
          cnp_out_msg[k].decision <= sym_t'(gf_mul(
              f.target[(iter>f.iters)?f.iters : iter][n], f.code.h[layer][j], f.code.field
          ));
        end
      end else begin
        cnp_out_valid <= 1'b0;
      end
    end
  end

  // Reference update for every accepted beat that is not squashed
  task automatic accept_beat(out_beat_t ob);
    frame_c f;
    int     iter;
    int     layer;
    int     g;
    int     j;
    bit     squashed;
    f        = frames[out_check.frame];
    iter     = group_iter(f, out_check_index) + 1;
    layer    = out_check.tag.layer;
    g        = out_check.tag.group;
    j        = f.code.port_col[layer][ob.port];
    squashed = (f.stop_iter != 0 && iter > f.stop_iter) || (f.abort && abort_sent);
    if (f.early_stop && iter > 1 && zero_answers < iter - 1) begin
      fail($sformatf(
           "frame %0d iteration %0d write accepted before the zero test of the one before",
           f.index,
           iter
           ));
    end
    if (!squashed) begin
      for (int k = 0; k < LANES; k++) begin
        int n;
        n = f.code.node(layer, ob.port, g, k);
        for (int e = 0; e < 16; e++) begin
          ref_edge[n][f.code.slot[layer][j]][ob.beat][e].sym =
              sym_t'(gf_div(ob.msg[k].entries[e].sym, f.code.h[layer][j], f.code.field));
          ref_edge[n][f.code.slot[layer][j]][ob.beat][e].ldr = ob.msg[k].entries[e].ldr;
        end
        ref_edge_count[n][f.code.slot[layer][j]] = ob.msg[k].count;
        ref_edge_frame[n][f.code.slot[layer][j]] = f.index;
        if (ob.beat == 0) f.ref_dec[n] = f.target[iter][n];
      end
    end
    if (ob.beat == f.beats() - 1 && out_beats.size() == 1) begin
      out_check_index++;
      // Last check of an iteration: the decisions of a stop are now known
      if (out_check_index % (f.code.mb * f.groups()) == 0 && !squashed) begin
        int synd [768];
        bit zero;
        zero = ref_synd_zero(f, synd);
        f.zero_at_end = zero;
        if (!f.early_stop) f.zero_marks.push_back(zero);
        if (f.stop_iter == 0 && ((zero && f.early_stop) || iter == f.iters)) f.stop_iter = iter;
      end
    end
  endtask

  // ==========================================================================
  // Zero tests against the syndrome of the reference decisions
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && zero_valid && dec_frame != null) begin
      frame_c f;
      int     synd [768];
      bit     zero;
      f    = dec_frame;
      zero = ref_synd_zero(f, synd);
      zero_answers++;
      if (!f.early_stop) begin
        if (f.zero_marks.size() == 0)
          fail($sformatf("frame %0d zero test before an iteration end", f.index));
        else zero = f.zero_marks.pop_front();
      end
      if (f.early_stop && !(f.abort && abort_sent)) begin
        for (int r = 0; r < f.code.mb; r++) begin
          for (int t = 0; t < f.code.z; t++) begin
            if (dut_synd[t%LANES][r*(64/LANES)+t/LANES] != synd[r*f.code.z+t]) begin
              fail($sformatf(
                   "frame %0d syndrome of check %0d is %0d, expected %0d",
                   f.index,
                   r * f.code.z + t,
                   dut_synd[t%LANES][r*(64/LANES)+t/LANES],
                   synd[r*f.code.z+t]
                   ));
            end
          end
        end
      end
      if (!(f.abort && abort_sent) && zero_all != zero)
        fail($sformatf("frame %0d zero test answer", f.index));
      checks++;
    end
  end

  // Hazard mask of a ready candidate
  localparam int unsigned NODES = CFG.n_max / LANES;

  task automatic check_need_mask();
    port_addr_t              addr;
    logic        [NODES-1:0] expected;
    int unsigned             node;

    for (int unsigned b = 0; b < LANES; b++) begin
      expected = '0;
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        if (p < dut.u_sched.u_issue.need_dc) begin
          addr = dut.u_sched.u_issue.need_addr[p];
          node = (addr.wrap <= b) ? addr.node_upper : addr.node_lower;
          node = node % (2 ** $clog2(NODES));
          if (node < NODES) expected[node] = 1'b1;
        end
      end
      if (dut.u_sched.u_hazard.need[b] !== expected)
        fail($sformatf(
             "bank %0d hazard mask %h, held placement gives %h",
             b,
             dut.u_sched.u_hazard.need[b],
             expected
             ));
    end
  endtask

  // Cycles in which a ready candidate waits on a pending node
  always @(posedge clk) begin
    if (rst_n && dut.u_sched.u_issue.cand_stage == 2'd3 && dut.u_sched.u_issue.conflict &&
        dut.u_sched.u_issue.run && !dut.u_sched.u_issue.stop && !dut.u_sched.u_issue.all_issued) begin
      hazard_stalls++;
    end
    if (rst_n && cnp_out_valid && !cnp_out_ready) held_cycles++;
    if (rst_n && dut.u_sched.rec_valid && !dut.u_sched.rec_ready) record_waits++;
    if (rst_n && dut.u_sched.u_issue.cand_stage == 2'd3) check_need_mask();
    // Without early stop the zero test holds no write
    if (rst_n && cnp_out_valid && out_busy && !frames[out_check.frame].early_stop) begin
      free_cycles++;
      if (!cnp_out_ready)
        fail($sformatf("frame %0d without early stop: write held", out_check.frame));
    end
  end

  // ==========================================================================
  // DMA write client and results
  // ==========================================================================
  int     out_index;
  int     results;
  int     word_index;
  frame_c out_frame;
  bit     rsp_due;

  function automatic frame_c next_output_frame();
    while (out_index < FRAMES && frames[out_index].abort) out_index++;
    return (out_index < FRAMES) ? frames[out_index] : null;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_cmd_ready   <= 1'b0;
      dma_wdata_ready <= 1'b0;
      dma_wrsp_valid  <= 1'b0;
      rsp_due = 1'b0;
    end else begin
      dma_cmd_ready   <= 1'($urandom_range(0, 3) == 0);
      dma_wdata_ready <= 1'($urandom_range(0, 2) != 0);
      if (dma_cmd_valid && dma_cmd_ready) begin
        out_frame  = next_output_frame();
        word_index = 0;
        if (out_frame == null) begin
          fail("decision write for no frame");
        end else if (dma_cmd.addr != out_frame.dec_addr || dma_cmd.beats != out_frame.code.n() / 16) begin
          fail($sformatf("frame %0d decision command", out_frame.index));
        end
      end
      if (dma_wdata_valid && dma_wdata_ready && out_frame != null) begin
        for (int i = 0; i < 16; i++) begin
          int n;
          n = word_index * 16 + i;
          if (dma_wdata.data[i*8+:8] != out_frame.ref_dec[n]) begin
            fail($sformatf(
                 "frame %0d decision %0d is %0d, expected %0d",
                 out_frame.index,
                 n,
                 dma_wdata.data[i*8+:8],
                 out_frame.ref_dec[n]
                 ));
          end
        end
        checks++;
        if (dma_wdata.last != (word_index == out_frame.code.n() / 16 - 1))
          fail("decision last flag");
        word_index++;
        if (dma_wdata.last) rsp_due = 1'b1;
      end
      if (dma_wrsp_valid && dma_wrsp_ready) begin
        dma_wrsp_valid <= 1'b0;
        out_index++;
      end else if (rsp_due && $urandom_range(0, 3) == 0) begin
        rsp_due = 1'b0;
        dma_wrsp_valid <= 1'b1;
        dma_wrsp.err   <= out_frame.write_err;
      end
    end
  end

  function automatic bit crc_matches(frame_c f);
    int        m;
    int        kbytes;
    bit        bits   [$];
    bit [ 7:0] bytes  [$];
    bit [31:0] rx;
    m      = field_m(f.code.field);
    kbytes = f.code.k() * m / 8;
    for (int n = 0; n < f.code.k(); n++) begin
      for (int b = 0; b < m; b++) bits.push_back(1'((f.ref_dec[n] >> b) & 1));
    end
    to_bytes(bits, kbytes, bytes);
    rx = {bytes[kbytes-1], bytes[kbytes-2], bytes[kbytes-3], bytes[kbytes-4]};
    return crc32(bytes, kbytes - 4) == rx;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      result_ready <= 1'b0;
    end else begin
      result_ready <= (cycles >= result_hold) && 1'($urandom_range(0, 1));
      if (result_valid && result_ready) begin
        frame_c  f;
        status_e status;
        bit      crc_ok;
        f = frames[results];
        results++;
        crc_ok = f.crc_check && crc_matches(f);
        if (f.abort) status = ST_ABORTED;
        else if (f.write_err) status = ST_BUS_ERR;
        else if (!f.zero_at_end) status = ST_DECODE_FAIL;
        else if (f.crc_check && !crc_ok) status = ST_CRC_FAIL;
        else status = ST_OK;
        if (result.seq != SEQ_W'(f.index) || result.status != status ||
            (!f.abort && (result.iters != f.stop_iter || result.crc_ok != crc_ok))) begin
          fail($sformatf(
               "frame %0d result seq %0d status %0d iterations %0d crc %0d, expected %0d %0d %0d %0d",
               f.index,
               result.seq,
               result.status,
               result.iters,
               result.crc_ok,
               f.index,
               status,
               f.stop_iter,
               crc_ok
               ));
        end
        if (f.crc_check && f.index == 2 && !crc_ok) fail("frame 2 should carry a matching CRC");
        if (f.abort_sweep && result.iters != 0) begin
          fail($sformatf(
               "frame %0d stopped in the sweep after %0d iterations", f.index, result.iters));
        end
        $display(
            "frame %0d: code %0dx%0d Z %0d GF(%0d) nm %0d, status %0d after %0d iterations at cycle %0d",
            f.index, f.code.mb, f.code.nb, f.code.z, 1 << field_m(f.code.field), f.nm,
            result.status, result.iters, cycles);
        checks++;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    errors        = 0;
    checks        = 0;
    cycles        = 0;
    results       = 0;
    out_index     = 0;
    started       = 0;
    hazard_stalls = 0;
    held_cycles   = 0;
    record_waits  = 0;
    result_hold   = 0;
    free_cycles   = 0;
    in_port       = 0;
    in_beat       = 0;
    checks_held   = 0;
    abort_valid   = 1'b0;
    abort_seq     = '0;
    dec_frame     = null;
    foreach (ref_edge_frame[n, x]) ref_edge_frame[n][x] = -1;

    // Frame kinds: 0 early stop with the next iteration in flight, 1 random,
    // 2 CRC at the limit, 3 abort, 4 same code after the abort, 5 two beats
    // with a write error, 6 every node in consecutive layers, 7 no early stop
    // with the next iteration in flight, 8 abort during the code table sweep
    for (int i = 0; i < FRAMES; i++) begin
      frames[i] = make_frame(i, i, (i > 0) ? frames[i-1].code : null);
    end

    // A falling edge after time zero resets every flop of a random start
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    wait (results == FRAMES);
    repeat (20) @(posedge clk);

    if (dut.u_sched.u_hazard.empty !== 1'b1) fail("pending bits left after the last frame");
    if (hazard_stalls == 0) fail("no hazard stall was exercised");
    if (held_cycles == 0) fail("no write was held for a zero test");
    if (record_waits == 0) fail("no frame record waited for the output stage");
    if (free_cycles == 0) fail("no write of a frame without early stop");
    if (checks < 300) fail($sformatf("only %0d checks made", checks));
    if (errors == 0) begin
      $display("PASS sched (%0d checks, %0d hazard stall cycles, %0d held cycles, %0d cycles)",
               checks, hazard_stalls, held_cycles, cycles);
      $finish;
    end else begin
      $display("FAIL sched: %0d errors", errors);
      $fatal(1, "sched failed");
    end
  end

endmodule
/* verilator lint_on MULTIDRIVENPROC */
/* verilator lint_on UNDRIVEN */
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
