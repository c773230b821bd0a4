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
