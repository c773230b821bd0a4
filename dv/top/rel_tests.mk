# Output reliability scenarios

TOP_REL_TESTS := rel_hard_classes rel_soft_mix rel_events rel_table_rewrite rel_regs
$(foreach t,$(TOP_REL_TESTS),$(eval $(call TOP_TEST,$(t),1)))

# Hard-only builds, without the soft parts
$(foreach b,hard hardnc,$(foreach t,rel_hard_classes rel_events rel_regs,$(eval $(call TOP_TEST_AS,top_$(t)_$(b),$(t),1,$(b)))))
