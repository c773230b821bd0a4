TESTS += sched_props
sched_props_TB   := dv/formal/sched/tb.f
sched_props_TOP  := tb_brc_sched_formal
sched_props_ARGS := +seed=1 +cycles=20000
