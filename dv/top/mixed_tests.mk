# Scenarios across features: APPLY and reset under encoder and decoder traffic, combining of
# short codes and words, reset with combine slots in use, long random traffic

TOP_MIXED_TESTS := mixed_apply mixed_reset mixed_combine_short mixed_slot_reset mixed_random
$(foreach t,$(TOP_MIXED_TESTS),$(eval $(call TOP_TEST,$(t),1)))

# Second seed of the random scenario
$(eval $(call TOP_TEST_AS,top_mixed_random_s2,mixed_random,2,full))

# Hard-only builds, and combining where the build has it
$(foreach b,hard hardnc,$(foreach t,mixed_apply mixed_reset mixed_random,$(eval $(call TOP_TEST_AS,top_$(t)_$(b),$(t),1,$(b)))))
$(foreach t,mixed_combine_short mixed_slot_reset,$(eval $(call TOP_TEST_AS,top_$(t)_hard,$(t),1,hard)))
