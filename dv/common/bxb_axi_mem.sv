// ============================================================================
// bxb_axi_mem.sv : AXI4 slave memory model for testbenches
// ============================================================================

module bxb_axi_mem #(
    parameter  int unsigned ID_W          = 4,
    parameter  int unsigned ADDR_W        = 64,
    parameter  int unsigned DATA_W        = 128,
    parameter  int unsigned SEED          = 1,
    parameter  int unsigned RD_ACCEPT_MAX = 64,
    parameter  int unsigned WR_ACCEPT_MAX = 64,
    localparam int unsigned STRB_W        = DATA_W / 8,
    localparam int unsigned IDS           = 2 ** ID_W
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [  ID_W-1:0] s_axi_awid,
    input  logic [ADDR_W-1:0] s_axi_awaddr,
    input  logic [       7:0] s_axi_awlen,
    input  logic [       2:0] s_axi_awsize,
    input  logic [       1:0] s_axi_awburst,
    input  logic              s_axi_awvalid,
    output logic              s_axi_awready,
    input  logic [DATA_W-1:0] s_axi_wdata,
    input  logic [STRB_W-1:0] s_axi_wstrb,
    input  logic              s_axi_wlast,
    input  logic              s_axi_wvalid,
    output logic              s_axi_wready,
    output logic [  ID_W-1:0] s_axi_bid,
    output logic [       1:0] s_axi_bresp,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready,
    input  logic [  ID_W-1:0] s_axi_arid,
    input  logic [ADDR_W-1:0] s_axi_araddr,
    input  logic [       7:0] s_axi_arlen,
    input  logic [       2:0] s_axi_arsize,
    input  logic [       1:0] s_axi_arburst,
    input  logic              s_axi_arvalid,
    output logic              s_axi_arready,
    output logic [  ID_W-1:0] s_axi_rid,
    output logic [DATA_W-1:0] s_axi_rdata,
    output logic [       1:0] s_axi_rresp,
    output logic              s_axi_rlast,
    output logic              s_axi_rvalid,
    input  logic              s_axi_rready
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned BEAT_LSB = $clog2(BEAT_BYTES);
  localparam logic [ADDR_W-1:0] BEAT_MASK = ADDR_W'(BEAT_BYTES - 1);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;

  typedef struct {
    logic [ID_W-1:0] id;
    addr_t           addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned ready_at;
  } burst_t;

  // One entry per AR or AW accepted, or per B or R beat sent
  typedef struct {
    addr_t           addr;
    int unsigned     len;
    logic [1:0]      resp;
    longint unsigned cycle;
  } log_t;

  // ==========================================================================
  // Settings, written by the testbench
  // ==========================================================================
  int unsigned                         ar_ready_pct = 100;
  int unsigned                         aw_ready_pct = 100;
  int unsigned                         w_ready_pct = 100;
  int unsigned                         r_valid_pct = 100;
  int unsigned                         b_valid_pct = 100;
  int unsigned                         rd_latency_min = 0;
  int unsigned                         rd_latency_max = 0;
  int unsigned                         wr_latency_min = 0;
  int unsigned                         wr_latency_max = 0;
  int unsigned                         rd_err_pct = 0;
  int unsigned                         wr_err_pct = 0;
  bit                                  interleave = 1'b0;
  bit                                  keep_logs = 1'b1;

  // ==========================================================================
  // Statistics and logs, read by the testbench
  // ==========================================================================
  longint unsigned                     cycle;
  int unsigned                         rd_outstanding;
  int unsigned                         rd_outstanding_max;
  int unsigned                         rd_outstanding_id  [   IDS];
  int unsigned                         wr_outstanding_id  [   IDS];
  int unsigned                         interleaves;
  int unsigned                         protocol_errors;
  log_t                                ar_log             [   IDS] [$];
  log_t                                aw_log             [   IDS] [$];
  log_t                                r_log              [   IDS] [$];
  log_t                                b_log              [   IDS] [$];

  // Storage and pending traffic
  data_t                               store              [addr_t];
  burst_t                              rd_queue           [     $];
  burst_t                              wr_queue           [     $];
  burst_t                              b_queue            [     $];
  logic            [              1:0] b_resp_queue       [     $];
  data_t                               w_data_buf         [     $];
  logic            [       STRB_W-1:0] w_strb_buf         [     $];
  addr_t                               err_lo             [     $];
  addr_t                               err_hi             [     $];
  logic            [              1:0] err_resp           [     $];
  int                                  r_current;
  int                                  r_previous;
  int                                  b_current;
  logic            [             31:0] rng;

  // Previous-cycle request channels for the stability checks
  logic                                ar_wait_q;
  logic                                aw_wait_q;
  logic                                w_wait_q;
  logic            [ID_W+ADDR_W+8-1:0] ar_payload_q;
  logic            [ID_W+ADDR_W+8-1:0] aw_payload_q;
  logic            [  DATA_W+STRB_W:0] w_payload_q;

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  // A private xorshift generator keeps runs identical across simulators.
  function automatic logic [31:0] next_random();
    logic [31:0] value;
    value = rng;
    value ^= value << 13;
    value ^= value >> 17;
    value ^= value << 5;
    rng = value;
    return value;
  endfunction

  function automatic bit chance(int unsigned pct);
    return (next_random() % 100) < pct;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    if (high <= low) begin
      return low;
    end
    return low + (next_random() % (high - low + 1));
  endfunction

  function automatic void set_seed(int unsigned seed);
    rng = 32'h9E37_79B9 ^ (seed * 32'h0101_0101);
    if (rng == 0) begin
      rng = 32'h1;
    end
  endfunction

  initial begin
    set_seed(SEED);
  end

  // ==========================================================================
  // Memory access for the testbench
  // ==========================================================================
  function automatic addr_t beat_addr(addr_t addr);
    return addr & ~BEAT_MASK;
  endfunction

  // Unwritten beats read as a pattern of their address
  function automatic data_t pattern(addr_t addr);
    data_t        word;
    logic  [31:0] mix;
    mix = addr[31:0] ^ addr[63:32] ^ 32'h5A5A_0F0F;
    for (int unsigned part = 0; part < DATA_W / 32; part++) begin
      mix = mix * 32'h0019_660D + 32'h3C6E_F35F;
      word[part*32+:32] = mix ^ (mix >> 15);
    end
    return word;
  endfunction

  function automatic data_t peek(addr_t addr);
    addr_t key;
    key = beat_addr(addr);
    if (store.exists(key)) begin
      return store[key];
    end
    return pattern(key);
  endfunction

  function automatic void poke(addr_t addr, data_t data);
    store[beat_addr(addr)] = data;
  endfunction

  function automatic void add_error_region(addr_t low, addr_t high, logic [1:0] resp);
    err_lo.push_back(low);
    err_hi.push_back(high);
    err_resp.push_back(resp);
  endfunction

  function automatic void clear_error_regions();
    err_lo.delete();
    err_hi.delete();
    err_resp.delete();
  endfunction

  function automatic void clear_logs();
    for (int unsigned id = 0; id < IDS; id++) begin
      ar_log[id].delete();
      aw_log[id].delete();
      r_log[id].delete();
      b_log[id].delete();
    end
  endfunction

  function automatic void drop_logs(logic [ID_W-1:0] id);
    ar_log[id].delete();
    aw_log[id].delete();
    r_log[id].delete();
    b_log[id].delete();
  endfunction

  // Log access, oldest entry first
  function automatic int unsigned ar_size(logic [ID_W-1:0] id);
    return ar_log[id].size();
  endfunction

  function automatic int unsigned aw_size(logic [ID_W-1:0] id);
    return aw_log[id].size();
  endfunction

  function automatic int unsigned r_size(logic [ID_W-1:0] id);
    return r_log[id].size();
  endfunction

  function automatic int unsigned b_size(logic [ID_W-1:0] id);
    return b_log[id].size();
  endfunction

  function automatic void split_entry(log_t entry, output addr_t addr, output int unsigned len,
                                      output logic [1:0] resp, output longint unsigned when);
    addr = entry.addr;
    len  = entry.len;
    resp = entry.resp;
    when = entry.cycle;
  endfunction

  function automatic void pop_ar(logic [ID_W-1:0] id, output addr_t addr, output int unsigned len,
                                 output logic [1:0] resp, output longint unsigned when);
    split_entry(ar_log[id].pop_front(), addr, len, resp, when);
  endfunction

  function automatic void pop_aw(logic [ID_W-1:0] id, output addr_t addr, output int unsigned len,
                                 output logic [1:0] resp, output longint unsigned when);
    split_entry(aw_log[id].pop_front(), addr, len, resp, when);
  endfunction

  function automatic void pop_r(logic [ID_W-1:0] id, output addr_t addr, output int unsigned len,
                                output logic [1:0] resp, output longint unsigned when);
    split_entry(r_log[id].pop_front(), addr, len, resp, when);
  endfunction

  function automatic void pop_b(logic [ID_W-1:0] id, output addr_t addr, output int unsigned len,
                                output logic [1:0] resp, output longint unsigned when);
    split_entry(b_log[id].pop_front(), addr, len, resp, when);
  endfunction

  function automatic logic [1:0] region_resp(addr_t addr);
    for (int index = 0; index < err_lo.size(); index++) begin
      if (addr >= err_lo[index] && addr < err_hi[index]) begin
        return err_resp[index];
      end
    end
    return RESP_OKAY;
  endfunction

  function automatic logic [1:0] random_error(int unsigned pct);
    if (pct != 0 && chance(pct)) begin
      return chance(50) ? RESP_SLVERR : RESP_DECERR;
    end
    return RESP_OKAY;
  endfunction

  // ==========================================================================
  // Protocol checks on the master
  // ==========================================================================
  function automatic void protocol_error(string what);
    protocol_errors++;
    $error("bxb_axi_mem: %s", what);
  endfunction

  function automatic void check_burst(string channel, addr_t addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    addr_t last;
    last = addr + ((addr_t'(len) + 1) << BEAT_LSB) - 1;
    // Only the page number of the last byte matters
    if (size != 3'(BEAT_LSB)) begin
      protocol_error($sformatf("%s size %0d", channel, size));
    end
    if (burst != 2'b01) begin
      protocol_error($sformatf("%s burst type %0d", channel, burst));
    end
    if (len > 8'd15) begin
      protocol_error($sformatf("%s of %0d beats", channel, len + 1));
    end
    if (addr[BEAT_LSB-1:0] != '0) begin
      protocol_error($sformatf("%s address %h not aligned", channel, addr));
    end
    if ((addr ^ last) >> 12 != '0) begin
      protocol_error($sformatf("%s at %h crosses 4 KB", channel, addr));
    end
  endfunction

  // Oldest ready burst of each ID, then one of them
  function automatic int choose(ref burst_t queue[$], input int previous, input bit mix);
    int heads[  $];
    bit seen [IDS];
    for (int unsigned id = 0; id < IDS; id++) begin
      seen[id] = 1'b0;
    end
    for (int index = 0; index < queue.size(); index++) begin
      if (!seen[queue[index].id]) begin
        seen[queue[index].id] = 1'b1;
        if (queue[index].ready_at <= cycle) begin
          heads.push_back(index);
        end
      end
    end
    if (heads.size() == 0) begin
      return -1;
    end
    if (!mix && previous >= 0) begin
      foreach (heads[slot]) begin
        if (heads[slot] == previous) begin
          return previous;
        end
      end
    end
    return heads[pick(0, heads.size()-1)];
  endfunction

  // ==========================================================================
  // Slave
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n && (s_axi_arvalid !== 1'b0 || s_axi_awvalid !== 1'b0 || s_axi_wvalid !== 1'b0)) begin
      protocol_error("request valid during reset");
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_queue.delete();
      wr_queue.delete();
      b_queue.delete();
      b_resp_queue.delete();
      w_data_buf.delete();
      w_strb_buf.delete();
      rd_outstanding = 0;
      for (int unsigned id = 0; id < IDS; id++) begin
        rd_outstanding_id[id] = 0;
        wr_outstanding_id[id] = 0;
      end
      r_current  = -1;
      r_previous = -1;
      b_current  = -1;
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
      w_wait_q <= 1'b0;
      s_axi_arready <= 1'b0;
      s_axi_awready <= 1'b0;
      s_axi_wready <= 1'b0;
      s_axi_rvalid <= 1'b0;
      s_axi_bvalid <= 1'b0;
    end else begin
      cycle++;

      // Stability of stalled requests
      if (ar_wait_q && (s_axi_arvalid !== 1'b1 ||
                        {s_axi_arid, s_axi_araddr, s_axi_arlen} !== ar_payload_q)) begin
        protocol_error("AR changed while stalled");
      end
      if (aw_wait_q && (s_axi_awvalid !== 1'b1 ||
                        {s_axi_awid, s_axi_awaddr, s_axi_awlen} !== aw_payload_q)) begin
        protocol_error("AW changed while stalled");
      end
      if (w_wait_q && (s_axi_wvalid !== 1'b1 ||
                       {s_axi_wdata, s_axi_wstrb, s_axi_wlast} !== w_payload_q)) begin
        protocol_error("W changed while stalled");
      end
      ar_wait_q    <= s_axi_arvalid && !s_axi_arready;
      aw_wait_q    <= s_axi_awvalid && !s_axi_awready;
      w_wait_q     <= s_axi_wvalid && !s_axi_wready;
      ar_payload_q <= {s_axi_arid, s_axi_araddr, s_axi_arlen};
      aw_payload_q <= {s_axi_awid, s_axi_awaddr, s_axi_awlen};
      w_payload_q  <= {s_axi_wdata, s_axi_wstrb, s_axi_wlast};

      // Read address
      if (s_axi_arvalid && s_axi_arready) begin
        burst_t burst;
        log_t   entry;
        check_burst("AR", s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst);
        burst.id       = s_axi_arid;
        burst.addr     = s_axi_araddr;
        burst.len      = int'(s_axi_arlen);
        burst.beat     = 0;
        burst.ready_at = cycle + 64'(pick(rd_latency_min, rd_latency_max));
        rd_queue.push_back(burst);
        entry.addr  = s_axi_araddr;
        entry.len   = int'(s_axi_arlen);
        entry.resp  = RESP_OKAY;
        entry.cycle = cycle;
        if (keep_logs) begin
          ar_log[s_axi_arid].push_back(entry);
        end
        rd_outstanding++;
        rd_outstanding_id[s_axi_arid]++;
        if (rd_outstanding > rd_outstanding_max) begin
          rd_outstanding_max = rd_outstanding;
        end
      end

      // Write address
      if (s_axi_awvalid && s_axi_awready) begin
        burst_t burst;
        log_t   entry;
        check_burst("AW", s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst);
        burst.id       = s_axi_awid;
        burst.addr     = s_axi_awaddr;
        burst.len      = int'(s_axi_awlen);
        burst.beat     = 0;
        burst.ready_at = 0;
        wr_queue.push_back(burst);
        entry.addr  = s_axi_awaddr;
        entry.len   = int'(s_axi_awlen);
        entry.resp  = RESP_OKAY;
        entry.cycle = cycle;
        if (keep_logs) begin
          aw_log[s_axi_awid].push_back(entry);
        end
        wr_outstanding_id[s_axi_awid]++;
      end

      // Write data, held until the burst is complete
      if (s_axi_wvalid && s_axi_wready) begin
        if (wr_queue.size() == 0) begin
          protocol_error("W beat with no write address");
        end else begin
          if (s_axi_wlast !== (wr_queue[0].beat == wr_queue[0].len)) begin
            protocol_error(
                $sformatf(
                "WLAST %b at beat %0d of %0d", s_axi_wlast, wr_queue[0].beat, wr_queue[0].len + 1));
          end
          w_data_buf.push_back(s_axi_wdata);
          w_strb_buf.push_back(s_axi_wstrb);
          if (wr_queue[0].beat == wr_queue[0].len) begin
            burst_t       burst;
            logic   [1:0] resp;
            burst = wr_queue.pop_front();
            resp  = RESP_OKAY;
            for (int unsigned beat = 0; beat <= burst.len; beat++) begin
              logic [1:0] region;
              region = region_resp(burst.addr + (addr_t'(beat) << BEAT_LSB));
              if (region != RESP_OKAY) begin
                resp = region;
              end
            end
            if (resp == RESP_OKAY) begin
              resp = random_error(wr_err_pct);
            end
            if (resp == RESP_OKAY) begin
              for (int unsigned beat = 0; beat <= burst.len; beat++) begin
                addr_t where;
                data_t word;
                where = burst.addr + (addr_t'(beat) << BEAT_LSB);
                word  = peek(where);
                for (int unsigned lane = 0; lane < STRB_W; lane++) begin
                  if (w_strb_buf[beat][lane]) begin
                    word[lane*8+:8] = w_data_buf[beat][lane*8+:8];
                  end
                end
                poke(where, word);
              end
            end
            w_data_buf.delete();
            w_strb_buf.delete();
            burst.ready_at = cycle + 64'(pick(wr_latency_min, wr_latency_max));
            b_queue.push_back(burst);
            b_resp_queue.push_back(resp);
          end else begin
            wr_queue[0].beat++;
          end
        end
      end

      // Read data accepted
      if (s_axi_rvalid && s_axi_rready) begin
        log_t entry;
        entry.addr  = rd_queue[r_current].addr + (addr_t'(rd_queue[r_current].beat) << BEAT_LSB);
        entry.len   = rd_queue[r_current].len;
        entry.resp  = s_axi_rresp;
        entry.cycle = cycle;
        if (keep_logs) begin
          r_log[rd_queue[r_current].id].push_back(entry);
        end
        if (rd_queue[r_current].beat == rd_queue[r_current].len) begin
          rd_outstanding--;
          rd_outstanding_id[rd_queue[r_current].id]--;
          rd_queue.delete(r_current);
          r_previous = -1;
        end else begin
          rd_queue[r_current].beat++;
          r_previous = r_current;
        end
        r_current = -1;
      end

      // Write response accepted
      if (s_axi_bvalid && s_axi_bready) begin
        log_t entry;
        entry.addr  = b_queue[b_current].addr;
        entry.len   = b_queue[b_current].len;
        entry.resp  = s_axi_bresp;
        entry.cycle = cycle;
        if (keep_logs) begin
          b_log[b_queue[b_current].id].push_back(entry);
        end
        wr_outstanding_id[b_queue[b_current].id]--;
        b_queue.delete(b_current);
        b_resp_queue.delete(b_current);
        b_current = -1;
      end

      // Next read beat
      if (r_current < 0) begin
        s_axi_rvalid <= 1'b0;
        if (chance(r_valid_pct)) begin
          r_current = choose(rd_queue, r_previous, interleave);
        end
        if (r_current >= 0) begin
          addr_t       where;
          logic  [1:0] resp;
          if (r_previous >= 0 && r_current != r_previous) begin
            interleaves++;
          end
          where = rd_queue[r_current].addr + (addr_t'(rd_queue[r_current].beat) << BEAT_LSB);
          resp  = region_resp(where);
          if (resp == RESP_OKAY) begin
            resp = random_error(rd_err_pct);
          end
          s_axi_rvalid <= 1'b1;
          s_axi_rid    <= rd_queue[r_current].id;
          s_axi_rdata  <= (resp == RESP_OKAY) ? peek(where) : '0;
          s_axi_rresp  <= resp;
          s_axi_rlast  <= (rd_queue[r_current].beat == rd_queue[r_current].len);
        end
      end

      // Next write response
      if (b_current < 0) begin
        s_axi_bvalid <= 1'b0;
        if (chance(b_valid_pct)) begin
          b_current = choose(b_queue, -1, 1'b1);
        end
        if (b_current >= 0) begin
          s_axi_bvalid <= 1'b1;
          s_axi_bid    <= b_queue[b_current].id;
          s_axi_bresp  <= b_resp_queue[b_current];
        end
      end

      // Ready for the next cycle
      s_axi_arready <= (rd_queue.size() < RD_ACCEPT_MAX) && chance(ar_ready_pct);
      s_axi_awready <= (wr_queue.size() < WR_ACCEPT_MAX) && chance(aw_ready_pct);
      s_axi_wready  <= (wr_queue.size() != 0) && chance(w_ready_pct);
    end
  end

endmodule
