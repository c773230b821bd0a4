# Combining scenarios

TOP_COMBINE_TESTS := combine_two_reads combine_saturate combine_mismatch combine_race \
                     combine_two_armed combine_all_busy combine_reset combine_soft_autofree
$(foreach t,$(TOP_COMBINE_TESTS),$(eval $(call TOP_TEST,$(t),1)))

# Combining on the hard path alone
TOP_COMBINE_HARD_TESTS := combine_two_reads combine_saturate
define TOP_COMBINE_HARD_TEST
TESTS += top_$(1)_hard
top_$(1)_hard_TB := dv/top/tb.f
top_$(1)_hard_TOP := tb_brc_top
top_$(1)_hard_ARGS := +test=$(1) +seed=1
top_$(1)_hard_C := dv/model/brc_model.c
top_$(1)_hard_BUILD := hard
endef
$(foreach t,$(TOP_COMBINE_HARD_TESTS),$(eval $(call TOP_COMBINE_HARD_TEST,$(t))))
