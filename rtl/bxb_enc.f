rtl/bxb_pkg.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_sched_pkg.sv
rtl/bxb_enc_pkg.sv
rtl/bxb_ram_pkg.sv
rtl/bxb_ram_1r1w.sv
rtl/bxb_fifo.sv
rtl/bxb_enc_rows.sv
rtl/bxb_enc_pass1.sv
rtl/bxb_enc_solve.sv
rtl/bxb_enc_emit.sv
rtl/bxb_enc.sv
