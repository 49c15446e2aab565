-f rtl/bxb_top.f
-f dv/tb/tb.f
