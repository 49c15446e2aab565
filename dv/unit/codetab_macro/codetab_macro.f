+define+BXB_ASAP7_MACROS
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/ICGx1_ASAP7_75t_R.sv
rtl/bxb_pkg.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_sched_pkg.sv
rtl/bxb_enc_pkg.sv
rtl/bxb_host_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_ram_pkg.sv
rtl/bxb_ram_1r1w.sv
rtl/bxb_codetab_enc.sv
rtl/bxb_codetab_slot.sv
rtl/bxb_codetab_rows.sv
rtl/bxb_codetab.sv
dv/unit/codetab/tb_codetab.sv
