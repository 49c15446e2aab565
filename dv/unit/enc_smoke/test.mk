UNIT_TESTS += enc_smoke
enc_smoke_TOP      := tb_enc_smoke
enc_smoke_SEEDS    := 1 2
enc_smoke_PLUSARGS  = +stall=$(if $(filter 2,$(2)),30,0)
