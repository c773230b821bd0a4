TESTS += combine_basic
combine_basic_TB   := dv/unit/combine/tb.f
combine_basic_TOP  := tb_brc_combine
combine_basic_ARGS := +seed=1 +words=2000

TESTS += combine_seed7
combine_seed7_TB   := dv/unit/combine/tb.f
combine_seed7_TOP  := tb_brc_combine
combine_seed7_ARGS := +seed=7 +words=3000

TESTS += combine_hard
combine_hard_TB    := dv/unit/combine/tb.f
combine_hard_TOP   := tb_brc_combine
combine_hard_BUILD := hard
combine_hard_ARGS  := +seed=3 +words=2000
