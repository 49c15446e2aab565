+define+BXB_TB_REDUCED
-f dv/unit/msgmem/msgmem.f
