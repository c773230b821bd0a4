# Threshold adaptation scenarios

TOP_ADAPT_TESTS := adapt_best_min adapt_best_max adapt_cliff adapt_apply_other adapt_apply_own \
                   adapt_apply_own_wait adapt_bound_irq adapt_empty_range adapt_two_profiles \
                   adapt_step_apply adapt_reset_mid adapt_regs
$(foreach t,$(TOP_ADAPT_TESTS),$(eval $(call TOP_TEST,$(t),1)))

# Hard-only builds
$(foreach b,hard hardnc,$(foreach t,adapt_regs adapt_best_min,$(eval $(call TOP_TEST_AS,top_$(t)_$(b),$(t),1,$(b)))))
