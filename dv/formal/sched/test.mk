TESTS += sched_props
sched_props_TB   := dv/formal/sched/tb.f
sched_props_TOP  := tb_brc_sched_formal
sched_props_ARGS := +seed=1 +cycles=20000

TESTS += sched_soft_props
sched_soft_props_TB    := dv/formal/sched/tb_soft.f
sched_soft_props_TOP   := tb_brc_sched_soft_formal
sched_soft_props_BUILD := one
sched_soft_props_ARGS  := +seed=1 +cycles=40000

# A second seed: an abort in the cycle of a commit grant is rare at seed 1
TESTS += sched_soft_props_s2
sched_soft_props_s2_TB    := dv/formal/sched/tb_soft.f
sched_soft_props_s2_TOP   := tb_brc_sched_soft_formal
sched_soft_props_s2_BUILD := one
sched_soft_props_s2_ARGS  := +seed=2 +cycles=40000

TESTS += sched_soft_props_two
sched_soft_props_two_TB   := dv/formal/sched/tb_soft.f
sched_soft_props_two_TOP  := tb_brc_sched_soft_formal
sched_soft_props_two_ARGS := +seed=3 +cycles=40000
