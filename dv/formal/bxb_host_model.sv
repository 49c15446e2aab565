// ============================================================================
// bxb_host_model.sv : host side of the ring proofs
// ============================================================================

module bxb_host_model
  import bxb_pkg::*;
  import bxb_host_pkg::*;
#(
    parameter ring_log2_t RING0_LOG2 = 2,
    parameter ring_log2_t RING1_LOG2 = 1,
    parameter ring_log2_t CQ_LOG2    = 2
) (
    input logic clk,
    input logic rst_n,
    input logic started,

    // Host requests
    input logic [RINGS-1:0] ring_enable,
    input logic [     63:0] ring_base       [RINGS],
    input logic [RINGS-1:0] post,
    input logic [RINGS-1:0] consume,
    input logic             cq_consume,
    input logic [     63:0] cq_base,
    input logic [RINGS-1:0] clear_request,
    input logic             cq_clear_request,

    // Consume rule and busy state
    input logic      [RINGS-1:0] consume_allowed,
    input logic      [RINGS-1:0] ring_busy,
    input logic                  any_busy,
    input ring_idx_t             cq_prod,

    // Host state
    output ring_log2_t             ring_log2     [RINGS],
    output ring_idx_t              ring_prod     [RINGS],
    output ring_idx_t              host_cons     [RINGS],
    output ring_idx_t              cq_cons,
    output logic       [RINGS-1:0] ring_clear,
    output logic                   cq_clear,
    output logic       [     63:0] ring_base_held[RINGS],
    output logic       [     63:0] cq_base_held
);

  assign ring_log2[0] = RING0_LOG2;
  assign ring_log2[1] = RING1_LOG2;

  // Size writes reach the units only where the interface accepts them: a
  // ring while it is stopped and holds no job in flight, the completion ring
  // while both are stopped and no job is in flight. Any other size write is
  // refused and has no effect. A clear keeps the ring size.
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_clear
    assign ring_clear[ring] = clear_request[ring] && !ring_enable[ring] && !ring_busy[ring];
  end
  assign cq_clear = cq_clear_request && (ring_enable == '0) && !any_busy;

  // Bases are set before the rings are enabled and then kept
  always_ff @(posedge clk) begin
    if (!started) begin
      ring_base_held <= ring_base;
      cq_base_held   <= cq_base;
    end
  end

  // The host posts a slot only while the ring has a free slot past its own
  // consumer copy. When it may take a slot back is the wrapper's rule.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_cons <= '0;
      for (int ring = 0; ring < RINGS; ring++) begin
        ring_prod[ring] <= '0;
        host_cons[ring] <= '0;
      end
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (ring_clear[ring]) begin
          ring_prod[ring] <= '0;
          host_cons[ring] <= '0;
        end else begin
          if (post[ring] && (((ring_prod[ring] + 1'b1) & ring_mask(
                  ring_log2[ring]
              )) != host_cons[ring])) begin
            ring_prod[ring] <= (ring_prod[ring] + 1'b1) & ring_mask(ring_log2[ring]);
          end
          if (consume[ring] && consume_allowed[ring]) begin
            host_cons[ring] <= (host_cons[ring] + 1'b1) & ring_mask(ring_log2[ring]);
          end
        end
      end
      if (cq_clear) begin
        cq_cons <= '0;
      end else if (cq_consume && (cq_cons != cq_prod)) begin
        cq_cons <= (cq_cons + 1'b1) & ring_mask(CQ_LOG2);
      end
    end
  end

endmodule
