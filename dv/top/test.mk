# Codec top-level tests

TOP_TESTS := hard_b2b hard_parity hard_mix streams32 malformed verdict_hole fill_root \
             profile_rewrite reset_mid backpressure

define TOP_TEST
TESTS += top_$(1)
top_$(1)_TB := dv/top/tb.f
top_$(1)_TOP := tb_brc_top
top_$(1)_ARGS := +test=$(1) +seed=$(2)
top_$(1)_C := dv/model/brc_model.c
endef

$(foreach t,$(TOP_TESTS),$(eval $(call TOP_TEST,$(t),1)))

# Second seeds of the random scenarios
TESTS += top_streams32_s2 top_verdict_hole_s2
top_streams32_s2_TB := dv/top/tb.f
top_streams32_s2_TOP := tb_brc_top
top_streams32_s2_ARGS := +test=streams32 +seed=2
top_streams32_s2_C := dv/model/brc_model.c
top_verdict_hole_s2_TB := dv/top/tb.f
top_verdict_hole_s2_TOP := tb_brc_top
top_verdict_hole_s2_ARGS := +test=verdict_hole +seed=2
top_verdict_hole_s2_C := dv/model/brc_model.c

# Hard-only builds
TESTS += top_hard_b2b_hard top_hard_b2b_hardnc
top_hard_b2b_hard_TB := dv/top/tb.f
top_hard_b2b_hard_TOP := tb_brc_top
top_hard_b2b_hard_ARGS := +test=hard_b2b +seed=1
top_hard_b2b_hard_C := dv/model/brc_model.c
top_hard_b2b_hard_BUILD := hard
top_hard_b2b_hardnc_TB := dv/top/tb.f
top_hard_b2b_hardnc_TOP := tb_brc_top
top_hard_b2b_hardnc_ARGS := +test=hard_b2b +seed=1
top_hard_b2b_hardnc_C := dv/model/brc_model.c
top_hard_b2b_hardnc_BUILD := hardnc

# Deadlines, records, interrupts and counters
TOP_EVENT_TESTS := deadline5 deadline5_ready70 records irq counters mixed_deadline \
                   same_cycle_release
$(foreach t,$(TOP_EVENT_TESTS),$(eval $(call TOP_TEST,$(t),1)))
