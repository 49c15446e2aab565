UNIT_TESTS += enc_smoke
enc_smoke_TOP      := tb_enc_smoke
enc_smoke_SEEDS    := 1 2 3 4 5
# Per seed: reference code without stalls, then stalls, faults and other fields
enc_smoke_ARGS_1   := +code=dv/tests/cases/ref_gf64_n384.code
enc_smoke_ARGS_2   := +code=dv/tests/cases/ref_gf64_n384.code +stall=30 +faults=15 +jobs=24
enc_smoke_ARGS_3   := +code=dv/tests/cases/gf64_dv3_z16_n192.code +stall=20 +faults=15 +jobs=24
enc_smoke_ARGS_4   := +code=dv/tests/cases/gf256_z48_n576.code +stall=20 +faults=10
enc_smoke_ARGS_5   := +code=dv/tests/cases/gf16_z16_n64.code +stall=20 +faults=15 +jobs=24
enc_smoke_PLUSARGS  = $(enc_smoke_ARGS_$(2))
