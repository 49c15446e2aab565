// ============================================================================
// bxb_regs_bind.sv : ring rules bound into the fetch and completion units
// ============================================================================

bind bxb_regs_fetch bxb_regs_fetch_checker u_fetch_checker (.*);

bind bxb_regs_cpl bxb_regs_cpl_checker u_cpl_checker (.*);

bind bxb_regs_jobs bxb_regs_jobs_checker #(
    .JOBS       (JOBS),
    .dma_wdata_t(dma_wdata_t)
) u_jobs_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ring_log2     (ring_log2),
    .ring_clear    (ring_clear),
    .ring_prod     (ring_prod),
    .ring_cons     (ring_cons),
    .fetch_idx     (fetch_idx),
    .alloc         (alloc),
    .alloc_ring    (alloc_ring),
    .alloc_slot    (alloc_slot),
    .seq_alloc     (seq_alloc),
    .retired       (cpl_ok),
    .retire_ring   (rob_ring[retire_idx]),
    .retire_slot   (rob_slot[retire_idx]),
    .retire_seq    (rob_seq[retire_idx]),
    .cpl_data_valid(cpl_data_valid),
    .cpl_data      (cpl_data),
    .live          (rob_live)
);
