// ============================================================================
// bxb_cnp_ring.sv : entry-addressed message ring of one CNP lane
// ============================================================================

module bxb_cnp_ring
  import bxb_pkg::*;
#(
    parameter  cfg_t        CFG        = CFG_DEFAULT,
    parameter  int unsigned SLOTS      = CNP_CHECKS,
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned DEPTH_MAX  = CNP_ENTRIES,
    parameter  int unsigned WRITERS    = 2,
    localparam int unsigned NM_MAX     = CFG.nm_max,
    localparam int unsigned SLOT_W     = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int unsigned IDX_W      = $clog2(NM_MAX),
    localparam int unsigned BEATS      = (NM_MAX + BEAT_ENTRIES - 1) / BEAT_ENTRIES,
    localparam int unsigned BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic              clear_valid,
    input logic [SLOT_W-1:0] clear_slot,

    input logic                       beat_valid,
    input logic      [    SLOT_W-1:0] beat_slot,
    input logic      [CNP_ADDR_W-1:0] beat_addr,
    input logic      [BEAT_IDX_W-1:0] beat_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // The first flag is implied by the beat index
    input msg_beat_t                  beat,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                    wr_valid [WRITERS],
    input logic   [    SLOT_W-1:0] wr_slot  [WRITERS],
    input logic   [CNP_ADDR_W-1:0] wr_addr  [WRITERS],
    input logic   [     IDX_W-1:0] wr_index [WRITERS],
    input entry_t                  wr_entry [WRITERS],
    input logic                    fin_valid[WRITERS],
    input logic   [    SLOT_W-1:0] fin_slot [WRITERS],
    input count_t                  fin_count[WRITERS],

    output ldr_t   ldr       [DEPTH_MAX],
    output sym_t   sym       [DEPTH_MAX],
    output count_t count     [    SLOTS],
    output logic   done      [    SLOTS],
    output count_t count_next[    SLOTS],
    output logic   done_next [    SLOTS]
);

  // ==========================================================================
  // Build limits
  // ==========================================================================
  if (DEPTH % 32 != 0 || DEPTH > DEPTH_MAX || DEPTH > 2 ** CNP_ADDR_W) begin : g_bad_depth
    $error("bxb_cnp_ring: depth %0d not a multiple of 32 up to %0d", DEPTH, DEPTH_MAX);
  end

  // ==========================================================================
  // Entries
  // ==========================================================================
  // LDRs and symbols sit in separate arrays, so the extraction loop of a
  // step reads only the narrow one. Every row of 16 entries has its own
  // clock gate, open in the cycles that write one of its entries. A gate for
  // each entry took too long in the simulator of the decoder-core tests.
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned LOW_W = $clog2(BEAT_ENTRIES);
  localparam int unsigned ROWS = DEPTH / BEAT_ENTRIES;

  entry_t                    rotated      [BEAT_ENTRIES];
  logic   [BEAT_ENTRIES-1:0] beat_keep;
  logic   [BEAT_ENTRIES-1:0] rotated_keep;

  // Entries past the count would land in the next block
  always_comb begin
    for (int e = 0; e < BEAT_ENTRIES; e++) begin
      beat_keep[e] = !beat.last || (32'(beat_index) * BEAT_ENTRIES + e < 32'(beat.count));
    end
  end

  // The beat turned so that entry e lands at ring entry beat_addr + e. The
  // kept entries of a beat never pass the end of its row of 16, because a
  // block of fewer entries starts at a multiple of its size.
  always_comb begin
    for (int e = 0; e < BEAT_ENTRIES; e++) begin
      rotated[e] = beat.entries[LOW_W'(e)-LOW_W'(beat_addr)];
      rotated_keep[e] = beat_keep[LOW_W'(e)-LOW_W'(beat_addr)] && (LOW_W'(e) >= LOW_W'(beat_addr));
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic   [BEAT_ENTRIES-1:0] write;
    entry_t                    data    [BEAT_ENTRIES];
    logic                      clk_row;
    ldr_t                      ldr_q   [BEAT_ENTRIES];
    sym_t                      sym_q   [BEAT_ENTRIES];

    always_comb begin
      for (int e = 0; e < BEAT_ENTRIES; e++) begin
        write[e] = beat_valid && (32'(beat_addr >> LOW_W) == r) && rotated_keep[e];
        data[e]  = rotated[e];
        for (int w = 0; w < WRITERS; w++) begin
          if (wr_valid[w] && (AW'(wr_addr[w]) == AW'(r * BEAT_ENTRIES + e))) begin
            write[e] = 1'b1;
            data[e]  = wr_entry[w];
          end
        end
      end
    end

    bxb_clk_gate u_gate (
        .clk        (clk),
        .enable     (|write),
        .test_enable(1'b0),
        .clk_gated  (clk_row)
    );

    always_ff @(posedge clk_row) begin
      for (int e = 0; e < BEAT_ENTRIES; e++) begin
        if (write[e]) begin
          ldr_q[e] <= data[e].ldr;
          sym_q[e] <= data[e].sym;
        end
      end
    end

    for (genvar e = 0; e < BEAT_ENTRIES; e++) begin : g_out
      assign ldr[r*BEAT_ENTRIES+e] = ldr_q[e];
      assign sym[r*BEAT_ENTRIES+e] = sym_q[e];
    end
  end

  for (genvar e = DEPTH; e < DEPTH_MAX; e++) begin : g_none
    assign ldr[e] = '0;
    assign sym[e] = '0;
  end

  // ==========================================================================
  // Fill level and completion
  // ==========================================================================
  // A slot is cleared when its check arrives; writes of that cycle win. The
  // next state is an output, so a reader can keep a registered copy.
  always_comb begin
    count_next = count;
    done_next  = done;
    if (clear_valid) begin
      count_next[clear_slot] = '0;
      done_next[clear_slot]  = 1'b0;
    end
    for (int w = 0; w < WRITERS; w++) begin
      if (wr_valid[w]) begin
        count_next[wr_slot[w]] = COUNT_W'(wr_index[w]) + 1'b1;
      end
      if (fin_valid[w]) begin
        count_next[fin_slot[w]] = fin_count[w];
        done_next[fin_slot[w]]  = 1'b1;
      end
    end
    if (beat_valid) begin
      count_next[beat_slot] = beat.last ? beat.count : COUNT_W'((32'(beat_index) + 1) * BEAT_ENTRIES);
      done_next[beat_slot] = beat.last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        count[s] <= '0;
        done[s]  <= 1'b0;
      end
    end else begin
      count <= count_next;
      done  <= done_next;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  for (genvar w = 0; w < WRITERS; w++) begin : g_writer_checks
    a_addr_range :
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid[w] |-> 32'(wr_addr[w]) < DEPTH)
    else $error("bxb_cnp_ring: write address past the ring");

    a_write_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[w] && !(clear_valid && clear_slot == wr_slot[w])
        |-> (COUNT_W'(wr_index[w]) == count[wr_slot[w]]) && !done[wr_slot[w]])
    else $error("bxb_cnp_ring: entry written out of order or into a complete message");

    a_write_after_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[w] && clear_valid && (clear_slot == wr_slot[w]) |-> (wr_index[w] == '0))
    else $error("bxb_cnp_ring: message of a new check written before its arrival");

    a_one_writer :
    assert property (@(posedge clk) disable iff (!rst_n) !(wr_valid[w] && beat_valid))
    else $error("bxb_cnp_ring: step and input write one ring");

    for (genvar v = w + 1; v < WRITERS; v++) begin : g_pair
      a_writers_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_valid[w] && wr_valid[v] |-> (wr_slot[w] != wr_slot[v]))
      else $error("bxb_cnp_ring: two writers on one check");
    end
  end

  a_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> 32'(beat_addr) + (beat.last ? 32'(beat.count) % BEAT_ENTRIES : 0) <= DEPTH)
  else $error("bxb_cnp_ring: beat past the ring");

  a_beat_in_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> 32'(beat_addr) % BEAT_ENTRIES
                   + (beat.last ? 32'(beat.count) - 32'(beat_index) * BEAT_ENTRIES : BEAT_ENTRIES)
                   <= BEAT_ENTRIES)
  else $error("bxb_cnp_ring: beat entries across a row of %0d", BEAT_ENTRIES);

  a_beat_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !(clear_valid && clear_slot == beat_slot)
      |-> !done[beat_slot] && (count[beat_slot] == COUNT_W'(32'(beat_index) * BEAT_ENTRIES)))
  else $error("bxb_cnp_ring: beat written into a complete message");

  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat.last |-> (beat.count >= COUNT_W'(1))
                               && (32'(beat.count) <= NM_MAX))
  else $error("bxb_cnp_ring: message count out of range");

  // Every beat before the last is counted as 16 entries, so a count that
  // ends before the last beat names entries that were never written
  a_beat_count_in_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat.last |-> (32'(beat.count) > 32'(beat_index) * BEAT_ENTRIES)
                               && (32'(beat.count) <= (32'(beat_index) + 1) * BEAT_ENTRIES))
  else $error("bxb_cnp_ring: message count does not end in its last beat");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
