# Soft traffic of four mixed profiles

$(eval $(call TOP_TEST_AS,top_soft_finish_mixed_s4,soft_finish_mixed,4,full))
$(eval $(call TOP_TEST_AS,top_soft_finish_sharp_s37,soft_finish_sharp,37,full))
