+define+BXB_ASAP7_MACROS
+define+TB_EXPECT_MACROS
+define+TB_RAM_WIDTH=64
+define+TB_RAM_DEPTH=512
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_64x21.sv
rtl/macros/fakeram7_64x25.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_64x28.sv
rtl/bxb_ram_pkg.sv
rtl/bxb_ram_sp.sv
dv/unit/prim_ram_sp/tb_prim_ram_sp.sv
