# Register map, slot command, interrupt and reset scenarios

TOP_REG_TESTS := reg_map reg_slot_cmds reg_irq_soft reg_reset_first reg_dr12 reg_dr11
$(foreach t,$(TOP_REG_TESTS),$(eval $(call TOP_TEST,$(t),1)))

# The same scenarios in the hard-only builds, named top_<scenario>_<build>
$(foreach b,hard hardnc,$(foreach t,reg_map reg_reset_first,$(eval $(call TOP_TEST_AS,top_$(t)_$(b),$(t),1,$(b)))))
$(foreach t,reg_slot_cmds reg_dr11,$(eval $(call TOP_TEST_AS,top_$(t)_hard,$(t),1,hard)))
