TESTS += ingest_basic
ingest_basic_TB   := dv/unit/ingest/tb.f
ingest_basic_TOP  := tb_brc_ingest
ingest_basic_ARGS := +seed=1

TESTS += ingest_seed5
ingest_seed5_TB   := dv/unit/ingest/tb.f
ingest_seed5_TOP  := tb_brc_ingest
ingest_seed5_ARGS := +seed=5 +words=200
