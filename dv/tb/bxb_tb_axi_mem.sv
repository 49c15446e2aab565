// ============================================================================
// bxb_tb_axi_mem.sv : AXI4 slave memory with latency and faults
// ============================================================================

module bxb_tb_axi_mem
  import bxb_tb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  3:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         awvalid,
    output logic         awready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  3:0] arid,
    input  logic [ 63:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic         arvalid,
    output logic         arready,
    output logic [  3:0] rid,
    output logic [127:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);

  localparam int unsigned OUTSTANDING_MAX = 24;
  localparam int unsigned WBUF_MAX = 48;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    longint unsigned address;
    int unsigned     beats;
    int unsigned     beat;
    int unsigned     number;
    int unsigned     id;
    bit              error;
    longint unsigned due;
    bxb_tb_region    region;
  } burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } wbeat_t;

  typedef struct {
    int unsigned     id;
    bit              error;
    longint unsigned due;
    bxb_tb_region    region;
  } bresp_t;

  burst_t          reads           [$];
  burst_t          writes          [$];
  wbeat_t          wbuf            [$];
  bresp_t          bq              [$];
  int              r_current;
  int              pick_bresp_sent;
  bit              r_accepted;
  bit              b_accepted;
  longint unsigned now;

  // ==========================================================================
  // Address checks
  // ==========================================================================
  function automatic bit address_ok(string channel, longint unsigned address, int unsigned len,
                                    logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                    logic [2:0] prot);
    bit ok = 1;
    if (address[3:0] != 0) begin
      tb_memory.fail($sformatf("%s address %h not 16-byte aligned", channel, address));
      ok = 0;
    end
    if (len > 15) begin
      tb_memory.fail($sformatf("%s len %0d above 15", channel, len));
      ok = 0;
    end
    if ((address & 64'hfff) + 64'(len) * 64'd16 + 64'd16 > 64'h1000) begin
      tb_memory.fail($sformatf("%s burst at %h of %0d beats crosses 4 KB", channel, address, len + 1
                     ));
      ok = 0;
    end
    if (size != 3'd4 || burst != 2'd1 || cache != 4'b0011 || prot != 3'b000) begin
      tb_memory.fail($sformatf(
                     "%s size %0d burst %0d cache %b prot %b", channel, size, burst, cache, prot));
    end
    return ok;
  endfunction

  function automatic bxb_tb_region region_of(string channel, longint unsigned address,
                                             int unsigned beats, bit write);
    bxb_tb_region region = tb_memory.find(address);
    if (region == null || !region.contains(address + 64'(beats * 16 - 1))) begin
      tb_memory.fail($sformatf(
                     "%s burst at %h of %0d beats outside every buffer", channel, address, beats));
      return null;
    end
    if (write && !region.writable) begin
      tb_memory.fail($sformatf("write burst at %h into read-only buffer %s", address, region.name));
    end
    if (!write && !region.readable) begin
      tb_memory.fail($sformatf("read burst at %h from write-only buffer %s", address, region.name));
    end
    return region;
  endfunction

  // ==========================================================================
  // Channel process
  // ==========================================================================
  task automatic clear_outputs();
    awready = 1'b0;
    wready  = 1'b0;
    arready = 1'b0;
    bvalid  = 1'b0;
    rvalid  = 1'b0;
    bid     = '0;
    bresp   = '0;
    rid     = '0;
    rdata   = '0;
    rresp   = '0;
    rlast   = 1'b0;
  endtask

  // Bus events are stamped on the environment's cycle count, the same one
  // that stamps frame starts
  function automatic longint unsigned tb_cycle();
    return (tb_env != null) ? tb_env.cycle : now;
  endfunction

  task automatic accept_read();
    burst_t burst;
    bit     ok;
    ok            = address_ok("AR", araddr, 32'(arlen), arsize, arburst, arcache, arprot);
    burst.address = araddr;
    burst.beats   = 32'(arlen) + 1;
    burst.beat    = 0;
    burst.id      = 32'(arid);
    burst.due     = now + 64'(tb_memory.rng.range(tb_memory.latency_min, tb_memory.latency_max));
    burst.region  = region_of("AR", araddr, burst.beats, 0);
    burst.error   = !ok;
    if (burst.region != null) begin
      if (burst.region.reads_issued == 0) burst.region.first_read_cycle = tb_cycle();
      burst.region.read_cycles.push_back(tb_cycle());
      burst.number = burst.region.reads_issued;
      burst.region.reads_issued++;
      if (burst.region.read_errors > 0) begin
        burst.region.read_errors--;
        burst.region.read_errors_given++;
        burst.error = 1;
      end
      if (burst.region.kind == KIND_DESC && (araddr & 64'h3f) == 0) begin
        tb_memory.desc_reads.push_back(araddr);
        tb_memory.desc_read_address.push_back(araddr);
        tb_memory.desc_read_time.push_back($time);
      end
    end
    reads.push_back(burst);
  endtask

  task automatic accept_write_address();
    burst_t burst;
    bit     ok;
    ok            = address_ok("AW", awaddr, 32'(awlen), awsize, awburst, awcache, awprot);
    burst.address = awaddr;
    burst.beats   = 32'(awlen) + 1;
    burst.beat    = 0;
    burst.id      = 32'(awid);
    burst.region  = region_of("AW", awaddr, burst.beats, 1);
    burst.error   = !ok;
    check_write_client(burst);
    if (burst.region != null) begin
      if (burst.region.writes_issued == 0) burst.region.first_write_cycle = tb_cycle();
      burst.region.write_cycles.push_back(tb_cycle());
      burst.region.writes_issued++;
      if (burst.region.write_errors > 0) begin
        burst.region.write_errors--;
        burst.region.write_errors_given++;
        burst.error = 1;
      end
    end
    writes.push_back(burst);
  endtask

  // The symbol output is written by its own client, as one stream in symbol
  // order with at most SYM_BURSTS_MAX bursts in flight. Completion record
  // addresses keep the cycle of their last AW for the ordering check.
  function automatic void check_write_client(burst_t burst);
    bit sym_region = burst.region != null && burst.region.kind == KIND_SYM;
    tb_memory.writes_open[burst.id]++;
    if (sym_region != (burst.id == SYM_AXI_ID)) begin
      tb_memory.fail($sformatf(
                     "AW ID %0d at %h into %s",
                     burst.id,
                     burst.address,
                     (burst.region != null) ? burst.region.name : "no buffer"
                     ));
    end
    if (burst.id == SYM_AXI_ID) begin
      if (tb_memory.writes_open[burst.id] > tb_memory.sym_open_max)
        tb_memory.sym_open_max = tb_memory.writes_open[burst.id];
      if (tb_memory.writes_open[burst.id] > SYM_BURSTS_MAX) begin
        tb_memory.fail($sformatf(
                       "%0d symbol output bursts in flight", tb_memory.writes_open[burst.id]));
      end
    end
    if (sym_region) begin
      if (burst.address != burst.region.next_write) begin
        tb_memory.fail($sformatf(
                       "%s burst at %h, the stream is at %h",
                       burst.region.name,
                       burst.address,
                       burst.region.next_write
                       ));
      end
      burst.region.next_write = burst.address + 64'(burst.beats * 16);
    end
    if (burst.region != null && burst.region.kind == KIND_CPL) begin
      tb_memory.cpl_aw_cycle[burst.address] = tb_cycle();
    end
  endfunction

  // Write beats pair with bursts in address order; the data lands in memory
  // with the last beat, before the response is sent.
  task automatic drain_write_beats();
    while (writes.size() > 0 && wbuf.size() > 0) begin
      wbeat_t beat = wbuf.pop_front();
      bit     last_expected = (writes[0].beat == writes[0].beats - 1);
      if (beat.last !== last_expected) begin
        tb_memory.fail($sformatf(
                       "WLAST %b on beat %0d of a %0d-beat burst at %h",
                       beat.last,
                       writes[0].beat,
                       writes[0].beats,
                       writes[0].address
                       ));
      end
      if (writes[0].region != null && writes[0].region.kind == KIND_SYM && beat.strb !== '1) begin
        tb_memory.fail($sformatf("%s beat with strobes %h", writes[0].region.name, beat.strb));
      end
      if (!writes[0].error && writes[0].region != null) begin
        for (int i = 0; i < 16; i++) begin
          longint unsigned address = writes[0].address + 64'(writes[0].beat * 16 + i);
          if (beat.strb[i]) begin
            if (address >= writes[0].region.base + 64'(writes[0].region.length)) begin
              tb_memory.fail(
                  $sformatf("strobe set past the end of %s at %h", writes[0].region.name, address));
            end
            tb_memory.write_byte(address, beat.data[8*i+:8]);
          end
        end
      end
      writes[0].beat++;
      if (writes[0].beat == writes[0].beats) begin
        bresp_t response;
        response.id     = writes[0].id;
        response.error  = writes[0].error;
        response.region = writes[0].region;
        response.due    = now + 64'(tb_memory.rng.range(1, tb_memory.response_max));
        bq.push_back(response);
        void'(writes.pop_front());
      end
    end
  endtask

  // Oldest ready burst of each ID is eligible; IDs interleave at random
  function automatic int pick_read();
    int candidates[$];
    bit seen[16];
    foreach (seen[i]) seen[i] = 0;
    foreach (reads[i]) begin
      if (!seen[reads[i].id]) begin
        seen[reads[i].id] = 1;
        if (reads[i].due <= now && !(reads[i].region != null && reads[i].region.hold_reads &&
                                     reads[i].number >= reads[i].region.hold_from)) begin
          candidates.push_back(i);
        end
      end
    end
    if (candidates.size() == 0) return -1;
    if (r_current >= 0) begin
      foreach (candidates[i]) begin
        if (candidates[i] == r_current && !tb_memory.rng.chance(tb_memory.interleave_pct)) begin
          return r_current;
        end
      end
    end
    return candidates[tb_memory.rng.range(0, candidates.size()-1)];
  endfunction

  // A held response keeps the later responses of its ID waiting too, so the
  // order within an ID is kept
  function automatic int pick_bresp();
    bit seen[16];
    foreach (seen[i]) seen[i] = 0;
    foreach (bq[i]) begin
      if (!seen[bq[i].id]) begin
        seen[bq[i].id] = 1;
        if (bq[i].due <= now && !(bq[i].region != null && bq[i].region.hold_writes)) return i;
      end
    end
    return -1;
  endfunction

  task automatic drive_read(int index);
    burst_t          burst = reads[index];
    longint unsigned address = burst.address + 64'(burst.beat * 16);
    r_current = index;
    rvalid    = 1'b1;
    rid       = 4'(burst.id);
    rlast     = (burst.beat == burst.beats - 1);
    rresp     = burst.error ? RESP_SLVERR : RESP_OKAY;
    for (int i = 0; i < 16; i++) begin
      rdata[8*i+:8] = burst.error ? 8'hee : tb_memory.read_byte(address + 64'(i));
    end
  endtask

  // Handshakes are taken at the falling edge, where both sides are stable,
  // and new outputs go out one time unit after the rising edge.
  initial begin
    clear_outputs();
    r_current       = -1;
    pick_bresp_sent = -1;
    now             = 0;
    forever begin
      @(negedge clk);
      r_accepted = 0;
      b_accepted = 0;
      if (rst_n) begin
        if (arvalid && arready) accept_read();
        if (awvalid && awready) accept_write_address();
        if (wvalid && wready) begin
          wbuf.push_back('{data: wdata, strb: wstrb, last: wlast});
        end
        if (rvalid && rready) begin
          r_accepted = 1;
          reads[r_current].beat++;
          if (reads[r_current].beat == reads[r_current].beats) begin
            if (reads[r_current].region != null) reads[r_current].region.reads_done++;
            reads.delete(r_current);
            r_current = -1;
          end
        end
        if (bvalid && bready) begin
          b_accepted = 1;
          if (tb_memory.writes_open[bq[pick_bresp_sent].id] > 0)
            tb_memory.writes_open[bq[pick_bresp_sent].id]--;
          if (bq[pick_bresp_sent].region != null) begin
            bq[pick_bresp_sent].region.writes_done++;
            bq[pick_bresp_sent].region.write_done_cycles.push_back(tb_cycle());
            if (bq[pick_bresp_sent].region.kind == KIND_CPL) begin
              tb_memory.cpl_cycles.push_back(now);
              if (!bq[pick_bresp_sent].error) tb_memory.cpl_ok_time.push_back($time);
              else tb_memory.cpl_err_time.push_back($time);
            end
          end
          bq.delete(pick_bresp_sent);
          pick_bresp_sent = -1;
        end
        drain_write_beats();
      end

      @(posedge clk);
      now++;
      #1;
      if (!rst_n) begin
        foreach (tb_memory.writes_open[i]) tb_memory.writes_open[i] = 0;
        reads.delete();
        writes.delete();
        wbuf.delete();
        bq.delete();
        r_current       = -1;
        pick_bresp_sent = -1;
        clear_outputs();
        continue;
      end

      // next outputs, valid held until accepted
      arready = tb_memory.rng.chance(tb_memory.ar_ready_pct) && reads.size() < OUTSTANDING_MAX;
      awready = tb_memory.rng.chance(tb_memory.aw_ready_pct) && writes.size() < OUTSTANDING_MAX;
      wready  = tb_memory.rng.chance(tb_memory.w_ready_pct) && wbuf.size() < WBUF_MAX;
      if (!rvalid || r_accepted) begin
        int index;
        index  = -1;
        rvalid = 1'b0;
        rlast  = 1'b0;
        if (tb_memory.rng.chance(tb_memory.r_valid_pct)) index = pick_read();
        if (index >= 0) drive_read(index);
      end
      if (!bvalid || b_accepted) begin
        int index;
        index  = -1;
        bvalid = 1'b0;
        if (tb_memory.rng.chance(tb_memory.b_valid_pct)) index = pick_bresp();
        if (index >= 0) begin
          pick_bresp_sent = index;
          bvalid          = 1'b1;
          bid             = 4'(bq[index].id);
          bresp           = bq[index].error ? RESP_SLVERR : RESP_OKAY;
        end
      end
    end
  end

  // ==========================================================================
  // Master-side protocol rules
  // ==========================================================================
`ifndef SYNTHESIS
  property p_stable(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_ar_stable :
  assert property (p_stable(arvalid, arready, {arid, araddr, arlen, arsize, arburst}))
  else tb_memory.fail("AR changed or dropped before ARREADY");

  a_aw_stable :
  assert property (p_stable(awvalid, awready, {awid, awaddr, awlen, awsize, awburst}))
  else tb_memory.fail("AW changed or dropped before AWREADY");

  a_w_stable :
  assert property (p_stable(wvalid, wready, {wdata, wstrb, wlast}))
  else tb_memory.fail("W changed or dropped before WREADY");

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {arvalid, awvalid, wvalid, rready, bready}
  ))
  else tb_memory.fail("X on an AXI4 valid or ready of the master");
`endif

endmodule
