rtl/bxb_pkg.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_cnp_pkg.sv
rtl/bxb_offset_table_pkg.sv
rtl/bxb_host_pkg.sv
rtl/bxb_sched_pkg.sv
rtl/bxb_enc_pkg.sv
rtl/bxb_rst_sync.sv
rtl/bxb_clk_gate.sv
rtl/bxb_ram_pkg.sv
rtl/bxb_ram_1r1w.sv
rtl/bxb_fifo.sv
rtl/bxb_skid.sv
rtl/bxb_dma_arb.sv
rtl/bxb_dma_split.sv
rtl/bxb_dma_issue.sv
rtl/bxb_dma_rd.sv
rtl/bxb_dma_wr.sv
rtl/bxb_dma.sv
rtl/bxb_codetab_enc.sv
rtl/bxb_codetab_slot.sv
rtl/bxb_codetab_rows.sv
rtl/bxb_codetab.sv
rtl/bxb_regs_fetch.sv
rtl/bxb_regs_check.sv
rtl/bxb_regs_cpl.sv
rtl/bxb_regs_jobs.sv
rtl/bxb_regs_axil.sv
rtl/bxb_regs.sv
rtl/bxb_ratemat_unpack.sv
rtl/bxb_ratemat_pack.sv
rtl/bxb_ratemat.sv
rtl/bxb_vnu_sortnet.sv
rtl/bxb_intrinsic_lane.sv
rtl/bxb_intrinsic.sv
rtl/bxb_ecn.sv
rtl/bxb_cnp_ring.sv
rtl/bxb_cnp_dec.sv
rtl/bxb_cnp_port.sv
rtl/bxb_cnp_front.sv
rtl/bxb_cnp_beat.sv
rtl/bxb_cnp_lane.sv
rtl/bxb_cnp_ctl.sv
rtl/bxb_cnp.sv
rtl/bxb_vnu_lane.sv
rtl/bxb_vnu_tags.sv
rtl/bxb_vnu.sv
rtl/bxb_perm_shift.sv
rtl/bxb_perm_matrix.sv
rtl/bxb_perm.sv
rtl/bxb_msgmem.sv
rtl/bxb_sched_table.sv
rtl/bxb_sched_hazard.sv
rtl/bxb_sched_soft.sv
rtl/bxb_sched_issue.sv
rtl/bxb_sched_write.sv
rtl/bxb_sched_synd.sv
rtl/bxb_sched_frame.sv
rtl/bxb_sched_sym.sv
rtl/bxb_sched_out.sv
rtl/bxb_sched.sv
rtl/bxb_dec_path.sv
rtl/bxb_dec.sv
rtl/bxb_load.sv
rtl/bxb_enc_rows.sv
rtl/bxb_enc_pass1.sv
rtl/bxb_enc_solve.sv
rtl/bxb_enc_emit.sv
rtl/bxb_enc.sv
rtl/bxb_top.sv
