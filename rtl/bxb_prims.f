rtl/bxb_rst_sync.sv
rtl/bxb_clk_gate.sv
rtl/bxb_ram_pkg.sv
rtl/bxb_ram_1r1w.sv
rtl/bxb_ram_sp.sv
rtl/bxb_fifo.sv
rtl/bxb_skid.sv
