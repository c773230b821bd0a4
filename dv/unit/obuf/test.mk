TESTS += obuf_basic
obuf_basic_TB   := dv/unit/obuf/tb.f
obuf_basic_TOP  := tb_brc_obuf
obuf_basic_ARGS := +seed=1

TESTS += obuf_seed9
obuf_seed9_TB   := dv/unit/obuf/tb.f
obuf_seed9_TOP  := tb_brc_obuf
obuf_seed9_ARGS := +seed=9 +words=200

TESTS += obuf_drain
obuf_drain_TB   := dv/unit/obuf/tb.f
obuf_drain_TOP  := tb_brc_obuf
obuf_drain_ARGS := +seed=3 +drain

TESTS += obuf_behind
obuf_behind_TB   := dv/unit/obuf/tb.f
obuf_behind_TOP  := tb_brc_obuf
obuf_behind_ARGS := +seed=4 +behind

TESTS += obuf_rel
obuf_rel_TB   := dv/unit/obuf/tb.f
obuf_rel_TOP  := tb_brc_obuf
obuf_rel_ARGS := +seed=5 +rel

TESTS += obuf_commit
obuf_commit_TB   := dv/unit/obuf/tb.f
obuf_commit_TOP  := tb_brc_obuf
obuf_commit_ARGS := +seed=6 +commit +words=200
