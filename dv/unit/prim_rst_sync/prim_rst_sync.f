rtl/bxb_rst_sync.sv
dv/unit/prim_rst_sync/tb_prim_rst_sync.sv
