// ============================================================================
// bxb_tb_memory.svh : sparse memory, buffers, latency and error settings
// ============================================================================

typedef enum int {
  KIND_DESC,
  KIND_LLR,
  KIND_SOFT_IN,
  KIND_SOFT_OUT,
  KIND_DEC,
  KIND_CPL,
  KIND_INFO,
  KIND_CW,
  KIND_INPLACE,
  KIND_SYM
} bxb_tb_kind_e;

// AXI ID of the symbol output client and its write bursts in flight
localparam int unsigned SYM_AXI_ID = 4;
localparam int unsigned SYM_BURSTS_MAX = 8;

// Symbol output buffers start as canary between guard bytes
localparam byte unsigned SYM_CANARY = 8'hc3;
localparam byte unsigned SYM_GUARD = 8'h3c;
localparam int unsigned SYM_GUARD_BYTES = 64;

// ============================================================================
// Buffer in memory
// ============================================================================
class bxb_tb_region;
  string           name;
  bxb_tb_kind_e    kind;
  longint unsigned base;
  int unsigned     length;
  int unsigned     size;
  bit              readable;
  bit              writable;
  int              ring;

  // bursts seen on the bus
  int unsigned     reads_issued;
  int unsigned     reads_done;
  int unsigned     writes_issued;
  int unsigned     writes_done;

  // testbench cycles of the first AR and the first AW
  longint unsigned first_read_cycle;
  longint unsigned first_write_cycle;

  // testbench cycles of every AR, AW and B handshake, in bus order
  longint unsigned read_cycles[$];
  longint unsigned write_cycles[$];
  longint unsigned write_done_cycles[$];

  // injected faults and held responses
  int unsigned     read_errors;
  int unsigned     write_errors;
  int unsigned     read_errors_given;
  int unsigned     write_errors_given;
  bit              hold_reads;
  bit              hold_writes;
  int unsigned     hold_from;  // first burst that hold_reads holds

  // next address of a buffer written as one stream in address order
  longint unsigned next_write;

  function bit contains(longint unsigned address);
    return address >= base && address < base + 64'(size);
  endfunction

  function int unsigned reads_open();
    return reads_issued - reads_done;
  endfunction
endclass

// ============================================================================
// Memory behind the AXI4 slave
// ============================================================================
class bxb_tb_memory;
  byte unsigned    bytes[longint unsigned];
  bxb_tb_region    regions                 [$];
  longint unsigned next_free;
  bxb_tb_rng       rng;

  // traffic profile of the slave
  string           profile;
  int unsigned     ar_ready_pct;
  int unsigned     r_valid_pct;
  int unsigned     aw_ready_pct;
  int unsigned     w_ready_pct;
  int unsigned     b_valid_pct;
  int unsigned     latency_min;
  int unsigned     latency_max;
  int unsigned     response_max;
  int unsigned     interleave_pct;

  // descriptor read addresses in issue order, taken by the scoreboard
  longint unsigned desc_reads              [$];

  // cycles of completion record write responses
  longint unsigned cpl_cycles              [$];

  // times of descriptor read handshakes and completion record responses,
  // kept for the ordering and interrupt checks
  longint unsigned desc_read_address       [$];
  time             desc_read_time          [$];
  time             cpl_ok_time             [$];
  time             cpl_err_time            [$];

  // cycle of the last AW of a completion record, by its address
  longint unsigned cpl_aw_cycle            [longint unsigned];

  // write bursts in flight by AXI ID, and the most seen on the symbol output
  int unsigned     writes_open             [16];
  int unsigned     sym_open_max;

  int unsigned     errors;
  string           error_log               [$];

  function new(int unsigned seed);
    rng       = new(seed ^ 32'h6d65_6d00);
    next_free = 64'h0000_0001_7fff_c000;
    set_profile("random");
  endfunction

  function void fail(string what);
    errors++;
    if (error_log.size() < 20) error_log.push_back(what);
    $display("ERROR %0t memory: %s", $time, what);
  endfunction

  // Slave profiles: ready and valid rates in percent, latency in cycles
  function void set_profile(string name);
    profile = name;
    case (name)
      "fast": begin
        ar_ready_pct = 100;
        r_valid_pct = 100;
        aw_ready_pct = 100;
        w_ready_pct = 100;
        b_valid_pct = 100;
        latency_min = 2;
        latency_max = 4;
        response_max = 3;
        interleave_pct = 0;
      end
      "fixed": begin
        ar_ready_pct = 100;
        r_valid_pct = 100;
        aw_ready_pct = 100;
        w_ready_pct = 100;
        b_valid_pct = 100;
        latency_min = 2;
        latency_max = 2;
        response_max = 1;
        interleave_pct = 0;
      end
      "slow": begin
        ar_ready_pct = 30;
        r_valid_pct = 40;
        aw_ready_pct = 30;
        w_ready_pct = 40;
        b_valid_pct = 40;
        latency_min = 40;
        latency_max = 250;
        response_max = 126;
        interleave_pct = 30;
      end
      default: begin
        ar_ready_pct = 70;
        r_valid_pct = 75;
        aw_ready_pct = 70;
        w_ready_pct = 75;
        b_valid_pct = 75;
        latency_min = 2;
        latency_max = 40;
        response_max = 21;
        interleave_pct = 20;
      end
    endcase
  endfunction

  // ==========================================================================
  // Buffers
  // ==========================================================================

  // Buffers start on random 16-byte offsets so that bursts often meet a
  // 4 KB boundary, and lie above 4 GB so that the upper address bits count.
  function bxb_tb_region alloc(bxb_tb_kind_e kind, int unsigned length, string name,
                               int unsigned align = 16);
    bxb_tb_region region = new();
    longint unsigned base = next_free + 64'(rng.range(0, 200) * 16);
    base            = (base + 64'(align) - 1) & ~64'(align - 1);
    region.name     = name;
    region.kind     = kind;
    region.base     = base;
    region.length   = length;
    region.size     = (length + 15) & ~32'd15;
    region.readable = kind inside {KIND_DESC, KIND_LLR, KIND_SOFT_IN, KIND_INFO, KIND_INPLACE};
    region.writable = kind inside {KIND_SOFT_OUT, KIND_DEC, KIND_CPL, KIND_CW, KIND_INPLACE,
                                   KIND_SYM};
    region.next_write = base;
    region.ring     = -1;
    next_free       = base + 64'(region.size);
    regions.push_back(region);
    return region;
  endfunction

  // A buffer with guard bytes on both sides that lie in no buffer, so any
  // burst into them fails and any byte written there is seen
  function bxb_tb_region alloc_guarded(bxb_tb_kind_e kind, int unsigned length, string name,
                                       byte unsigned guard);
    bxb_tb_region region;
    next_free += 64'(SYM_GUARD_BYTES);
    region = alloc(kind, length, name);
    fill(region.base - 64'(SYM_GUARD_BYTES), SYM_GUARD_BYTES, guard);
    fill(region.base + 64'(region.size), SYM_GUARD_BYTES, guard);
    next_free = region.base + 64'(region.size + SYM_GUARD_BYTES);
    return region;
  endfunction

  function bxb_tb_region find(longint unsigned address);
    for (int i = regions.size() - 1; i >= 0; i--) begin
      if (regions[i].contains(address)) return regions[i];
    end
    return null;
  endfunction

  function void forget_all();
    regions.delete();
    desc_reads.delete();
  endfunction

  // ==========================================================================
  // Byte access
  // ==========================================================================
  function byte unsigned read_byte(longint unsigned address);
    return bytes.exists(address) ? bytes[address] : 8'h00;
  endfunction

  function void write_byte(longint unsigned address, byte unsigned value);
    bytes[address] = value;
  endfunction

  function void fill(longint unsigned address, int unsigned length, byte unsigned value);
    for (int unsigned i = 0; i < length; i++) bytes[address+64'(i)] = value;
  endfunction

  function void load(longint unsigned address, byte unsigned data[]);
    foreach (data[i]) bytes[address+64'(i)] = data[i];
  endfunction

  function void dump(longint unsigned address, int unsigned length, ref byte unsigned data[]);
    data = new[length];
    foreach (data[i]) data[i] = read_byte(address + 64'(i));
  endfunction

  function bit [31:0] read32(longint unsigned address);
    return {
      read_byte(address + 64'(3)),
      read_byte(address + 64'(2)),
      read_byte(address + 64'(1)),
      read_byte(address)
    };
  endfunction

  function void write32(longint unsigned address, bit [31:0] value);
    for (int i = 0; i < 4; i++) bytes[address+64'(i)] = value[8*i+:8];
  endfunction

  function void write64(longint unsigned address, bit [63:0] value);
    for (int i = 0; i < 8; i++) bytes[address+64'(i)] = value[8*i+:8];
  endfunction
endclass
