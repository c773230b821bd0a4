# Soft traffic of four mixed profiles

$(eval $(call TOP_TEST_AS,top_soft_finish_mixed_s4,soft_finish_mixed,4,full))
$(eval $(call TOP_TEST_AS,top_soft_finish_sharp_s37,soft_finish_sharp,37,full))

# Mixed codes on one engine at the two open cases of the admission estimate, in both engine
# builds
$(foreach t,soft_finish_psel soft_finish_prep,$(eval $(call TOP_TEST,$(t),1)))
$(foreach t,soft_finish_psel soft_finish_prep,$(eval $(call TOP_TEST_AS,top_$(t)_one,$(t),1,one)))
