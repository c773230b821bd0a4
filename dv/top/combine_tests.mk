# Combining scenarios

TOP_COMBINE_TESTS := combine_two_reads combine_saturate combine_mismatch combine_race \
                     combine_two_armed combine_all_busy combine_reset combine_soft_autofree
$(foreach t,$(TOP_COMBINE_TESTS),$(eval $(call TOP_TEST,$(t),1)))

# Combining on the hard path alone
$(foreach t,combine_two_reads combine_saturate,$(eval $(call TOP_TEST_AS,top_$(t)_hard,$(t),1,hard)))
