TESTS += hdd_core_rand
hdd_core_rand_TB   := dv/unit/hdd_core/tb.f
hdd_core_rand_TOP  := tb_brc_hdd_core
hdd_core_rand_ARGS := +seed=1
hdd_core_rand_C    := dv/model/brc_model.c

TESTS += hdd_core_seed7
hdd_core_seed7_TB   := dv/unit/hdd_core/tb.f
hdd_core_seed7_TOP  := tb_brc_hdd_core
hdd_core_seed7_ARGS := +seed=7
hdd_core_seed7_C    := dv/model/brc_model.c
