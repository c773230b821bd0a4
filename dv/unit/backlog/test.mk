# Empty streams, the full store, counted and weighted beats, then random inputs
TESTS += sched_backlog_directed
sched_backlog_directed_TB   := dv/unit/backlog/tb.f
sched_backlog_directed_TOP  := tb_brc_sched_backlog
sched_backlog_directed_ARGS := +seed=1 +directed +cycles=500

# Order, beats and queries that change every cycle, with a reset under traffic
TESTS += sched_backlog_random
sched_backlog_random_TB   := dv/unit/backlog/tb.f
sched_backlog_random_TOP  := tb_brc_sched_backlog
sched_backlog_random_ARGS := +seed=2 +cycles=4000 +reset_at=1500
