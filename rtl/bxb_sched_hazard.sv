// ============================================================================
// bxb_sched_hazard.sv : per-node pending bits between issue and write
// ============================================================================

module bxb_sched_hazard
  import bxb_pkg::*;
  import bxb_sched_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // Candidate group
    input  logic                  need_load,
    input  port_addr_t            need_addr  [CFG.ports],
    input  logic       [DC_W-1:0] need_dc,
    output logic                  conflict,
    // Issue and write slot
    input  logic                  set,
    input  logic                  clear_valid,
    input  port_addr_t            clear_addr,
    output logic                  empty
);

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned NODES = CFG.n_max / LANES;
  localparam int unsigned NODE_W = $clog2(NODES);

  logic [ NODES-1:0] pending       [LANES];
  logic [ NODES-1:0] need          [LANES];
  logic [NODE_W-1:0] clear_node    [LANES];
  logic [ LANES-1:0] bank_conflict;
  logic [ LANES-1:0] bank_busy;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the node fields of the placement matter here
  function automatic logic [SYMIDX_W-1:0] bank_node(input port_addr_t addr,
                                                    input int unsigned bank);
    return (32'(addr.wrap) <= bank) ? addr.node_upper : addr.node_lower;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < LANES; b++) begin : g_bank
    logic [NODES-1:0] need_next;
    logic [NODES-1:0] clear_mask;

    // Nodes of the candidate in this bank
    always_comb begin
      need_next = '0;
      for (int unsigned p = 0; p < CFG.ports; p++) begin
        if (32'(p) < 32'(need_dc)) begin
          need_next[NODE_W'(bank_node(need_addr[p], b))] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        need[b] <= '0;
      end else if (need_load) begin
        need[b] <= need_next;
      end
    end

    // Pending bits
    assign clear_node[b] = NODE_W'(bank_node(clear_addr, b));

    always_comb begin
      clear_mask = '0;
      if (clear_valid) begin
        clear_mask[clear_node[b]] = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending[b] <= '0;
      end else begin
        pending[b] <= (pending[b] & ~clear_mask) | (set ? need[b] : '0);
      end
    end

    assign bank_conflict[b] = |(need[b] & pending[b]);
    assign bank_busy[b]     = |pending[b];
  end

  assign conflict = |bank_conflict;
  assign empty    = ~|bank_busy;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Node of the write slot in every bank
  logic [LANES-1:0] clear_pending;
  logic [LANES-1:0] clear_needed;

  always_comb begin
    for (int unsigned b = 0; b < LANES; b++) begin
      clear_pending[b] = pending[b][clear_node[b]];
      clear_needed[b]  = need[b][clear_node[b]];
    end
  end

  // Sampling the reset in disable iff is not a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  a_clear_pending :
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |-> (&clear_pending))
  else $error("bxb_sched_hazard: banks %b clear a node that is not pending", ~clear_pending);

  a_set_clear_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (set && clear_valid) |-> !(|clear_needed))
  else $error("bxb_sched_hazard: banks %b set and clear one node at once", clear_needed);

  a_set_without_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) set |-> !conflict)
  else $error("bxb_sched_hazard: group issued onto a pending node");

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({need_load, set, clear_valid}))
  else $error("bxb_sched_hazard: unknown control");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
