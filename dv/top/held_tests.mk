# Combined re-reads behind a held input row

$(eval $(call TOP_TEST_AS,top_combine_held_reread,combine_held_reread,1,full))
$(eval $(call TOP_TEST_AS,top_combine_held_reread_s2,combine_held_reread,2,full))
$(eval $(call TOP_TEST_AS,top_combine_held_reread_hard,combine_held_reread,1,hard))
$(eval $(call TOP_TEST_AS,top_combine_held_reread_hard_s2,combine_held_reread,2,hard))
