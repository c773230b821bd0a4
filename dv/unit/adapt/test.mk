# Directed cases for every controller rule
TESTS += adapt_basic
adapt_basic_TB   := dv/unit/adapt/tb.f
adapt_basic_TOP  := tb_brc_adapt
adapt_basic_C    := dv/model/brc_model.c
adapt_basic_ARGS := +seed=1 +directed

# Random configurations, thresholds and restarts over all four profiles
TESTS += adapt_random
adapt_random_TB   := dv/unit/adapt/tb.f
adapt_random_TOP  := tb_brc_adapt
adapt_random_C    := dv/model/brc_model.c
adapt_random_ARGS := +seed=2 +words=6000 +reset_at=3500

TESTS += adapt_random_2
adapt_random_2_TB   := dv/unit/adapt/tb.f
adapt_random_2_TOP  := tb_brc_adapt
adapt_random_2_C    := dv/model/brc_model.c
adapt_random_2_ARGS := +seed=3 +words=6000 +max_win=5 +restart_pct=1

# Words in consecutive cycles with frequent restarts
TESTS += adapt_dense
adapt_dense_TB   := dv/unit/adapt/tb.f
adapt_dense_TOP  := tb_brc_adapt
adapt_dense_C    := dv/model/brc_model.c
adapt_dense_ARGS := +seed=4 +words=8000 +gap=0 +restart_pct=8 +max_win=2 +reset_at=5000
