# Register map, slot command, interrupt and reset scenarios

TOP_REG_TESTS := reg_map reg_slot_cmds reg_irq_soft reg_reset_first reg_dr12 reg_dr12_wait reg_dr11 \
                 reg_engine_busy
$(foreach t,$(TOP_REG_TESTS),$(eval $(call TOP_TEST,$(t),1)))

# The same scenarios in the hard-only builds, named top_<scenario>_<build>
$(foreach b,hard hardnc,$(foreach t,reg_map reg_reset_first,$(eval $(call TOP_TEST_AS,top_$(t)_$(b),$(t),1,$(b)))))
$(foreach t,reg_slot_cmds reg_dr11,$(eval $(call TOP_TEST_AS,top_$(t)_hard,$(t),1,hard)))

# Engine busy bits with one soft engine
$(eval $(call TOP_TEST_AS,top_reg_engine_busy_one,reg_engine_busy,1,one))
