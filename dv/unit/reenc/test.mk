TESTS += era_normal
era_normal_TB   := dv/unit/reenc/tb.f
era_normal_TOP  := tb_brc_era_core
era_normal_C    := dv/model/brc_model.c
era_normal_ARGS := +seed=1 +jobs=300 +mode=normal

TESTS += era_p48
era_p48_TB   := dv/unit/reenc/tb.f
era_p48_TOP  := tb_brc_era_core
era_p48_C    := dv/model/brc_model.c
era_p48_ARGS := +seed=2 +jobs=30 +mode=p48

# The core takes V(x) from its input, which holds noise until go
TESTS += era_vpoly
era_vpoly_TB   := dv/unit/reenc/tb.f
era_vpoly_TOP  := tb_brc_era_core_vpoly
era_vpoly_C    := dv/model/brc_model.c
era_vpoly_ARGS := +seed=6 +jobs=300 +mode=normal

TESTS += era_vpoly_p48
era_vpoly_p48_TB   := dv/unit/reenc/tb.f
era_vpoly_p48_TOP  := tb_brc_era_core_vpoly
era_vpoly_p48_C    := dv/model/brc_model.c
era_vpoly_p48_ARGS := +seed=7 +jobs=30 +mode=p48

TESTS += era_terms
era_terms_TB   := dv/unit/reenc/tb.f
era_terms_TOP  := tb_brc_era_core
era_terms_C    := dv/model/brc_model.c
era_terms_ARGS := +seed=3 +jobs=150 +mode=terms

TESTS += era_check
era_check_TB   := dv/unit/reenc/tb.f
era_check_TOP  := tb_brc_era_core
era_check_C    := dv/model/brc_model.c
era_check_ARGS := +seed=4 +jobs=200 +mode=check

TESTS += era_abort
era_abort_TB   := dv/unit/reenc/tb.f
era_abort_TOP  := tb_brc_era_core
era_abort_C    := dv/model/brc_model.c
era_abort_ARGS := +seed=5 +jobs=100 +mode=abort

TESTS += reenc_basic
reenc_basic_TB   := dv/unit/reenc/tb.f
reenc_basic_TOP  := tb_brc_reenc
reenc_basic_C    := dv/model/brc_model.c
reenc_basic_ARGS := +seed=11 +jobs=60 +mode=basic

TESTS += reenc_rho
reenc_rho_TB   := dv/unit/reenc/tb.f
reenc_rho_TOP  := tb_brc_reenc
reenc_rho_C    := dv/model/brc_model.c
reenc_rho_ARGS := +seed=12 +jobs=60 +mode=rho

TESTS += reenc_512
reenc_512_TB   := dv/unit/reenc/tb.f
reenc_512_TOP  := tb_brc_reenc
reenc_512_C    := dv/model/brc_model.c
reenc_512_ARGS := +seed=13 +jobs=40 +mode=n512

TESTS += reenc_small
reenc_small_TB   := dv/unit/reenc/tb.f
reenc_small_TOP  := tb_brc_reenc
reenc_small_C    := dv/model/brc_model.c
reenc_small_ARGS := +seed=14 +jobs=150 +mode=small

TESTS += reenc_b2b
reenc_b2b_TB   := dv/unit/reenc/tb.f
reenc_b2b_TOP  := tb_brc_reenc
reenc_b2b_C    := dv/model/brc_model.c
reenc_b2b_ARGS := +seed=15 +jobs=150 +mode=mixed

TESTS += reenc_gaps
reenc_gaps_TB   := dv/unit/reenc/tb.f
reenc_gaps_TOP  := tb_brc_reenc
reenc_gaps_C    := dv/model/brc_model.c
reenc_gaps_ARGS := +seed=16 +jobs=80 +mode=mixed +gap_pct=50

# Every gap job starts in the cycle after the done of the one before, or one cycle later
TESTS += reenc_after_done
reenc_after_done_TB   := dv/unit/reenc/tb.f
reenc_after_done_TOP  := tb_brc_reenc
reenc_after_done_C    := dv/model/brc_model.c
reenc_after_done_ARGS := +seed=19 +jobs=60 +mode=mixed +gap_pct=100 +gap_min=0 +gap_max=1

TESTS += reenc_abort
reenc_abort_TB   := dv/unit/reenc/tb.f
reenc_abort_TOP  := tb_brc_reenc
reenc_abort_C    := dv/model/brc_model.c
reenc_abort_ARGS := +seed=17 +jobs=150 +mode=mixed +abort_pct=40

TESTS += reenc_reset
reenc_reset_TB   := dv/unit/reenc/tb.f
reenc_reset_TOP  := tb_brc_reenc
reenc_reset_C    := dv/model/brc_model.c
reenc_reset_ARGS := +seed=18 +jobs=120 +mode=mixed +abort_pct=20 +reset_every=2711
