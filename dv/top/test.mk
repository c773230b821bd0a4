# Codec top-level tests

TOP_TESTS := hard_b2b hard_parity hard_mix streams32 malformed verdict_hole fill_root \
             profile_rewrite reset_mid backpressure

# One test of a scenario: test name, scenario, seed and build
define TOP_TEST_AS
TESTS += $(1)
$(1)_TB := dv/top/tb.f
$(1)_TOP := tb_brc_top
$(1)_ARGS := +test=$(2) +seed=$(3)
$(1)_C := dv/model/brc_model.c
$(1)_BUILD := $(4)
endef

# A scenario in the full build, named top_<scenario>
TOP_TEST = $(call TOP_TEST_AS,top_$(1),$(1),$(2),full)

$(foreach t,$(TOP_TESTS),$(eval $(call TOP_TEST,$(t),1)))

# Second seeds of the random scenarios
$(eval $(call TOP_TEST_AS,top_streams32_s2,streams32,2,full))
$(eval $(call TOP_TEST_AS,top_verdict_hole_s2,verdict_hole,2,full))

# Random initial values that start the selector store's read port out of range before reset
$(eval $(call TOP_TEST_AS,top_hard_b2b_s5,hard_b2b,5,full))
$(eval $(call TOP_TEST_AS,top_hard_b2b_one_s3,hard_b2b,3,one))

# Hard-only builds
$(eval $(call TOP_TEST_AS,top_hard_b2b_hard,hard_b2b,1,hard))
$(eval $(call TOP_TEST_AS,top_hard_b2b_hardnc,hard_b2b,1,hardnc))

# Reduced build of the layout, with a shorter deadline run. Both run in make release only,
# beside the layout, and their scenarios run in CI in the shipped builds.
$(eval $(call TOP_TEST_AS,top_hard_b2b_reduced,hard_b2b,1,reduced))
$(eval $(call TOP_TEST_AS,top_deadline5_soft_reduced,deadline5_soft,1,reduced))
top_deadline5_soft_reduced_ARGS += +words=320
RELEASE_TESTS += top_hard_b2b_reduced top_deadline5_soft_reduced

# Deadlines, records, interrupts and counters
TOP_EVENT_TESTS := deadline5 deadline5_ready70 records irq counters mixed_deadline \
                   same_cycle_release
$(foreach t,$(TOP_EVENT_TESTS),$(eval $(call TOP_TEST,$(t),1)))

# Soft path
TOP_SOFT_TESTS := soft_latency soft_interval deadline5_soft soft_ties soft_erasures soft_expire_iter \
                  soft_expire_sweep soft_apply soft_queue_full soft_saturate soft_reset_mid \
                  soft_integrity soft_dr17 soft_single_stream soft_dr20 soft_dr20_b \
                  soft_budget_sweep soft_mixed_profiles
$(foreach t,$(TOP_SOFT_TESTS),$(eval $(call TOP_TEST,$(t),1)))

# The one-engine build, with the figures of one engine
$(foreach t,soft_latency soft_interval deadline5_soft soft_dr20,$(eval $(call TOP_TEST_AS,top_$(t)_one,$(t),1,one)))

# Deadlines and admission bounds, in both builds
TOP_DEADLINE_TESTS := soft_dr36 deadline_dr37_pair deadline_dr37_drain deadline4_soft
$(foreach t,$(TOP_DEADLINE_TESTS),$(eval $(call TOP_TEST,$(t),1)))
$(foreach t,$(TOP_DEADLINE_TESTS),$(eval $(call TOP_TEST_AS,top_$(t)_one,$(t),1,one)))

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

# The short run in CI writes a file of its own, and its check reads that one
TOP_CHASE_SHORT_WORDS := $(SIM_LOG_DIR)/top_chase_short.words
PYTESTS += top_chase_short_check
top_chase_short_check_CMD := $(PYTHON) dv/model/py/rtl_chase_check.py --words $(TOP_CHASE_SHORT_WORDS)
RELEASE_TESTS += top_chase_check

# Run each check after its simulation whenever both are selected
ifneq ($(filter top_chase,$(or $(TESTS_ONLY),top_chase)),)
$(SIM_RESULT_DIR)/top_chase_check: $(SIM_RESULT_DIR)/top_chase
endif
ifneq ($(filter top_chase_short,$(or $(TESTS_ONLY),top_chase_short)),)
$(SIM_RESULT_DIR)/top_chase_short_check: $(SIM_RESULT_DIR)/top_chase_short
endif

# Chase agreement at scale, outside CI
include dv/top/chase.mk

# Encoder, combining and register scenarios
include $(sort $(wildcard dv/top/*_tests.mk))

# Long figure runs, in make release only, and their short runs in CI
$(eval $(call SHORT_RUN,top_deadline5,+words=400))
$(eval $(call SHORT_RUN,top_deadline5_ready70,+words=400))
$(eval $(call SHORT_RUN,top_deadline5_soft,+words=300))
$(eval $(call SHORT_RUN,top_deadline5_soft_one,+words=300))
$(eval $(call SHORT_RUN,top_deadline4_soft,+words=200))
$(eval $(call SHORT_RUN,top_deadline4_soft_one,+words=200))
$(eval $(call SHORT_RUN,top_mixed_random,+words=200))
$(eval $(call SHORT_RUN,top_mixed_random_s2,+words=200))
$(eval $(call SHORT_RUN,top_mixed_random_hard,+words=200))
$(eval $(call SHORT_RUN,top_mixed_random_hardnc,+words=200))
$(eval $(call SHORT_RUN,top_soft_single_stream,+words=800))
$(eval $(call SHORT_RUN,top_soft_expire_sweep,+fine_step=20))
$(eval $(call SHORT_RUN,top_soft_saturate,+words=120))
$(eval $(call SHORT_RUN,top_soft_budget_sweep,+codes=2))
$(eval $(call SHORT_RUN,top_soft_mixed_profiles,+runs=3))
$(eval $(call SHORT_RUN,top_chase,+words=6 +chase_out=$(TOP_CHASE_SHORT_WORDS)))

# Longest runs of the CI set, started first
RUN_FIRST += top_soft_single_stream_short top_chase_short top_soft_expire_sweep_short
RUN_FIRST += top_same_cycle_release top_mixed_deadline top_offer_give_way
RUN_FIRST += top_soft_mixed_profiles_short top_soft_budget_sweep_short top_soft_saturate_short
RUN_FIRST += top_deadline5_ready70_short top_streams32 top_streams32_s2 top_deadline5_short
