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

# Soft path
TOP_SOFT_TESTS := soft_latency soft_interval deadline5_soft soft_ties soft_erasures soft_expire_iter \
                  soft_expire_sweep soft_apply soft_queue_full soft_saturate soft_reset_mid \
                  soft_integrity soft_dr17 soft_single_stream
$(foreach t,$(TOP_SOFT_TESTS),$(eval $(call TOP_TEST,$(t),1)))

# Chase agreement: the simulation writes every word's LLRs and result, and the brute-force
# check reads them
TOP_CHASE_WORDS := $(SIM_LOG_DIR)/top_chase.words
TESTS += top_chase
top_chase_TB := dv/top/tb.f
top_chase_TOP := tb_brc_top
top_chase_ARGS := +test=chase +seed=1 +chase_out=$(TOP_CHASE_WORDS)
top_chase_C := dv/model/brc_model.c

PYTESTS += top_chase_check
top_chase_check_CMD := $(PYTHON) dv/model/py/rtl_chase_check.py --words $(TOP_CHASE_WORDS)

# Run the check after the simulation whenever both are selected
ifneq ($(filter top_chase,$(or $(TESTS_ONLY),top_chase)),)
$(SIM_RESULT_DIR)/top_chase_check: $(SIM_RESULT_DIR)/top_chase
endif

# Encoder, combining and register scenarios
include $(sort $(wildcard dv/top/*_tests.mk))
