TESTS += ingest_basic
ingest_basic_TB   := dv/unit/ingest/tb.f
ingest_basic_TOP  := tb_brc_ingest
ingest_basic_C    := dv/model/brc_model.c
ingest_basic_ARGS := +seed=1

TESTS += ingest_seed5
ingest_seed5_TB   := dv/unit/ingest/tb.f
ingest_seed5_TOP  := tb_brc_ingest
ingest_seed5_C    := dv/model/brc_model.c
ingest_seed5_ARGS := +seed=5 +words=200

TESTS += ingest_nocomb
ingest_nocomb_TB    := dv/unit/ingest/tb.f
ingest_nocomb_TOP   := tb_brc_ingest
ingest_nocomb_C     := dv/model/brc_model.c
ingest_nocomb_BUILD := hardnc
ingest_nocomb_ARGS  := +seed=2 +words=200
