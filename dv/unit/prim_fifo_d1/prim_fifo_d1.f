+define+TB_FIFO_DEPTH=1
rtl/bxb_fifo.sv
dv/unit/prim_fifo/tb_prim_fifo.sv
