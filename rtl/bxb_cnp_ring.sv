// ============================================================================
// bxb_cnp_ring.sv : per-check message slots of one CNP array
// ============================================================================

module bxb_cnp_ring
  import bxb_pkg::*;
#(
    parameter  cfg_t        CFG        = CFG_DEFAULT,
    parameter  int unsigned SLOTS      = CNP_CHECKS,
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
    input logic      [BEAT_IDX_W-1:0] beat_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // The first flag is implied by the beat index
    input msg_beat_t                  beat,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                wr_valid [WRITERS],
    input logic   [SLOT_W-1:0] wr_slot  [WRITERS],
    input logic   [ IDX_W-1:0] wr_index [WRITERS],
    input entry_t              wr_entry [WRITERS],
    input logic                fin_valid[WRITERS],
    input logic   [SLOT_W-1:0] fin_slot [WRITERS],
    input count_t              fin_count[WRITERS],

    output entry_t [NM_MAX-1:0] entries   [SLOTS],
    output count_t              count     [SLOTS],
    output logic                done      [SLOTS],
    output count_t              count_next[SLOTS],
    output logic                done_next [SLOTS]
);

  // ==========================================================================
  // Entries
  // ==========================================================================
  always_ff @(posedge clk) begin
    for (int w = 0; w < WRITERS; w++) begin
      if (wr_valid[w]) begin
        entries[wr_slot[w]][wr_index[w]] <= wr_entry[w];
      end
    end
    if (beat_valid) begin
      for (int e = 0; e < BEAT_ENTRIES; e++) begin
        if (32'(beat_index) * BEAT_ENTRIES + e < NM_MAX) begin
          entries[beat_slot][(32'(beat_index)*BEAT_ENTRIES+e)%NM_MAX] <= beat.entries[e];
        end
      end
    end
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
    a_write_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[w] && !(clear_valid && clear_slot == wr_slot[w])
        |-> (COUNT_W'(wr_index[w]) == count[wr_slot[w]]) && !done[wr_slot[w]])
    else $error("bxb_cnp_ring: entry written out of order or into a complete message");

    a_write_after_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[w] && clear_valid && (clear_slot == wr_slot[w]) |-> (wr_index[w] == '0))
    else $error("bxb_cnp_ring: live entry overwritten by a new check");

    for (genvar v = w + 1; v < WRITERS; v++) begin : g_pair
      a_writers_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_valid[w] && wr_valid[v] |-> (wr_slot[w] != wr_slot[v]))
      else $error("bxb_cnp_ring: two writers on one slot");
    end
  end

  a_beat_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !(clear_valid && clear_slot == beat_slot)
      |-> !done[beat_slot] && (count[beat_slot] == COUNT_W'(32'(beat_index) * BEAT_ENTRIES)))
  else $error("bxb_cnp_ring: beat written over a live message");

  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat.last |-> (beat.count >= COUNT_W'(1))
                               && (32'(beat.count) <= NM_MAX))
  else $error("bxb_cnp_ring: message count out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
