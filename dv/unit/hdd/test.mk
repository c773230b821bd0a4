TESTS += hdd_b2b
hdd_b2b_TB   := dv/unit/hdd/tb.f
hdd_b2b_TOP  := tb_brc_hdd
hdd_b2b_C    := dv/model/brc_model.c
hdd_b2b_ARGS := +seed=1 +words=60

TESTS += hdd_b2b_200
hdd_b2b_200_TB   := dv/unit/hdd/tb.f
hdd_b2b_200_TOP  := tb_brc_hdd
hdd_b2b_200_C    := dv/model/brc_model.c
hdd_b2b_200_ARGS := +seed=2 +words=80 +n=200 +k=152

TESTS += hdd_b2b_512
hdd_b2b_512_TB   := dv/unit/hdd/tb.f
hdd_b2b_512_TOP  := tb_brc_hdd
hdd_b2b_512_C    := dv/model/brc_model.c
hdd_b2b_512_ARGS := +seed=3 +words=50 +n=512 +k=464

TESTS += hdd_b2b_runs
hdd_b2b_runs_TB   := dv/unit/hdd/tb.f
hdd_b2b_runs_TOP  := tb_brc_hdd
hdd_b2b_runs_C    := dv/model/brc_model.c
hdd_b2b_runs_ARGS := +seed=11 +words=160 +codes=64:48,192:144,458:410,512:464

TESTS += hdd_mixed
hdd_mixed_TB   := dv/unit/hdd/tb.f
hdd_mixed_TOP  := tb_brc_hdd
hdd_mixed_C    := dv/model/brc_model.c
hdd_mixed_ARGS := +seed=4 +words=300 +mixed

TESTS += hdd_gaps
hdd_gaps_TB   := dv/unit/hdd/tb.f
hdd_gaps_TOP  := tb_brc_hdd
hdd_gaps_C    := dv/model/brc_model.c
hdd_gaps_ARGS := +seed=5 +words=200 +mixed +gap_pct=10 +idle_pct=20

TESTS += hdd_long_short
hdd_long_short_TB   := dv/unit/hdd/tb.f
hdd_long_short_TOP  := tb_brc_hdd
hdd_long_short_C    := dv/model/brc_model.c
hdd_long_short_ARGS := +seed=6 +words=60 +alternate

TESTS += hdd_reset
hdd_reset_TB   := dv/unit/hdd/tb.f
hdd_reset_TOP  := tb_brc_hdd
hdd_reset_C    := dv/model/brc_model.c
hdd_reset_ARGS := +seed=7 +words=120 +mixed +reset_at=4000

TESTS += hdd_reset_b2b
hdd_reset_b2b_TB   := dv/unit/hdd/tb.f
hdd_reset_b2b_TOP  := tb_brc_hdd
hdd_reset_b2b_C    := dv/model/brc_model.c
hdd_reset_b2b_ARGS := +seed=8 +words=40 +reset_at=1500

TESTS += hdd_nollr_b2b
hdd_nollr_b2b_TB   := dv/unit/hdd/tb.f
hdd_nollr_b2b_TOP  := tb_brc_hdd_nollr
hdd_nollr_b2b_C    := dv/model/brc_model.c
hdd_nollr_b2b_ARGS := +seed=9 +words=40

TESTS += hdd_nollr_mixed
hdd_nollr_mixed_TB   := dv/unit/hdd/tb.f
hdd_nollr_mixed_TOP  := tb_brc_hdd_nollr
hdd_nollr_mixed_C    := dv/model/brc_model.c
hdd_nollr_mixed_ARGS := +seed=10 +words=200 +mixed +gap_pct=5

# Three words whose third start meets the error-pattern bank rule with equality
TESTS += hdd_ep_bound
hdd_ep_bound_TB   := dv/unit/hdd/tb.f
hdd_ep_bound_TOP  := tb_brc_hdd
hdd_ep_bound_C    := dv/model/brc_model.c
hdd_ep_bound_ARGS := +seed=12 +words=3 +codes=160:148,76:39,148:140

TESTS += hdd_ep_bound_long
hdd_ep_bound_long_TB   := dv/unit/hdd/tb.f
hdd_ep_bound_long_TOP  := tb_brc_hdd
hdd_ep_bound_long_C    := dv/model/brc_model.c
hdd_ep_bound_long_ARGS := +seed=13 +words=3 +codes=164:141,100:54,196:190

# Directed reliability and margin cases, with the reset table and with random tables
TESTS += hdd_rel
hdd_rel_TB   := dv/unit/hdd/tb.f
hdd_rel_TOP  := tb_brc_hdd
hdd_rel_C    := dv/model/brc_model.c
hdd_rel_ARGS := +seed=14 +rel_cases

TESTS += hdd_rel_nollr
hdd_rel_nollr_TB   := dv/unit/hdd/tb.f
hdd_rel_nollr_TOP  := tb_brc_hdd_nollr
hdd_rel_nollr_C    := dv/model/brc_model.c
hdd_rel_nollr_ARGS := +seed=15 +rel_cases
