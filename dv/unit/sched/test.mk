TESTS += sched_order
sched_order_TB   := dv/unit/sched/tb.f
sched_order_TOP  := tb_brc_sched
sched_order_ARGS := +seed=1 +words=3000

TESTS += sched_order_seed9
sched_order_seed9_TB   := dv/unit/sched/tb.f
sched_order_seed9_TOP  := tb_brc_sched
sched_order_seed9_ARGS := +seed=9 +words=3000 +ready=40 +fail=60 +delay=400

TESTS += sched_take_on_release
sched_take_on_release_TB   := dv/unit/sched/tb.f
sched_take_on_release_TOP  := tb_brc_sched
sched_take_on_release_ARGS := +seed=1 +test=take_on_release

TESTS += sched_effective_deadline
sched_effective_deadline_TB   := dv/unit/sched/tb.f
sched_effective_deadline_TOP  := tb_brc_sched
sched_effective_deadline_ARGS := +seed=1 +test=effective_deadline

TESTS += sched_tie
sched_tie_TB   := dv/unit/sched/tb.f
sched_tie_TOP  := tb_brc_sched
sched_tie_ARGS := +seed=1 +test=tie

TESTS += sched_full_store
sched_full_store_TB   := dv/unit/sched/tb.f
sched_full_store_TOP  := tb_brc_sched
sched_full_store_ARGS := +seed=3 +words=2000 +ready=3 +fail=30

TESTS += sched_take_burst
sched_take_burst_TB   := dv/unit/sched/tb.f
sched_take_burst_TOP  := tb_brc_sched
sched_take_burst_ARGS := +seed=4 +test=take_burst

TESTS += sched_stale
sched_stale_TB   := dv/unit/sched/tb.f
sched_stale_TOP  := tb_brc_sched
sched_stale_ARGS := +seed=5 +test=stale +words=300

TESTS += sched_soft_basic
sched_soft_basic_TB    := dv/unit/sched/tb_soft.f
sched_soft_basic_TOP   := tb_brc_sched_soft
sched_soft_basic_C     := dv/model/brc_model.c
sched_soft_basic_BUILD := one
sched_soft_basic_ARGS  := +seed=1 +test=basic

TESTS += sched_soft_dr17
sched_soft_dr17_TB    := dv/unit/sched/tb_soft.f
sched_soft_dr17_TOP   := tb_brc_sched_soft
sched_soft_dr17_C     := dv/model/brc_model.c
sched_soft_dr17_BUILD := one
sched_soft_dr17_ARGS  := +seed=2 +test=dr17 +count=12

TESTS += sched_soft_dr19
sched_soft_dr19_TB    := dv/unit/sched/tb_soft.f
sched_soft_dr19_TOP   := tb_brc_sched_soft
sched_soft_dr19_C     := dv/model/brc_model.c
sched_soft_dr19_BUILD := one
sched_soft_dr19_ARGS  := +seed=3 +test=dr19 +count=5000

TESTS += sched_soft_expiry
sched_soft_expiry_TB    := dv/unit/sched/tb_soft.f
sched_soft_expiry_TOP   := tb_brc_sched_soft
sched_soft_expiry_C     := dv/model/brc_model.c
sched_soft_expiry_BUILD := one
sched_soft_expiry_ARGS  := +seed=4 +test=expiry

# The output beats of the streams served first (DR-37) keep about 100 cycles of room at each
# admission here, so the engines run 450 cycles slow to reach expiries with one engine
TESTS += sched_soft_saturate
sched_soft_saturate_TB    := dv/unit/sched/tb_soft.f
sched_soft_saturate_TOP   := tb_brc_sched_soft
sched_soft_saturate_C     := dv/model/brc_model.c
sched_soft_saturate_BUILD := one
sched_soft_saturate_ARGS  := +seed=5 +test=saturate +count=120 +delay=450

TESTS += sched_soft_reserve
sched_soft_reserve_TB    := dv/unit/sched/tb_soft.f
sched_soft_reserve_TOP   := tb_brc_sched_soft
sched_soft_reserve_C     := dv/model/brc_model.c
sched_soft_reserve_BUILD := one
sched_soft_reserve_ARGS  := +seed=6 +test=reserve +count=1500

TESTS += sched_soft_queue_full
sched_soft_queue_full_TB    := dv/unit/sched/tb_soft.f
sched_soft_queue_full_TOP   := tb_brc_sched_soft
sched_soft_queue_full_C     := dv/model/brc_model.c
sched_soft_queue_full_BUILD := one
sched_soft_queue_full_ARGS  := +seed=7 +test=queue_full

TESTS += sched_soft_random
sched_soft_random_TB    := dv/unit/sched/tb_soft.f
sched_soft_random_TOP   := tb_brc_sched_soft
sched_soft_random_C     := dv/model/brc_model.c
sched_soft_random_BUILD := one
sched_soft_random_ARGS  := +seed=8 +test=random +count=3000

TESTS += sched_soft_reset
sched_soft_reset_TB    := dv/unit/sched/tb_soft.f
sched_soft_reset_TOP   := tb_brc_sched_soft
sched_soft_reset_C     := dv/model/brc_model.c
sched_soft_reset_BUILD := one
sched_soft_reset_ARGS  := +seed=9 +test=reset

TESTS += sched_soft_behind
sched_soft_behind_TB    := dv/unit/sched/tb_soft.f
sched_soft_behind_TOP   := tb_brc_sched_soft
sched_soft_behind_C     := dv/model/brc_model.c
sched_soft_behind_BUILD := one
sched_soft_behind_ARGS  := +seed=10 +test=behind

TESTS += sched_soft_dr20
sched_soft_dr20_TB    := dv/unit/sched/tb_soft.f
sched_soft_dr20_TOP   := tb_brc_sched_soft
sched_soft_dr20_C     := dv/model/brc_model.c
sched_soft_dr20_BUILD := one
sched_soft_dr20_ARGS  := +seed=11 +test=dr20 +count=16

TESTS += sched_soft_hold_corr
sched_soft_hold_corr_TB    := dv/unit/sched/tb_soft.f
sched_soft_hold_corr_TOP   := tb_brc_sched_soft
sched_soft_hold_corr_C     := dv/model/brc_model.c
sched_soft_hold_corr_BUILD := one
sched_soft_hold_corr_ARGS  := +seed=12 +test=hold_corr

TESTS += sched_soft_hold_commit
sched_soft_hold_commit_TB    := dv/unit/sched/tb_soft.f
sched_soft_hold_commit_TOP   := tb_brc_sched_soft
sched_soft_hold_commit_C     := dv/model/brc_model.c
sched_soft_hold_commit_BUILD := one
sched_soft_hold_commit_ARGS  := +seed=13 +test=hold_commit

TESTS += sched_soft_expire_seven
sched_soft_expire_seven_TB    := dv/unit/sched/tb_soft.f
sched_soft_expire_seven_TOP   := tb_brc_sched_soft
sched_soft_expire_seven_C     := dv/model/brc_model.c
sched_soft_expire_seven_BUILD := one
sched_soft_expire_seven_ARGS  := +seed=14 +test=expire_seven

TESTS += sched_soft_admit_bound
sched_soft_admit_bound_TB    := dv/unit/sched/tb_soft.f
sched_soft_admit_bound_TOP   := tb_brc_sched_soft
sched_soft_admit_bound_C     := dv/model/brc_model.c
sched_soft_admit_bound_BUILD := one
sched_soft_admit_bound_ARGS  := +seed=15 +test=admit_bound

TESTS += sched_soft_close_pair
sched_soft_close_pair_TB    := dv/unit/sched/tb_soft.f
sched_soft_close_pair_TOP   := tb_brc_sched_soft
sched_soft_close_pair_C     := dv/model/brc_model.c
sched_soft_close_pair_BUILD := one
sched_soft_close_pair_ARGS  := +seed=16 +test=close_pair

TESTS += sched_soft_reach_edge
sched_soft_reach_edge_TB    := dv/unit/sched/tb_soft.f
sched_soft_reach_edge_TOP   := tb_brc_sched_soft
sched_soft_reach_edge_C     := dv/model/brc_model.c
sched_soft_reach_edge_BUILD := one
sched_soft_reach_edge_ARGS  := +seed=17 +test=reach_edge

TESTS += sched_soft_wrap
sched_soft_wrap_TB    := dv/unit/sched/tb_soft.f
sched_soft_wrap_TOP   := tb_brc_sched_soft
sched_soft_wrap_C     := dv/model/brc_model.c
sched_soft_wrap_BUILD := one
sched_soft_wrap_ARGS  := +seed=11 +test=dr20 +count=16 +time_start=16770000

TESTS += sched_soft_dispatch_corr
sched_soft_dispatch_corr_TB    := dv/unit/sched/tb_soft.f
sched_soft_dispatch_corr_TOP   := tb_brc_sched_soft
sched_soft_dispatch_corr_C     := dv/model/brc_model.c
sched_soft_dispatch_corr_BUILD := one
sched_soft_dispatch_corr_ARGS  := +seed=18 +test=dispatch_corr

TESTS += sched_soft_bind_corr
sched_soft_bind_corr_TB   := dv/unit/sched/tb_soft.f
sched_soft_bind_corr_TOP  := tb_brc_sched_soft
sched_soft_bind_corr_C    := dv/model/brc_model.c
sched_soft_bind_corr_ARGS := +seed=21 +test=bind_corr

TESTS += sched_soft_bind_idle
sched_soft_bind_idle_TB   := dv/unit/sched/tb_soft.f
sched_soft_bind_idle_TOP  := tb_brc_sched_soft
sched_soft_bind_idle_C    := dv/model/brc_model.c
sched_soft_bind_idle_ARGS := +seed=22 +test=bind_idle

TESTS += sched_soft_bind_tie
sched_soft_bind_tie_TB   := dv/unit/sched/tb_soft.f
sched_soft_bind_tie_TOP  := tb_brc_sched_soft
sched_soft_bind_tie_C    := dv/model/brc_model.c
sched_soft_bind_tie_ARGS := +seed=23 +test=bind_tie

TESTS += sched_soft_expire_ten
sched_soft_expire_ten_TB   := dv/unit/sched/tb_soft.f
sched_soft_expire_ten_TOP  := tb_brc_sched_soft
sched_soft_expire_ten_C    := dv/model/brc_model.c
sched_soft_expire_ten_ARGS := +seed=24 +test=expire_ten

TESTS += sched_soft_same_cycle
sched_soft_same_cycle_TB   := dv/unit/sched/tb_soft.f
sched_soft_same_cycle_TOP  := tb_brc_sched_soft
sched_soft_same_cycle_C    := dv/model/brc_model.c
sched_soft_same_cycle_ARGS := +seed=25 +test=same_cycle

TESTS += sched_soft_admit_bound_n2
sched_soft_admit_bound_n2_TB   := dv/unit/sched/tb_soft.f
sched_soft_admit_bound_n2_TOP  := tb_brc_sched_soft
sched_soft_admit_bound_n2_C    := dv/model/brc_model.c
sched_soft_admit_bound_n2_ARGS := +seed=26 +test=admit_bound_n2

TESTS += sched_soft_admit_bound_short
sched_soft_admit_bound_short_TB   := dv/unit/sched/tb_soft.f
sched_soft_admit_bound_short_TOP  := tb_brc_sched_soft
sched_soft_admit_bound_short_C    := dv/model/brc_model.c
sched_soft_admit_bound_short_ARGS := +seed=28 +test=admit_bound_short

TESTS += sched_soft_backlog
sched_soft_backlog_TB   := dv/unit/sched/tb_soft.f
sched_soft_backlog_TOP  := tb_brc_sched_soft
sched_soft_backlog_C    := dv/model/brc_model.c
sched_soft_backlog_ARGS := +seed=27 +test=backlog

# The random and saturating runs with two soft engines
TESTS += sched_soft_random_two
sched_soft_random_two_TB   := dv/unit/sched/tb_soft.f
sched_soft_random_two_TOP  := tb_brc_sched_soft
sched_soft_random_two_C    := dv/model/brc_model.c
sched_soft_random_two_ARGS := +seed=19 +test=random +count=1500

TESTS += sched_soft_saturate_two
sched_soft_saturate_two_TB   := dv/unit/sched/tb_soft.f
sched_soft_saturate_two_TOP  := tb_brc_sched_soft
sched_soft_saturate_two_C    := dv/model/brc_model.c
sched_soft_saturate_two_ARGS := +seed=20 +test=saturate +count=120

TESTS += sched_soft_backlog_one
sched_soft_backlog_one_TB    := dv/unit/sched/tb_soft.f
sched_soft_backlog_one_TOP   := tb_brc_sched_soft
sched_soft_backlog_one_C     := dv/model/brc_model.c
sched_soft_backlog_one_BUILD := one
sched_soft_backlog_one_ARGS  := +seed=27 +test=backlog

# Total backlog test: Y over the limit with a long word, one DEADLINE, a waiting APPLY, a lower
# dl_min and a long word before its join
TESTS += sched_soft_drain_long
sched_soft_drain_long_TB   := dv/unit/sched/tb_soft.f
sched_soft_drain_long_TOP  := tb_brc_sched_soft
sched_soft_drain_long_C    := dv/model/brc_model.c
sched_soft_drain_long_ARGS := +seed=29 +test=drain_long

TESTS += sched_soft_drain_off
sched_soft_drain_off_TB   := dv/unit/sched/tb_soft.f
sched_soft_drain_off_TOP  := tb_brc_sched_soft
sched_soft_drain_off_C    := dv/model/brc_model.c
sched_soft_drain_off_ARGS := +seed=30 +test=drain_off

TESTS += sched_soft_drain_wait
sched_soft_drain_wait_TB   := dv/unit/sched/tb_soft.f
sched_soft_drain_wait_TOP  := tb_brc_sched_soft
sched_soft_drain_wait_C    := dv/model/brc_model.c
sched_soft_drain_wait_ARGS := +seed=31 +test=drain_wait

TESTS += sched_soft_drain_lower
sched_soft_drain_lower_TB   := dv/unit/sched/tb_soft.f
sched_soft_drain_lower_TOP  := tb_brc_sched_soft
sched_soft_drain_lower_C    := dv/model/brc_model.c
sched_soft_drain_lower_ARGS := +seed=32 +test=drain_lower

TESTS += sched_soft_drain_take
sched_soft_drain_take_TB   := dv/unit/sched/tb_soft.f
sched_soft_drain_take_TOP  := tb_brc_sched_soft
sched_soft_drain_take_C    := dv/model/brc_model.c
sched_soft_drain_take_ARGS := +seed=33 +test=drain_take
# A waiting job of another code with a larger decision bound ahead of the new job
TESTS += sched_soft_chain_mixed
sched_soft_chain_mixed_TB   := dv/unit/sched/tb_soft.f
sched_soft_chain_mixed_TOP  := tb_brc_sched_soft
sched_soft_chain_mixed_C    := dv/model/brc_model.c
sched_soft_chain_mixed_ARGS := +seed=34 +test=chain_mixed

TESTS += sched_soft_chain_mixed_one
sched_soft_chain_mixed_one_TB    := dv/unit/sched/tb_soft.f
sched_soft_chain_mixed_one_TOP   := tb_brc_sched_soft
sched_soft_chain_mixed_one_C     := dv/model/brc_model.c
sched_soft_chain_mixed_one_BUILD := one
sched_soft_chain_mixed_one_ARGS  := +seed=35 +test=chain_mixed

# Finish bound with jobs of other codes, and a short code's re-encoding, ahead on one engine
TESTS += sched_soft_finish_hold
sched_soft_finish_hold_TB    := dv/unit/sched/tb_soft.f
sched_soft_finish_hold_TOP   := tb_brc_sched_soft
sched_soft_finish_hold_C     := dv/model/brc_model.c
sched_soft_finish_hold_BUILD := one
sched_soft_finish_hold_ARGS  := +seed=36 +test=finish_hold

TESTS += sched_soft_finish_prep
sched_soft_finish_prep_TB    := dv/unit/sched/tb_soft.f
sched_soft_finish_prep_TOP   := tb_brc_sched_soft
sched_soft_finish_prep_C     := dv/model/brc_model.c
sched_soft_finish_prep_BUILD := one
sched_soft_finish_prep_ARGS  := +seed=37 +test=finish_prep

TESTS += sched_soft_finish_reenc
sched_soft_finish_reenc_TB    := dv/unit/sched/tb_soft.f
sched_soft_finish_reenc_TOP   := tb_brc_sched_soft
sched_soft_finish_reenc_C     := dv/model/brc_model.c
sched_soft_finish_reenc_BUILD := one
sched_soft_finish_reenc_ARGS  := +seed=38 +test=finish_reenc

# Stored charges behind which a probe is decided at Ug - 3 - X
TESTS += sched_soft_stored_charge
sched_soft_stored_charge_TB    := dv/unit/sched/tb_soft.f
sched_soft_stored_charge_TOP   := tb_brc_sched_soft
sched_soft_stored_charge_C     := dv/model/brc_model.c
sched_soft_stored_charge_BUILD := one
sched_soft_stored_charge_ARGS  := +seed=39 +test=stored_charge

TESTS += sched_soft_least_charge
sched_soft_least_charge_TB    := dv/unit/sched/tb_soft.f
sched_soft_least_charge_TOP   := tb_brc_sched_soft
sched_soft_least_charge_C     := dv/model/brc_model.c
sched_soft_least_charge_BUILD := one
sched_soft_least_charge_ARGS  := +seed=40 +test=least_charge

TESTS += sched_soft_corr_lower
sched_soft_corr_lower_TB    := dv/unit/sched/tb_soft.f
sched_soft_corr_lower_TOP   := tb_brc_sched_soft
sched_soft_corr_lower_C     := dv/model/brc_model.c
sched_soft_corr_lower_BUILD := one
sched_soft_corr_lower_ARGS  := +seed=41 +test=corr_lower
