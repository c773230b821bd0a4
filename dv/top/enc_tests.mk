# Encoder scenarios

TOP_ENC_TESTS := enc_profiles enc_b2b enc_backpressure enc_apply enc_length enc_reset_first \
                 enc_loop
$(foreach t,$(TOP_ENC_TESTS),$(eval $(call TOP_TEST,$(t),1)))

# Hard-only builds
TESTS += top_enc_b2b_hard top_enc_b2b_hardnc
top_enc_b2b_hard_TB := dv/top/tb.f
top_enc_b2b_hard_TOP := tb_brc_top
top_enc_b2b_hard_ARGS := +test=enc_b2b +seed=1
top_enc_b2b_hard_C := dv/model/brc_model.c
top_enc_b2b_hard_BUILD := hard
top_enc_b2b_hardnc_TB := dv/top/tb.f
top_enc_b2b_hardnc_TOP := tb_brc_top
top_enc_b2b_hardnc_ARGS := +test=enc_b2b +seed=1
top_enc_b2b_hardnc_C := dv/model/brc_model.c
top_enc_b2b_hardnc_BUILD := hardnc

# Second seed of the random backpressure scenario
TESTS += top_enc_backpressure_s2
top_enc_backpressure_s2_TB := dv/top/tb.f
top_enc_backpressure_s2_TOP := tb_brc_top
top_enc_backpressure_s2_ARGS := +test=enc_backpressure +seed=2
top_enc_backpressure_s2_C := dv/model/brc_model.c
