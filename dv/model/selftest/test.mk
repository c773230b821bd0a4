TESTS += model_selftest
model_selftest_TB   := dv/model/selftest/tb.f
model_selftest_TOP  := tb_brc_model_selftest
model_selftest_ARGS := +seed=1
model_selftest_C    := dv/model/brc_model.c
