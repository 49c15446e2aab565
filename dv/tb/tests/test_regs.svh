// ============================================================================
// test_regs.svh : register map, refused accesses, port concurrency
// ============================================================================

typedef enum int {
  REG_RO,
  REG_RW,
  REG_W1C,
  REG_WO
} bxb_tb_reg_access_e;

typedef struct {
  bit [31:0]                  address;
  string                      name;
  bxb_tb_reg_access_e access;
  bit [31:0]                  reset;
  bit [31:0]                  mask;
} bxb_tb_reg_t;

// One AXI4-Lite access of the port driver, with the cycles of its handshakes
class bxb_tb_port_op;
  bit [31:0] address;
  bit [31:0] data;
  bit [ 3:0] strb;
  bit [ 2:0] prot;
  int        start;
  bit [ 1:0] want;
  bit [ 1:0] resp;
  bit [31:0] rdata;
  int        aw_cycle;
  int        w_cycle;
  int        ar_cycle;
  int        response_cycle;
endclass

class test_regs extends bxb_tb_test;
  localparam bit [31:0] STATUS_IDLE = 32'h2;
  localparam bit [31:0] STATUS_CQ_FULL = 32'h4;
  localparam bit [31:0] WINDOW_MASK = 32'h00ff_ffff;
  localparam int unsigned WINDOW_WORDS = 97;
  localparam int unsigned PORT_TIMEOUT = 2000;
  // The longest validation the window fields allow, 2 * 127 + 63 + 15 + 64 + 24
  // cycles, with a margin
  localparam int unsigned VALIDATION_CYCLES = 440;

  bxb_tb_reg_t        regs                     [$];
  bxb_tb_reg_t        by_address[int unsigned];
  bit          [31:0] shadow[int unsigned];
  int unsigned        stall_pct;
  int unsigned        same_cycle_pairs;
  int unsigned        read_after_write_pairs;
  int unsigned        read_first_pairs;
  int unsigned        window_pairs_same_cycle;
  int unsigned        write_overlaps;
  int unsigned        read_overlaps;

  function new(bxb_tb_env env);
    super.new(env);
  endfunction

  // ==========================================================================
  // Register table
  // ==========================================================================
  function void add(bit [31:0] address, string name, bxb_tb_reg_access_e access, bit [31:0] reset,
                    bit [31:0] mask);
    bxb_tb_reg_t entry = '{address, name, access, reset, mask};
    regs.push_back(entry);
    by_address[address] = entry;
  endfunction

  function bit [31:0] offset_reset(bit min_max, int unsigned field, int unsigned index);
    bit [31:0] value = 0;
    for (int nibble = 0; nibble < 8; nibble++) begin
      int unsigned nm = 8 * index + nibble;
      if (nm < 4 || nm > 32) continue;
      value[4*nibble+:4] = min_max ? bxb_offset_table_pkg::OFFSET_MM_RESET[field][nm] :
          bxb_offset_table_pkg::OFFSET_RESET[field][nm];
    end
    return value;
  endfunction

  // Words of the offset tables' address range that the map leaves out
  function bit offset_gap(bit [31:0] address);
    bit [31:0] word = (address - REG_OFFSET) % 32'h80;
    return address >= REG_OFFSET && address < 'h200 && (word % 32 > 16 || word >= 32'h54);
  endfunction

  function bit [31:0] offset_mask(int unsigned index);
    bit [31:0] mask = 0;
    for (int nibble = 0; nibble < 8; nibble++) begin
      int unsigned nm = 8 * index + nibble;
      if (nm >= 4 && nm <= 32) mask[4*nibble+:4] = 4'hf;
    end
    return mask;
  endfunction

  // CT_DATA is left out, since every read of it moves CT_SEL
  function void build_map();
    add(REG_ID, "ID", REG_RO, ID_EXPECTED, 0);
    add(REG_VERSION, "VERSION", REG_RO, VERSION_EXPECTED, 0);
    add('h008, "CTRL", REG_RW, 0, 32'h3);
    add('h00c, "STATUS", REG_RO, 32'h6, 0);
    for (int r = 0; r < 2; r++) begin
      bit [31:0] block = REG_RING_BASE + 32'(32 * r);
      add(block + RING_BASE_LO, $sformatf("R%0d_BASE_LO", r), REG_RW, 0, 32'hffff_ffc0);
      add(block + RING_BASE_HI, $sformatf("R%0d_BASE_HI", r), REG_RW, 0, 32'hffff_ffff);
      add(block + RING_SIZE, $sformatf("R%0d_SIZE", r), REG_RW, 0, 32'hf);
      add(block + RING_PROD, $sformatf("R%0d_PROD", r), REG_RW, 0, 32'hff);
      add(block + RING_CONS, $sformatf("R%0d_CONS", r), REG_RO, 0, 0);
    end
    add(REG_CQ_BASE_LO, "CQ_BASE_LO", REG_RW, 0, 32'hffff_fff0);
    add(REG_CQ_BASE_HI, "CQ_BASE_HI", REG_RW, 0, 32'hffff_ffff);
    add(REG_CQ_SIZE, "CQ_SIZE", REG_RW, 0, 32'hf);
    add(REG_CQ_PROD, "CQ_PROD", REG_RO, 0, 0);
    add(REG_CQ_CONS, "CQ_CONS", REG_RW, 0, 32'hff);
    add(REG_IRQ_STATUS, "IRQ_STATUS", REG_W1C, 0, 32'h3);
    add(REG_IRQ_ENABLE, "IRQ_ENABLE", REG_RW, 0, 32'h3);
    add(REG_IRQ_COUNT, "IRQ_COUNT", REG_RW, 1, 32'hff);
    add(REG_IRQ_TIMER, "IRQ_TIMER", REG_RW, 0, 32'hff_ffff);
    add(REG_ABORT, "ABORT", REG_WO, 0, 0);
    add(REG_CT_SEL, "CT_SEL", REG_RW, 0, 32'h7f0f);
    add(REG_CT_COMMIT, "CT_COMMIT", REG_WO, 0, 0);
    add(REG_CT_ACTIVE, "CT_ACTIVE", REG_RO, 0, 0);
    add(REG_CT_VALID, "CT_VALID", REG_RO, 0, 0);
    add(REG_CT_ENCODABLE, "CT_ENCODABLE", REG_RO, 0, 0);
    add(REG_CT_BUSY, "CT_BUSY", REG_RO, 0, 0);
    for (int i = 0; i < 6; i++) begin
      add(REG_CNT_DONE + 32'(4 * i), $sformatf("CNT_%0d", i), REG_RO, 0, 0);
    end
    for (int mode = 0; mode < 2; mode++) begin
      bit [31:0] base = mode ? REG_OFFSET_MM : REG_OFFSET;
      for (int f = 0; f < 3; f++) begin
        for (int i = 0; i < 5; i++) begin
          add(base + 32'(32 * f + 4 * i), $sformatf("OFFSET%s_%0d_%0d", mode ? "_MM" : "", f, i),
              REG_RW, offset_reset(mode, f, i), offset_mask(i));
        end
      end
    end
    // write-only and W1C registers read 0 here
    foreach (regs[i]) begin
      shadow[regs[i].address] = (regs[i].access inside {REG_RO, REG_RW}) ? regs[i].reset : 0;
    end
  endfunction

  function bit listed(bit [31:0] address, bit [31:0] list[$]);
    foreach (list[i]) if (list[i] == address) return 1;
    return 0;
  endfunction

  function bit mapped(bit [31:0] address);
    return by_address.exists(address) || address == REG_CT_DATA;
  endfunction

  function string reg_name(bit [31:0] address);
    bit [31:0] word_address = 32'(address[11:2]) << 2;
    if (word_address == REG_CT_DATA) return "CT_DATA";
    if (by_address.exists(word_address)) return by_address[word_address].name;
    return $sformatf("unmapped %03h", address[11:0]);
  endfunction

  // STATUS of an idle block follows the completion ring indices
  function void update_status();
    int unsigned log2 = shadow[REG_CQ_SIZE];
    int unsigned size = 1 << log2;
    int unsigned prod = shadow[REG_CQ_PROD];
    int unsigned cons = shadow[REG_CQ_CONS];
    shadow[REG_STATUS] = STATUS_IDLE | (((prod + 1) % size == cons % size) ? STATUS_CQ_FULL : 0);
  endfunction

  // Shadow of an accepted write
  function void written(bit [31:0] address, bit [31:0] data);
    bxb_tb_reg_t entry;
    if (!by_address.exists(address)) return;
    entry = by_address[address];
    if (entry.access != REG_RW) return;
    shadow[address] = data & entry.mask;
    for (int r = 0; r < 2; r++) begin
      if (address == REG_RING_BASE + 32'(32 * r) + RING_SIZE) begin
        shadow[REG_RING_BASE+32'(32*r)+RING_PROD] = 0;
        shadow[REG_RING_BASE+32'(32*r)+RING_CONS] = 0;
      end
    end
    if (address == REG_CQ_SIZE) begin
      shadow[REG_CQ_PROD] = 0;
      shadow[REG_CQ_CONS] = 0;
    end
    update_status();
  endfunction

  // ==========================================================================
  // Port driver
  // ==========================================================================
  // Address and data of a write are offered in the same cycle, and every
  // channel keeps its valid high from one access to the next. BREADY and
  // RREADY are high unless stall_pct drops them.
  task port_run(bxb_tb_port_op writes[$], bxb_tb_port_op reads[$]);
    int aw_index = 0;
    int w_index = 0;
    int b_index = 0;
    int ar_index = 0;
    int r_index = 0;
    int cycle = 0;
    int b_shown = -1;
    env.host.lock();
    env.host.next_edge();
    forever begin
      env.vif.awvalid = aw_index < writes.size() && cycle >= writes[aw_index].start;
      env.vif.wvalid  = w_index < writes.size() && cycle >= writes[w_index].start;
      env.vif.arvalid = ar_index < reads.size() && cycle >= reads[ar_index].start;
      if (aw_index < writes.size()) begin
        env.vif.awaddr = writes[aw_index].address;
        env.vif.awprot = writes[aw_index].prot;
      end
      if (w_index < writes.size()) begin
        env.vif.wdata = writes[w_index].data;
        env.vif.wstrb = writes[w_index].strb;
      end
      if (ar_index < reads.size()) begin
        env.vif.araddr = reads[ar_index].address;
        env.vif.arprot = reads[ar_index].prot;
      end
      env.vif.bready = !env.rng.chance(stall_pct);
      env.vif.rready = !env.rng.chance(stall_pct);
      @(negedge env.vif.clk);

      // responses first, so that an address taken in the cycle of the
      // previous response counts as taken after it
      if (env.vif.bvalid === 1'b1) begin
        if (b_index >= aw_index || b_index >= w_index) begin
          env.fail($sformatf("write response %0d before its address and data", b_index));
        end else begin
          b_shown = b_index;
          if (env.vif.bready) begin
            if ($isunknown(env.vif.bresp)) env.fail("X on BRESP");
            writes[b_index].resp = env.vif.bresp;
            writes[b_index].response_cycle = cycle;
            b_index++;
          end
        end
      end
      if (env.vif.rvalid === 1'b1) begin
        if (r_index >= ar_index) begin
          env.fail($sformatf("read data %0d before its address", r_index));
        end else begin
          if (env.vif.rready) begin
            if ($isunknown({env.vif.rresp, env.vif.rdata})) env.fail("X on RDATA or RRESP");
            reads[r_index].resp = env.vif.rresp;
            reads[r_index].rdata = env.vif.rdata;
            reads[r_index].response_cycle = cycle;
            r_index++;
          end
        end
      end

      // one write and one read at a time
      if (env.vif.awvalid && env.vif.awready) begin
        if (aw_index > 0 && b_shown < aw_index - 1) begin
          if (write_overlaps++ == 0) begin
            env.fail($sformatf(
                     "write address taken in cycle %0d of a burst, before the response %s",
                     cycle,
                     "of the write before it"
                     ));
          end
        end
        writes[aw_index].aw_cycle = cycle;
        aw_index++;
      end
      if (env.vif.wvalid && env.vif.wready) begin
        writes[w_index].w_cycle = cycle;
        w_index++;
      end
      if (env.vif.arvalid && env.vif.arready) begin
        // the next address may wait while the read before it is answered,
        // but never a third
        if (ar_index > 1 && r_index < ar_index - 1) begin
          if (read_overlaps++ == 0) begin
            env.fail($sformatf(
                     "read address taken in cycle %0d of a burst, before the data of %s",
                     cycle,
                     "the read two before it was accepted"
                     ));
          end
        end
        reads[ar_index].ar_cycle = cycle;
        ar_index++;
      end

      cycle++;
      if (b_index == writes.size() && r_index == reads.size()) break;
      if (cycle > PORT_TIMEOUT) begin
        env.fail($sformatf(
                 "register port hung: %0d of %0d writes and %0d of %0d reads answered",
                 b_index,
                 writes.size(),
                 r_index,
                 reads.size()
                 ));
        break;
      end
      @(posedge env.vif.clk);
      #1;
    end
    env.host.next_edge();
    env.host.idle_outputs();
    env.host.unlock();
  endtask

  function bxb_tb_port_op op(bit [31:0] address, bit [31:0] data = 0, bit [3:0] strb = 4'hf,
                             int start = 0);
    bxb_tb_port_op entry = new();
    entry.address = address;
    entry.data    = data;
    entry.strb    = strb;
    entry.prot    = 3'(env.rng.range(0, 7));
    entry.start   = start;
    return entry;
  endfunction

  function bxb_tb_port_op wop(bit [31:0] address, bit [31:0] data, bit [1:0] want,
                              bit [3:0] strb = 4'hf);
    bxb_tb_port_op entry = op(address, data, strb);
    entry.want = want;
    return entry;
  endfunction

  // One access, through this driver or through the host's, which opens the
  // channels at random times
  task write(bit [31:0] address, bit [31:0] data, output bit [1:0] resp, input bit [3:0] strb);
    if (env.rng.chance(30)) begin
      env.host.write(address, data, resp, strb);
    end else begin
      bxb_tb_port_op writes[$];
      bxb_tb_port_op reads [$];
      writes.push_back(op(address, data, strb));
      port_run(writes, reads);
      resp = writes[0].resp;
    end
  endtask

  task read(bit [31:0] address, output bit [31:0] data, output bit [1:0] resp);
    if (env.rng.chance(30)) begin
      env.host.read(address, data, resp);
    end else begin
      bxb_tb_port_op writes[$];
      bxb_tb_port_op reads [$];
      reads.push_back(op(address));
      port_run(writes, reads);
      data = reads[0].rdata;
      resp = reads[0].resp;
    end
  endtask

  // Writes back to back, each answer against its want, then the shadow
  task write_burst(bxb_tb_port_op writes[$], string why);
    bxb_tb_port_op none[$];
    port_run(writes, none);
    foreach (writes[i]) begin
      if (writes[i].resp != writes[i].want) begin
        env.fail($sformatf(
                 "write %h strobes %h to %s (%s) answered %0d, expected %0d",
                 writes[i].data,
                 writes[i].strb,
                 reg_name(
                     writes[i].address
                 ),
                 why,
                 writes[i].resp,
                 writes[i].want
                 ));
      end
      if (writes[i].resp == AXI_OKAY) written(32'(writes[i].address[11:2]) << 2, writes[i].data);
    end
  endtask

  // Reads back to back against the shadow
  task read_burst(bit [31:0] addresses[$], string why);
    bxb_tb_port_op none [$];
    bxb_tb_port_op reads[$];
    foreach (addresses[i]) reads.push_back(op(addresses[i]));
    port_run(none, reads);
    foreach (reads[i]) begin
      bit [31:0] expected = shadow[addresses[i]];
      if (reads[i].resp != AXI_OKAY || reads[i].rdata != expected) begin
        env.fail($sformatf(
                 "read of %s (%s) answered %0d with %h, expected OKAY with %h",
                 reg_name(
                     addresses[i]
                 ),
                 why,
                 reads[i].resp,
                 reads[i].rdata,
                 expected
                 ));
      end
    end
  endtask

  // ==========================================================================
  // Checked accesses
  // ==========================================================================
  task write_expect(bit [31:0] address, bit [31:0] data, bit [1:0] want, string why,
                    bit [3:0] strb = 4'hf);
    bit [1:0] resp;
    write(address, data, resp, strb);
    if (resp != want) begin
      env.fail($sformatf(
               "write %h strobes %h to %s (%s) answered %0d, expected %0d",
               data,
               strb,
               reg_name(
                   address
               ),
               why,
               resp,
               want
               ));
    end
    if (resp == AXI_OKAY) written(32'(address[11:2]) << 2, data);
  endtask

  task read_expect(bit [31:0] address, bit [31:0] expected, string why);
    bit [31:0] data;
    bit [ 1:0] resp;
    read(address, data, resp);
    if (resp != AXI_OKAY || data != expected) begin
      env.fail($sformatf(
               "read of %s (%s) answered %0d with %h, expected OKAY with %h",
               reg_name(
                   address
               ),
               why,
               resp,
               data,
               expected
               ));
    end
  endtask

  task read_refused(bit [31:0] address, string why);
    bit [31:0] data;
    bit [ 1:0] resp;
    read(address, data, resp);
    if (resp != AXI_SLVERR || data != 0) begin
      env.fail($sformatf(
               "read of %s (%s) answered %0d with %h, expected SLVERR with 0",
               reg_name(
                   address
               ),
               why,
               resp,
               data
               ));
    end
  endtask

  task check_shadow(bit [31:0] address, string why);
    read_expect(address, shadow[address], why);
  endtask

  // Every readable register against the shadow
  task check_map(string why);
    foreach (regs[i]) check_shadow(regs[i].address, why);
  endtask

  // ==========================================================================
  // Map after reset and unmapped addresses
  // ==========================================================================
  task reset_values();
    foreach (regs[i]) read_expect(regs[i].address, regs[i].reset, "reset value");
    if (env.vif.irq !== 1'b0) env.fail("irq high after reset");
  endtask

  // Every word below 0x200, which holds the blocks and their gaps, and
  // words drawn from the rest of the window
  task unmapped();
    bxb_tb_port_op writes[$];
    bxb_tb_port_op reads[$];
    bxb_tb_port_op none[$];
    bit [31:0] upper[$];
    int unsigned gaps = 0;
    for (int unsigned address = 0; address < 'h200; address += 4) begin
      if (mapped(address)) continue;
      if (offset_gap(address)) gaps++;
      writes.push_back(wop(address, 32'hffff_ffff, AXI_SLVERR));
      reads.push_back(op(address));
    end
    check(gaps == 34, $sformatf("%0d words of the offset tables refused, 34 expected", gaps));
    write_burst(writes, "not in the map");
    port_run(none, reads);
    foreach (reads[i]) begin
      if (reads[i].resp != AXI_SLVERR || reads[i].rdata != 0) begin
        env.fail($sformatf(
                 "read of %s answered %0d with %h, expected SLVERR with 0",
                 reg_name(
                     reads[i].address
                 ),
                 reads[i].resp,
                 reads[i].rdata
                 ));
      end
    end
    upper.push_back('hffc);
    for (int i = 0; i < 32; i++) upper.push_back(32'(env.rng.range('h80, 'h3fe)) << 2);
    foreach (upper[i]) begin
      read_refused(upper[i], "not in the map");
      write_expect(upper[i], 32'hffff_ffff, AXI_SLVERR, "not in the map");
    end
    check_map("after the writes to unmapped addresses");
  endtask

  // Bits [31:12] and [1:0] of the address take no part in the decode
  task aliases();
    for (int i = 0; i < 24; i++) begin
      bxb_tb_reg_t entry = regs[env.rng.range(0, regs.size()-1)];
      bit [31:0] address = entry.address | (32'(env.rng.range(
          0, 'hf_ffff
      )) << 12) | 32'(env.rng.range(
          0, 3
      ));
      read_expect(address, shadow[entry.address], "address outside bits [11:2] ignored");
    end
    write_expect(32'h7000_508f, 32'h0000_0123, AXI_OKAY, "IRQ_TIMER through an alias");
    check_shadow(REG_IRQ_TIMER, "written through an alias");
    write_expect(32'hffff_f056, 32'hffff_ffff, AXI_SLVERR, "alias of the gap after ring 1");
    read_refused(32'h8000_10fe, "alias of the gap before the offset table");
    write_expect(REG_IRQ_TIMER, 0, AXI_OKAY, "restore");
  endtask

  // ==========================================================================
  // Read and write fields
  // ==========================================================================
  // A size of LOG2 above 8 is refused, and every other pattern is accepted
  function bit [1:0] rw_response(bit [31:0] address, bit [31:0] data);
    bit size_register = address == REG_CQ_SIZE;
    for (int r = 0; r < 2; r++) begin
      if (address == REG_RING_BASE + 32'(32 * r) + RING_SIZE) size_register = 1;
    end
    return (size_register && data[3:0] > 8) ? AXI_SLVERR : AXI_OKAY;
  endfunction

  // Pattern `round` of a register: a walking one and a walking zero on
  // every field bit, so that each bit outside the fields is also written
  // with 1. The offset table takes them per nibble, all nibbles at once,
  // and a value that differs in every nibble.
  function bit pattern(bit [31:0] address, int unsigned round, output bit [31:0] value);
    bit [31:0] list[$];
    bit [31:0] mask = by_address[address].mask;
    if (address >= REG_OFFSET) begin
      int unsigned mode = address >= REG_OFFSET_MM;
      int unsigned field = ((address - REG_OFFSET) % 'h80) / 32;
      int unsigned index = ((address - REG_OFFSET) % 32) / 4;
      bit [31:0] distinct;
      for (int b = 0; b < 4; b++) begin
        list.push_back(32'h1111_1111 << b);
        list.push_back(~(32'h1111_1111 << b));
      end
      for (int n = 0; n < 8; n++) distinct[4*n+:4] = 4'(8 * index + n + 5 * field + 3 * mode);
      list.push_back(distinct);
      list.push_back(~distinct);
    end else begin
      for (int b = 0; b < 32; b++) begin
        if (!mask[b]) continue;
        list.push_back(32'h1 << b);
        list.push_back(~(32'h1 << b));
      end
    end
    value = 0;
    if (round >= list.size()) return 0;
    value = list[round];
    return 1;
  endfunction

  // Every register of the group takes its patterns in turn, as one write
  // burst and one read burst per round
  task walk(bit [31:0] addresses[$]);
    for (int unsigned round = 0;; round++) begin
      bxb_tb_port_op writes[$];
      bit [31:0] reads[$];
      foreach (addresses[i]) begin
        bit [31:0] value;
        if (!pattern(addresses[i], round, value)) continue;
        writes.push_back(wop(addresses[i], value, rw_response(addresses[i], value)));
        reads.push_back(addresses[i]);
      end
      if (writes.size() == 0) break;
      write_burst(writes, "field pattern");
      reads.push_back(REG_STATUS);
      read_burst(reads, "read back");
    end
  endtask

  task walk_fields();
    bit [31:0] group  [$];
    bit [31:0] indices[$];

    // ring sizes are 0 while CTRL walks, so the enabled rings stay empty
    group.push_back(REG_CTRL);
    walk(group);
    write_expect(REG_CTRL, 0, AXI_OKAY, "rings off");

    group.delete();
    foreach (regs[i]) begin
      bit [31:0] address = regs[i].address;
      if (regs[i].access != REG_RW || address == REG_CTRL || address == REG_CQ_CONS) continue;
      if (address == REG_RING_BASE + RING_PROD || address == REG_RING_BASE + 32 + RING_PROD) begin
        indices.push_back(address);
      end else begin
        group.push_back(address);
      end
    end
    indices.push_back(REG_CQ_CONS);
    walk(group);

    // LOG2 8 keeps every index bit, and a size write clears the indices
    write_expect(REG_RING_BASE + RING_SIZE, 8, AXI_OKAY, "ring of 256 slots");
    write_expect(REG_RING_BASE + 32 + RING_SIZE, 8, AXI_OKAY, "ring of 256 slots");
    write_expect(REG_CQ_SIZE, 8, AXI_OKAY, "completion ring of 256 records");
    walk(indices);
    check_shadow(REG_RING_BASE + RING_CONS, "after the index walks");
    check_shadow(REG_RING_BASE + 32 + RING_CONS, "after the index walks");
    check_shadow(REG_CQ_PROD, "after the index walks");
    write_expect(REG_RING_BASE + RING_SIZE, 0, AXI_OKAY, "size write clears the indices");
    write_expect(REG_RING_BASE + 32 + RING_SIZE, 0, AXI_OKAY, "size write clears the indices");
    write_expect(REG_CQ_SIZE, 0, AXI_OKAY, "size write clears the indices");
    foreach (indices[i]) check_shadow(indices[i], "cleared by the size write");
    check_shadow(REG_STATUS, "completion ring of one record is full");
    if (env.vif.irq !== 1'b0) env.fail("irq high with IRQ_STATUS 0");

    // back to the reset values, which the later jobs decode with
    foreach (regs[i]) begin
      if (regs[i].access == REG_RW) begin
        write_expect(regs[i].address, regs[i].reset, AXI_OKAY, "restore");
      end
    end
    check_map("after the field walks");
  endtask

  // ==========================================================================
  // Refused writes
  // ==========================================================================
  // Every RW register takes no strobe and each strobe with one byte lane
  // left out, and a few take every pattern but 0xf
  task partial_strobes();
    bxb_tb_port_op writes[$];
    bit [31:0] addresses[$];
    bit [31:0] every_pattern[$] = '{
        REG_CTRL,
        REG_RING_BASE + RING_BASE_LO,
        REG_RING_BASE + RING_SIZE,
        REG_CQ_CONS,
        REG_IRQ_TIMER,
        REG_CT_SEL,
        REG_OFFSET + 32'h28,
        REG_OFFSET_MM + 32'h4c
    };
    foreach (regs[i]) begin
      bit [31:0] address = regs[i].address;
      bit [31:0] data;
      if (regs[i].access != REG_RW) continue;
      data = ~shadow[address];
      if (rw_response(address, data) != AXI_OKAY) data = 32'h5;
      for (int strb = 0; strb < 15; strb++) begin
        if (!listed(address, every_pattern) && !(strb inside {0, 7, 11, 13, 14})) continue;
        writes.push_back(wop(address, data, AXI_SLVERR, 4'(strb)));
      end
      addresses.push_back(address);
    end
    write_burst(writes, "strobes not all set");
    read_burst(addresses, "after writes with partial strobes");

    // a refused size write leaves the producer index alone
    write_expect(REG_RING_BASE + RING_SIZE, 8, AXI_OKAY, "ring of 256 slots");
    write_expect(REG_RING_BASE + RING_PROD, 32'h37, AXI_OKAY, "producer index");
    write_expect(REG_RING_BASE + RING_SIZE, 8, AXI_SLVERR, "strobes not all set", 4'he);
    write_expect(REG_RING_BASE + RING_SIZE, 9, AXI_SLVERR, "LOG2 above 8 with the ring idle");
    check_shadow(REG_RING_BASE + RING_SIZE, "after refused size writes");
    check_shadow(REG_RING_BASE + RING_PROD, "after refused size writes");
    write_expect(REG_RING_BASE + RING_SIZE, 0, AXI_OKAY, "restore");

    // a refused commit queues nothing
    write_expect(REG_CT_COMMIT, 32'h0020, AXI_SLVERR, "strobes not all set", 4'h1);
    check_shadow(REG_CT_BUSY, "after a refused commit");
    env.wait_cycles(VALIDATION_CYCLES);
    check_shadow(REG_CT_ACTIVE, "after the longest validation");
    check_shadow(REG_CT_VALID, "after the longest validation");
  endtask

  task read_only_writes();
    foreach (regs[i]) begin
      if (regs[i].access != REG_RO) continue;
      write_expect(regs[i].address, 32'hffff_ffff, AXI_SLVERR, "read-only register");
      write_expect(regs[i].address, ~shadow[regs[i].address], AXI_SLVERR, "read-only register");
      check_shadow(regs[i].address, "after writes to a read-only register");
    end

    // write-only and W1C registers take any value and read 0
    write_expect(REG_CT_COMMIT, 32'hffff_0000, AXI_OKAY, "commit mask 0");
    write_expect(REG_ABORT, 32'hffff_ffff, AXI_OKAY, "abort of a slot outside an empty ring");
    write_expect(REG_IRQ_STATUS, 32'hffff_ffff, AXI_OKAY, "W1C with no bit set");
    check_shadow(REG_CT_BUSY, "after a commit of no code");
    check_map("after writes to read-only and write-only registers");
  endtask

  // ==========================================================================
  // Code window
  // ==========================================================================
  function bit [31:0] sel(int unsigned code, int unsigned word);
    return 32'(code) | (32'(word) << 8);
  endfunction

  task window();
    bxb_tb_port_op writes[$];
    bxb_tb_port_op reads[$];
    bxb_tb_port_op none[$];
    bit [31:0] pattern[64];
    foreach (pattern[i]) pattern[i] = (i < 32) ? (32'h1 << i) : ~(32'h1 << (i - 32));

    // every access moves the word, and the 24 bits of a word read back
    write_expect(REG_CT_SEL, sel(5, 0), AXI_OKAY, "window of code 5");
    foreach (pattern[i]) writes.push_back(wop(REG_CT_DATA, pattern[i], AXI_OKAY));
    write_burst(writes, "window word");
    shadow[REG_CT_SEL] = sel(5, 64);
    check_shadow(REG_CT_SEL, "word advanced by every write");
    write_expect(REG_CT_SEL, sel(6, 0), AXI_OKAY, "window of code 6");
    write_expect(REG_CT_DATA, 32'h0012_3456, AXI_OKAY, "code 6 word 0");
    write_expect(REG_CT_SEL, sel(5, 0), AXI_OKAY, "window of code 5");
    foreach (pattern[i]) reads.push_back(op(REG_CT_DATA));
    port_run(none, reads);
    foreach (reads[i]) begin
      if (reads[i].resp != AXI_OKAY || reads[i].rdata != (pattern[i] & WINDOW_MASK)) begin
        env.fail($sformatf(
                 "window word %0d answered %0d with %h, expected OKAY with %h",
                 i,
                 reads[i].resp,
                 reads[i].rdata,
                 pattern[i] & WINDOW_MASK
                 ));
      end
    end
    shadow[REG_CT_SEL] = sel(5, 64);
    check_shadow(REG_CT_SEL, "word advanced by every read");

    // a refused window write neither writes nor moves the word
    write_expect(REG_CT_SEL, sel(5, 10), AXI_OKAY, "word 10");
    writes.delete();
    for (int strb = 0; strb < 15; strb++) begin
      writes.push_back(wop(REG_CT_DATA, 32'h00ab_cdef, AXI_SLVERR, 4'(strb)));
    end
    write_burst(writes, "strobes not all set");
    check_shadow(REG_CT_SEL, "after refused window writes");
    read_expect(REG_CT_DATA, pattern[10] & WINDOW_MASK, "word 10 after refused writes");

    // word 96 is the last one, and the word past it refuses both directions
    write_expect(REG_CT_SEL, sel(5, WINDOW_WORDS - 1), AXI_OKAY, "last word");
    write_expect(REG_CT_DATA, 32'h00c0_ffee, AXI_OKAY, "last word");
    shadow[REG_CT_SEL] = sel(5, WINDOW_WORDS);
    check_shadow(REG_CT_SEL, "after the last word");
    read_refused(REG_CT_DATA, "window word 97");
    check_shadow(REG_CT_SEL, "after a refused window read");
    write_expect(REG_CT_DATA, 1, AXI_SLVERR, "window word 97");
    check_shadow(REG_CT_SEL, "after a refused window write");
    write_expect(REG_CT_SEL, sel(5, 127), AXI_OKAY, "word 127");
    read_refused(REG_CT_DATA, "window word 127");
    write_expect(REG_CT_DATA, 1, AXI_SLVERR, "window word 127");
    check_shadow(REG_CT_SEL, "after refused accesses at word 127");
    write_expect(REG_CT_SEL, sel(5, WINDOW_WORDS - 1), AXI_OKAY, "last word");
    read_expect(REG_CT_DATA, 32'h00c0_ffee, "last word");

    write_expect(REG_CT_SEL, sel(6, 0), AXI_OKAY, "window of code 6");
    read_expect(REG_CT_DATA, 32'h0012_3456, "code 6 word 0 beside code 5");
    write_expect(REG_CT_SEL, 0, AXI_OKAY, "restore");
    check_map("after the window accesses");
  endtask

  // ==========================================================================
  // Back-to-back and concurrent accesses
  // ==========================================================================
  function bit [31:0] scratch_register(int unsigned index);
    bit [31:0] list[6] = '{
        REG_IRQ_TIMER,
        REG_IRQ_COUNT,
        REG_CT_SEL,
        REG_RING_BASE + 32 + RING_BASE_HI,
        REG_CQ_BASE_LO,
        REG_OFFSET + 32'h24
    };
    return list[index%6];
  endfunction

  function bit [31:0] random_value(bit [31:0] address);
    bit [31:0] value = {16'(env.rng.range(0, 'hffff)), 16'(env.rng.range(0, 'hffff))};
    return value & by_address[address].mask;
  endfunction

  task back_to_back();
    for (int run = 0; run < 4; run++) begin
      bxb_tb_port_op writes[$];
      bxb_tb_port_op reads [$];
      bxb_tb_port_op none  [$];
      stall_pct = (run % 2) ? 40 : 0;
      for (int i = 0; i < 12; i++) begin
        bit [31:0] address = scratch_register(env.rng.range(0, 5));
        writes.push_back(op(address, random_value(address)));
      end
      port_run(writes, none);
      foreach (writes[i]) begin
        if (writes[i].resp != AXI_OKAY) begin
          env.fail($sformatf("back-to-back write %0d answered %0d", i, writes[i].resp));
        end else begin
          written(writes[i].address, writes[i].data);
        end
      end
      for (int i = 0; i < 12; i++) reads.push_back(op(scratch_register(i)));
      port_run(none, reads);
      foreach (reads[i]) begin
        if (reads[i].resp != AXI_OKAY || reads[i].rdata != shadow[reads[i].address]) begin
          env.fail($sformatf(
                   "back-to-back read of %s answered %0d with %h, expected %h",
                   reg_name(
                       reads[i].address
                   ),
                   reads[i].resp,
                   reads[i].rdata,
                   shadow[reads[i].address]
                   ));
        end
      end
    end
    stall_pct = 0;
  endtask

  // Cycle in which both halves of a write have been taken
  function int taken(bxb_tb_port_op write_op);
    return (write_op.aw_cycle > write_op.w_cycle) ? write_op.aw_cycle : write_op.w_cycle;
  endfunction

  // A write and a read offered together, or a cycle or two apart. A read
  // taken with or after the write must return the new value. A read taken
  // earlier may be performed on either side of the write.
  task write_and_read();
    for (int pair = 0; pair < 36; pair++) begin
      bxb_tb_port_op writes[$];
      bxb_tb_port_op reads[$];
      bit [31:0] address = scratch_register(pair);
      bit [31:0] other = scratch_register(pair + 1 + env.rng.range(0, 4));
      bit [31:0] read_address = (pair % 4 == 3) ? other : address;
      bit [31:0] old_value = shadow[read_address];
      bit [31:0] value = random_value(address);
      int write_start = (pair % 3 == 1) ? env.rng.range(1, 2) : 0;
      int read_start = (pair % 3 == 2) ? env.rng.range(1, 2) : 0;
      int write_taken;
      stall_pct = (pair % 5 == 4) ? 50 : 0;
      writes.push_back(op(address, value, 4'hf, write_start));
      reads.push_back(op(read_address, 0, 4'hf, read_start));
      port_run(writes, reads);
      if (writes[0].resp != AXI_OKAY) begin
        env.fail($sformatf("concurrent write answered %0d", writes[0].resp));
      end else begin
        written(address, value);
      end
      write_taken = taken(writes[0]);
      if (reads[0].resp != AXI_OKAY) begin
        env.fail($sformatf("concurrent read answered %0d", reads[0].resp));
      end else if (reads[0].ar_cycle >= write_taken) begin
        if (reads[0].ar_cycle > write_taken) read_after_write_pairs++;
        else if (read_address == address) same_cycle_pairs++;
        if (reads[0].rdata != shadow[read_address]) begin
          env.fail($sformatf(
                   "read of %s taken in cycle %0d, write taken in cycle %0d: %h, expected %h",
                   reg_name(
                       read_address
                   ),
                   reads[0].ar_cycle,
                   write_taken,
                   reads[0].rdata,
                   shadow[read_address]
                   ));
        end
      end else begin
        read_first_pairs++;
        if (reads[0].rdata != shadow[read_address] && reads[0].rdata != old_value) begin
          env.fail($sformatf(
                   "read of %s before the write returned %h, neither %h nor %h",
                   reg_name(
                       read_address
                   ),
                   reads[0].rdata,
                   old_value,
                   shadow[read_address]
                   ));
        end
      end
    end
    stall_pct = 0;
    check(same_cycle_pairs > 0, "no write and read were ever taken in the same cycle");
  endtask

  // A window write and a window read taken in the same cycle: the write
  // goes first, so the read sees the next word and CT_SEL moves by two
  task window_write_and_read();
    bit [31:0] words[4] = '{32'h0011_1111, 32'h0022_2222, 32'h0033_3333, 32'h0044_4444};
    for (int trial = 0; trial < 6; trial++) begin
      bxb_tb_port_op writes[$];
      bxb_tb_port_op reads[$];
      bit [31:0] value = 32'h00a0_0000 | 32'(trial);
      int write_taken;
      write_expect(REG_CT_SEL, sel(7, 20), AXI_OKAY, "window of code 7");
      foreach (words[i]) write_expect(REG_CT_DATA, words[i], AXI_OKAY, "window word");
      write_expect(REG_CT_SEL, sel(7, 20), AXI_OKAY, "window of code 7");
      writes.push_back(op(REG_CT_DATA, value, 4'hf, 0));
      reads.push_back(op(REG_CT_DATA, 0, 4'hf, trial % 2));
      port_run(writes, reads);
      write_taken = taken(writes[0]);
      if (writes[0].resp != AXI_OKAY || reads[0].resp != AXI_OKAY) begin
        env.fail($sformatf(
                 "concurrent window accesses answered %0d and %0d", writes[0].resp, reads[0].resp));
        continue;
      end
      shadow[REG_CT_SEL] = sel(7, 22);
      check_shadow(REG_CT_SEL, "after a window write and read");
      write_expect(REG_CT_SEL, sel(7, 20), AXI_OKAY, "window of code 7");
      if (reads[0].ar_cycle >= write_taken) begin
        if (reads[0].ar_cycle == write_taken) window_pairs_same_cycle++;
        if (reads[0].rdata != words[1]) begin
          env.fail($sformatf(
                   "window read taken with or after the write returned %h, expected word 21 %h",
                   reads[0].rdata,
                   words[1]
                   ));
        end
        read_expect(REG_CT_DATA, value, "word 20 written by the concurrent write");
        read_expect(REG_CT_DATA, words[1], "word 21 untouched");
      end else if (reads[0].rdata == words[0]) begin
        read_expect(REG_CT_DATA, words[0], "word 20 read before the write");
        read_expect(REG_CT_DATA, value, "word 21 written after the read");
      end else begin
        if (reads[0].rdata != words[1]) begin
          env.fail($sformatf("window read returned %h", reads[0].rdata));
        end
        read_expect(REG_CT_DATA, value, "word 20 written first");
        read_expect(REG_CT_DATA, words[1], "word 21 untouched");
      end
    end
    check(window_pairs_same_cycle > 0, "no window write and read were taken in the same cycle");
    write_expect(REG_CT_SEL, 0, AXI_OKAY, "restore");
  endtask

  // ==========================================================================
  // Registers with jobs
  // ==========================================================================
  task wait_cq_prod(bit [31:0] target);
    bit [31:0] value;
    int unsigned polls = 0;
    do begin
      env.wait_cycles(10);
      env.host.read_ok(REG_CQ_PROD, value);
      polls++;
    end while (value != target && polls < 2000);
    check(value == target, $sformatf("CQ_PROD never reached %0d", target));
    env.wait_cycles(10);
  endtask

  task check_counters(bit [31:0] done, string why);
    read_expect(REG_CNT_DONE, done, why);
    for (int i = 1; i < 6; i++) read_expect(REG_CNT_DONE + 32'(4 * i), 0, why);
  endtask

  // One completion with the interrupt masked: W1C, counters, read-only
  // registers that now hold values other than 0, and the counter clear
  task first_job();
    bxb_tb_job job = env.make_job(0, 0, 0);
    bxb_tb_job list[$];
    list.push_back(job);
    env.submit(job);
    wait_cq_prod(1);

    read_expect(REG_IRQ_STATUS, 32'h1, "CPL after one completion at IRQ_COUNT 1");
    write_expect(REG_IRQ_ENABLE, 32'h2, AXI_OKAY, "ERR only");
    env.wait_cycles(3);
    if (env.vif.irq !== 1'b0) env.fail("irq high with CPL masked");
    write_expect(REG_IRQ_ENABLE, 0, AXI_OKAY, "masked");
    write_expect(REG_IRQ_STATUS, 32'h2, AXI_OKAY, "W1C of ERR alone");
    read_expect(REG_IRQ_STATUS, 32'h1, "CPL kept by a W1C of ERR");
    write_expect(REG_IRQ_STATUS, 32'hffff_fffc, AXI_OKAY, "W1C of unlisted bits");
    read_expect(REG_IRQ_STATUS, 32'h1, "CPL kept by a W1C of unlisted bits");
    for (int strb = 0; strb < 15; strb++) begin
      write_expect(REG_IRQ_STATUS, 32'h1, AXI_SLVERR, "strobes not all set", 4'(strb));
    end
    read_expect(REG_IRQ_STATUS, 32'h1, "CPL kept by refused W1C writes");
    write_expect(REG_IRQ_STATUS, 32'h1, AXI_OKAY, "W1C of CPL");
    read_expect(REG_IRQ_STATUS, 0, "CPL cleared");

    read_expect(REG_RING_BASE + RING_CONS, 1, "one job done");
    check_counters(1, "one record");
    shadow[REG_RING_BASE+RING_CONS] = 1;
    shadow[REG_CQ_PROD]             = 1;
    shadow[REG_CNT_DONE]            = 1;
    shadow[REG_CT_ACTIVE]           = 1;
    shadow[REG_CT_VALID]            = 1;
    shadow[REG_CT_ENCODABLE]        = 32'(env.vectors.codes[0].encodable);
    foreach (regs[i]) begin
      bit [31:0] address = regs[i].address;
      if (regs[i].access != REG_RO || address == REG_STATUS || address == REG_CT_BUSY) continue;
      write_expect(address, 0, AXI_SLVERR, "read-only register");
      write_expect(address, 32'hffff_ffff, AXI_SLVERR, "read-only register");
      check_shadow(address, "after writes to a read-only register");
    end

    env.collect();
    env.wait_jobs(list);
    for (int strb = 0; strb < 15; strb++) begin
      write_expect(REG_CTRL, env.ctrl | 32'h100, AXI_SLVERR, "strobes not all set", 4'(strb));
    end
    read_expect(REG_CTRL, env.ctrl, "after refused counter clears");
    check_counters(1, "after refused counter clears");
    env.clear_counters();
    read_expect(REG_CTRL, env.ctrl, "CNT_CLEAR reads 0");
    check_counters(0, "after CNT_CLEAR");
  endtask

  // Ring and completion ring registers while a job of ring 0 is held in
  // flight, and the code table while that job holds the old slot
  task held_job();
    bit [31:0] block1 = REG_RING_BASE + 32;
    bit [31:0] guarded[6] = '{
        REG_RING_BASE + RING_BASE_LO,
        REG_RING_BASE + RING_BASE_HI,
        REG_RING_BASE + RING_SIZE,
        REG_CQ_BASE_LO,
        REG_CQ_BASE_HI,
        REG_CQ_SIZE
    };
    bxb_tb_code code = env.vectors.codes[0];
    bxb_tb_job job;
    bxb_tb_job list[$];
    int unsigned waited = 0;
    bit [31:0] value;

    // the inactive slot of entry 0 takes the same code
    env.host.write_window(0, code);
    job = env.make_job(1, 0, 0);
    job.llr.hold_reads = 1;
    list.push_back(job);
    env.submit(job);
    while (job.llr.reads_open() == 0 && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(job.llr.reads_open() > 0, "held job never read its LLRs");
    read_expect(REG_STATUS, 32'h10, "one job in flight");

    shadow[REG_RING_BASE+RING_BASE_LO] = 32'(env.ring_base[0]);
    shadow[REG_RING_BASE+RING_BASE_HI] = 32'(env.ring_base[0] >> 32);
    shadow[REG_RING_BASE+RING_SIZE]    = env.ring_log2[0];
    shadow[REG_CQ_BASE_LO]             = 32'(env.cq_base);
    shadow[REG_CQ_BASE_HI]             = 32'(env.cq_base >> 32);
    shadow[REG_CQ_SIZE]                = env.cq_log2;
    foreach (guarded[i]) begin
      write_expect(guarded[i], shadow[guarded[i]] ^ 32'h1c0, AXI_SLVERR,
                   "rings enabled, job in flight");
    end
    env.enable_rings(2'b00);
    foreach (guarded[i]) begin
      write_expect(guarded[i], shadow[guarded[i]] ^ 32'h1c0, AXI_SLVERR,
                   "rings stopped, job in flight");
      check_shadow(guarded[i], "after a refused write");
    end
    read_expect(REG_RING_BASE + RING_PROD, 2, "producer kept by refused size writes");
    read_expect(REG_CQ_CONS, 1, "CQ_CONS kept by refused size writes");

    // ring 1 is stopped and empty, so its registers take writes
    write_expect(block1 + RING_BASE_LO, 32'(env.ring_base[1]) ^ 32'h40, AXI_OKAY, "ring 1 idle");
    write_expect(block1 + RING_BASE_HI, 32'h5a5a_0001, AXI_OKAY, "ring 1 idle");
    write_expect(block1 + RING_SIZE, 7, AXI_OKAY, "ring 1 idle");
    check_shadow(block1 + RING_BASE_LO, "ring 1 written beside a ring 0 job");
    check_shadow(block1 + RING_BASE_HI, "ring 1 written beside a ring 0 job");
    check_shadow(block1 + RING_SIZE, "ring 1 written beside a ring 0 job");
    write_expect(block1 + RING_SIZE, 9, AXI_SLVERR, "LOG2 above 8 with ring 1 idle");
    write_expect(block1 + RING_BASE_LO, 32'(env.ring_base[1]), AXI_OKAY, "restore");
    write_expect(block1 + RING_BASE_HI, 32'(env.ring_base[1] >> 32), AXI_OKAY, "restore");
    write_expect(block1 + RING_SIZE, env.ring_log2[1], AXI_OKAY, "restore");

    // the commit leaves the held slot inactive, so the code turns busy
    env.host.commit(16'h1, 16'h1);
    read_expect(REG_CT_BUSY, 32'h1, "old slot held by the job");
    read_expect(REG_CT_COMMIT, 0, "write-only");
    write_expect(REG_CT_COMMIT, 32'h3, AXI_SLVERR, "mask with a busy code");
    read_expect(REG_CT_BUSY, 32'h1, "code 1 not queued by a refused commit");
    env.wait_cycles(VALIDATION_CYCLES);
    read_expect(REG_CT_ACTIVE, 32'h0, "code 1 not committed by a refused commit");
    read_expect(REG_CT_VALID, 32'h1, "code 1 not committed by a refused commit");

    // the window of a busy code is read but not written
    write_expect(REG_CT_SEL, sel(0, 0), AXI_OKAY, "window of the busy code");
    read_expect(REG_CT_DATA, code.window_word(0), "window read of a busy code");
    write_expect(REG_CT_DATA, 32'h0055_5555, AXI_SLVERR, "window write of a busy code");
    read_expect(REG_CT_SEL, sel(0, 1), "word not moved by the refused write");
    read_expect(REG_CT_DATA, code.window_word(1), "word 1 not written");
    read_expect(REG_CT_BUSY, 32'h1, "still held");
    check(job.llr.reads_open() > 0 && !job.done, "held job left its hold early");

    job.llr.hold_reads = 0;
    write_expect(REG_IRQ_ENABLE, 32'h1, AXI_OKAY, "records collected on the interrupt");
    env.wait_jobs(list);
    waited = 0;
    do begin
      env.host.read_ok(REG_CT_BUSY, value);
      waited++;
    end while (value != 0 && waited < 20);
    check(value == 0, "CT_BUSY still set after the holding job completed");
  endtask

  // A size write clears the indices, the fetch index and pending aborts.
  // Ring 0 is stopped and filled up to slot 0, which is aborted, and after
  // the size write a job in slot 0 must be fetched there and complete.
  task size_side_effects();
    bxb_tb_job list[$];
    bit [31:0] block0 = REG_RING_BASE;
    int unsigned slots = 1 << env.ring_log2[0];
    write_expect(block0 + RING_PROD, (env.ring_prod[0] + slots - 1) % slots, AXI_OKAY,
                 "stopped ring filled");
    read_expect(REG_STATUS, STATUS_IDLE, "idle with work only in a stopped ring");
    write_expect(REG_ABORT, 0, AXI_OKAY, "abort of a submitted slot");
    write_expect(block0 + RING_SIZE, env.ring_log2[0], AXI_OKAY, "ring 0 resized");
    read_expect(block0 + RING_PROD, 0, "cleared by the size write");
    read_expect(block0 + RING_CONS, 0, "cleared by the size write");
    env.ring_prod[0] = 0;
    list.push_back(env.make_job(2, 0, 0));
    env.submit(list[0]);
    env.enable_rings(2'b01);
    env.wait_jobs(list);
    env.enable_rings(2'b00);

    // the completion ring of two records has wrapped, and a size write
    // starts the next record at index 0 with phase 1
    check(env.cq_phase == 0, "completion ring has not wrapped");
    env.mem.fill(env.cq_base, 16 << env.cq_log2, 8'h00);
    write_expect(REG_CQ_SIZE, env.cq_log2, AXI_OKAY, "completion ring resized");
    env.cq_cons  = 0;
    env.cq_phase = 1;
    read_expect(REG_CQ_PROD, 0, "cleared by the size write");
    read_expect(REG_CQ_CONS, 0, "cleared by the size write");
    read_expect(REG_STATUS, STATUS_IDLE, "idle after the completion ring size write");
    list.delete();
    list.push_back(env.make_job(3, 1, 0));
    env.submit(list[0]);
    env.enable_rings(2'b11);
    env.wait_jobs(list);
  endtask

  virtual task run();
    build_map();
    reset_values();
    unmapped();
    aliases();
    walk_fields();
    partial_strobes();
    read_only_writes();
    window();
    back_to_back();
    write_and_read();
    window_write_and_read();
    for (int i = 0; i < 6; i++) begin
      bit [31:0] address = scratch_register(i);
      write_expect(address, by_address[address].reset, AXI_OKAY, "restore");
    end
    check_map("after the port phase");
    $display(
        "regs: %0d write and read pairs taken in the same cycle, %0d read later, %0d read first",
        same_cycle_pairs, read_after_write_pairs, read_first_pairs);
    $display("regs: %0d window write and read pairs taken in the same cycle",
             window_pairs_same_cycle);
    $display("regs: %0d write addresses taken before the previous response, %0d read addresses %s",
             write_overlaps, read_overlaps, "taken before the data two reads back");

    env.setup(4, 4, 1, 1, 0);
    env.host.write_ok(REG_IRQ_ENABLE, 0);
    env.program_code(0, 0);
    first_job();
    held_job();
    size_side_effects();
    env.check_quiet();
  endtask
endclass
