// ============================================================================
// bxb_regs_bind.sv : ring rules bound into the fetch and completion units
// ============================================================================

bind bxb_regs_fetch bxb_regs_fetch_checker u_fetch_checker (.*);

bind bxb_regs_cpl bxb_regs_cpl_checker u_cpl_checker (.*);
