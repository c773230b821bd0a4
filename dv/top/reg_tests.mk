# Register map, slot command, interrupt and reset scenarios

TOP_REG_TESTS := reg_map reg_slot_cmds reg_irq_soft reg_reset_first reg_dr12 reg_dr11
$(foreach t,$(TOP_REG_TESTS),$(eval $(call TOP_TEST,$(t),1)))

# The same scenarios in the hard-only builds, named top_<test>_<build>
define TOP_REG_BUILD_TEST
TESTS += top_$(1)_$(2)
top_$(1)_$(2)_TB := dv/top/tb.f
top_$(1)_$(2)_TOP := tb_brc_top
top_$(1)_$(2)_ARGS := +test=$(1) +seed=1
top_$(1)_$(2)_C := dv/model/brc_model.c
top_$(1)_$(2)_BUILD := $(2)
endef

$(foreach b,hard hardnc,$(foreach t,reg_map reg_reset_first,$(eval $(call TOP_REG_BUILD_TEST,$(t),$(b)))))
$(foreach t,reg_slot_cmds reg_dr11,$(eval $(call TOP_REG_BUILD_TEST,$(t),hard)))
