TESTS += enc_basic
enc_basic_TB   := dv/unit/enc/tb.f
enc_basic_TOP  := tb_brc_enc
enc_basic_C    := dv/model/brc_model.c
enc_basic_ARGS := +seed=1 +test=basic +words=60

TESTS += enc_backpressure
enc_backpressure_TB   := dv/unit/enc/tb.f
enc_backpressure_TOP  := tb_brc_enc
enc_backpressure_C    := dv/model/brc_model.c
enc_backpressure_ARGS := +seed=2 +test=backpressure +words=60

TESTS += enc_shapes
enc_shapes_TB   := dv/unit/enc/tb.f
enc_shapes_TOP  := tb_brc_enc
enc_shapes_C    := dv/model/brc_model.c
enc_shapes_ARGS := +seed=3 +test=shapes +words=80
