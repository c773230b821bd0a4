# Second soft engine scenarios

TOP_ENGINE_TESTS := engine_saturate engine_latency engine_out_of_order engine_same_cycle \
                    engine_expire_ten engine_dr35_corr engine_dr35_idle engine_reset_mid \
                    engine_abort_commit
$(foreach t,$(TOP_ENGINE_TESTS),$(eval $(call TOP_TEST,$(t),1)))

# One-engine build, whose figures stand beside the two-engine ones
$(foreach t,engine_saturate engine_expire_ten,$(eval $(call TOP_TEST_AS,top_$(t)_one,$(t),1,one)))
