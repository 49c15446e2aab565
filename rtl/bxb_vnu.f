rtl/bxb_pkg.sv
rtl/bxb_gf_tables_pkg.sv
rtl/bxb_clk_gate.sv
rtl/bxb_vnu_sortnet.sv
rtl/bxb_vnu_lane.sv
rtl/bxb_vnu_tags.sv
rtl/bxb_vnu.sv
