# Encoder scenarios

TOP_ENC_TESTS := enc_profiles enc_b2b enc_backpressure enc_apply enc_length enc_reset_first \
                 enc_loop
$(foreach t,$(TOP_ENC_TESTS),$(eval $(call TOP_TEST,$(t),1)))

# Hard-only builds
$(eval $(call TOP_TEST_AS,top_enc_b2b_hard,enc_b2b,1,hard))
$(eval $(call TOP_TEST_AS,top_enc_b2b_hardnc,enc_b2b,1,hardnc))

# Second seed of the random backpressure scenario
$(eval $(call TOP_TEST_AS,top_enc_backpressure_s2,enc_backpressure,2,full))
