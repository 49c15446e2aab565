+define+BXB_ASAP7_MACROS
+define+TB_EXPECT_MACROS
+define+TB_RAM_AHEAD
+define+TB_RAM_LATE
+define+TB_RAM_WIDTH=70
+define+TB_RAM_DEPTH=1100
+define+TB_RAM_GROUP_ROWS=4
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/bxb_ram_pkg.sv
rtl/bxb_ram_1r1w.sv
dv/unit/prim_ram_1r1w/tb_prim_ram_1r1w.sv
