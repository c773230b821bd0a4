TESTS += corr_basic
corr_basic_TB   := dv/unit/corr/tb.f
corr_basic_TOP  := tb_brc_corr
corr_basic_C    := dv/model/brc_model.c
corr_basic_ARGS := +seed=1 +jobs=8 +gap=20

TESTS += corr_latency
corr_latency_TB   := dv/unit/corr/tb.f
corr_latency_TOP  := tb_brc_corr
corr_latency_C    := dv/model/brc_model.c
corr_latency_ARGS := +seed=2 +jobs=12 +b2b

TESTS += corr_fail
corr_fail_TB   := dv/unit/corr/tb.f
corr_fail_TOP  := tb_brc_corr
corr_fail_C    := dv/model/brc_model.c
corr_fail_ARGS := +seed=3 +jobs=12 +gap=10 +pass=40 +fail=60

TESTS += corr_integrity
corr_integrity_TB   := dv/unit/corr/tb.f
corr_integrity_TOP  := tb_brc_corr
corr_integrity_C    := dv/model/brc_model.c
corr_integrity_ARGS := +seed=4 +jobs=10 +gap=10 +pass=40 +corrupt=60

TESTS += corr_abort
corr_abort_TB   := dv/unit/corr/tb.f
corr_abort_TOP  := tb_brc_corr
corr_abort_C    := dv/model/brc_model.c
corr_abort_ARGS := +seed=5 +jobs=16 +gap=10 +pass=30 +abort=50 +abort_hold=20

TESTS += corr_b2b
corr_b2b_TB   := dv/unit/corr/tb.f
corr_b2b_TOP  := tb_brc_corr
corr_b2b_C    := dv/model/brc_model.c
corr_b2b_ARGS := +seed=6 +jobs=16 +b2b +pass=70 +fail=30

TESTS += corr_rho
corr_rho_TB   := dv/unit/corr/tb.f
corr_rho_TOP  := tb_brc_corr
corr_rho_C    := dv/model/brc_model.c
corr_rho_ARGS := +seed=7 +jobs=12 +gap=10 +thresh=2 +pass=70 +fail=30

TESTS += corr_small
corr_small_TB   := dv/unit/corr/tb.f
corr_small_TOP  := tb_brc_corr
corr_small_C    := dv/model/brc_model.c
corr_small_ARGS := +seed=8 +jobs=40 +n=20 +k=16 +eta=4 +snr=550 +gap=5 +pass=50 +fail=20 +abort=10 +corrupt=10 +abort_hold=10

TESTS += corr_512
corr_512_TB   := dv/unit/corr/tb.f
corr_512_TOP  := tb_brc_corr
corr_512_C    := dv/model/brc_model.c
corr_512_ARGS := +seed=9 +jobs=8 +n=512 +k=464 +b2b +pass=80 +fail=20

TESTS += corr_reset
corr_reset_TB   := dv/unit/corr/tb.f
corr_reset_TOP  := tb_brc_corr
corr_reset_C    := dv/model/brc_model.c
corr_reset_ARGS := +seed=10 +jobs=12 +gap=10 +pass=60 +reset=40

TESTS += corr_check
corr_check_TB   := dv/unit/corr/tb.f
corr_check_TOP  := tb_brc_corr
corr_check_C    := dv/model/brc_model.c
corr_check_ARGS := +seed=11 +jobs=10 +gap=10 +pass=40 +check_fault=60

TESTS += corr_burst
corr_burst_TB   := dv/unit/corr/tb.f
corr_burst_TOP  := tb_brc_corr
corr_burst_C    := dv/model/brc_model.c
corr_burst_ARGS := +seed=12 +jobs=8 +gap=10 +pass=25 +burst=75

# Worst-case timing: the last corrections at the top of the word, measured against T_corr
TESTS += corr_worst_458
corr_worst_458_TB   := dv/unit/corr/tb.f
corr_worst_458_TOP  := tb_brc_corr
corr_worst_458_C    := dv/model/brc_model.c
corr_worst_458_ARGS := +seed=13 +jobs=3 +b2b +pass=0 +late=100

TESTS += corr_worst_48
corr_worst_48_TB   := dv/unit/corr/tb.f
corr_worst_48_TOP  := tb_brc_corr
corr_worst_48_C    := dv/model/brc_model.c
corr_worst_48_ARGS := +seed=14 +jobs=3 +n=512 +k=464 +b2b +pass=0 +late=100

TESTS += corr_worst_48_short
corr_worst_48_short_TB   := dv/unit/corr/tb.f
corr_worst_48_short_TOP  := tb_brc_corr
corr_worst_48_short_C    := dv/model/brc_model.c
corr_worst_48_short_ARGS := +seed=15 +jobs=3 +n=96 +k=48 +b2b +pass=0 +late=100

TESTS += corr_worst_16
corr_worst_16_TB   := dv/unit/corr/tb.f
corr_worst_16_TOP  := tb_brc_corr
corr_worst_16_C    := dv/model/brc_model.c
corr_worst_16_ARGS := +seed=16 +jobs=3 +n=512 +k=496 +b2b +pass=0 +late=100

TESTS += corr_worst_16_short
corr_worst_16_short_TB   := dv/unit/corr/tb.f
corr_worst_16_short_TOP  := tb_brc_corr
corr_worst_16_short_C    := dv/model/brc_model.c
corr_worst_16_short_ARGS := +seed=17 +jobs=3 +n=32 +k=16 +b2b +pass=0 +late=100

TESTS += corr_worst_8
corr_worst_8_TB   := dv/unit/corr/tb.f
corr_worst_8_TOP  := tb_brc_corr
corr_worst_8_C    := dv/model/brc_model.c
corr_worst_8_ARGS := +seed=18 +jobs=3 +n=512 +k=504 +eta=4 +b2b +pass=0 +late=100

TESTS += corr_worst_8_short
corr_worst_8_short_TB   := dv/unit/corr/tb.f
corr_worst_8_short_TOP  := tb_brc_corr
corr_worst_8_short_C    := dv/model/brc_model.c
corr_worst_8_short_ARGS := +seed=19 +jobs=3 +n=16 +k=8 +eta=4 +b2b +pass=0 +late=100
