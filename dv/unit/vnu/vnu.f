rtl/bxb_pkg.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_vnu_sortnet.sv
rtl/bxb_vnu_lane.sv
rtl/bxb_vnu_tags.sv
rtl/bxb_vnu.sv
dv/unit/intrinsic/tb_intrinsic_ref_pkg.sv
dv/unit/vnu/tb_vnu.sv
