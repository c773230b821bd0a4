# Record store at the one-engine size: 8 entries and 2 read ports

TESTS += sel_basic
sel_basic_TB   := dv/unit/sel/tb.f
sel_basic_TOP  := tb_brc_sel
sel_basic_C    := dv/model/brc_model.c
sel_basic_ARGS := +seed=1 +words=150 +kind=0
sel_basic_BUILD := one

TESTS += sel_channel
sel_channel_TB   := dv/unit/sel/tb.f
sel_channel_TOP  := tb_brc_sel
sel_channel_C    := dv/model/brc_model.c
sel_channel_ARGS := +seed=2 +words=60 +kind=4 +idle_pct=20 +gap_pct=30
sel_channel_BUILD := one

TESTS += sel_b2b
sel_b2b_TB   := dv/unit/sel/tb.f
sel_b2b_TOP  := tb_brc_sel
sel_b2b_C    := dv/model/brc_model.c
sel_b2b_ARGS := +seed=3 +words=300 +cand_pct=80 +admit_pct=80 +read_pct=60
sel_b2b_BUILD := one

TESTS += sel_ties
sel_ties_TB   := dv/unit/sel/tb.f
sel_ties_TOP  := tb_brc_sel
sel_ties_C    := dv/model/brc_model.c
sel_ties_ARGS := +seed=4 +words=80 +kind=1 +codes=458:410,64:48
sel_ties_BUILD := one

TESTS += sel_equal
sel_equal_TB   := dv/unit/sel/tb.f
sel_equal_TOP  := tb_brc_sel
sel_equal_C    := dv/model/brc_model.c
sel_equal_ARGS := +seed=5 +words=60 +kind=2 +codes=458:410,200:152,13:9
sel_equal_BUILD := one

TESTS += sel_erasures
sel_erasures_TB   := dv/unit/sel/tb.f
sel_erasures_TOP  := tb_brc_sel
sel_erasures_C    := dv/model/brc_model.c
sel_erasures_ARGS := +seed=6 +words=80 +kind=3 +codes=458:410,64:48,16:8
sel_erasures_BUILD := one

TESTS += sel_512
sel_512_TB   := dv/unit/sel/tb.f
sel_512_TOP  := tb_brc_sel
sel_512_C    := dv/model/brc_model.c
sel_512_ARGS := +seed=7 +words=60 +codes=512:464 +idle_pct=10
sel_512_BUILD := one

TESTS += sel_tiny
sel_tiny_TB   := dv/unit/sel/tb.f
sel_tiny_TOP  := tb_brc_sel
sel_tiny_C    := dv/model/brc_model.c
sel_tiny_ARGS := +seed=8 +words=300 +codes=4:2,13:9 +cand_pct=90 +admit_pct=80 +read_pct=60
sel_tiny_BUILD := one

TESTS += sel_mixed
sel_mixed_TB   := dv/unit/sel/tb.f
sel_mixed_TOP  := tb_brc_sel
sel_mixed_C    := dv/model/brc_model.c
sel_mixed_ARGS := +seed=9 +words=1000 +codes=458:410,512:464,200:152,64:48,16:8,13:9,4:2 +cand_pct=60 +admit_pct=80 +abort_pct=10 +idle_pct=20 +gap_pct=20
sel_mixed_BUILD := one

TESTS += sel_abort
sel_abort_TB   := dv/unit/sel/tb.f
sel_abort_TOP  := tb_brc_sel
sel_abort_C    := dv/model/brc_model.c
sel_abort_ARGS := +seed=10 +words=150 +codes=458:410,16:8,4:2 +abort_pct=50 +admit_pct=90
sel_abort_BUILD := one

TESTS += sel_reset
sel_reset_TB   := dv/unit/sel/tb.f
sel_reset_TOP  := tb_brc_sel
sel_reset_C    := dv/model/brc_model.c
sel_reset_ARGS := +seed=11 +words=120 +codes=458:410,64:48,13:9 +cand_pct=80 +abort_pct=10 +reset_at=3000
sel_reset_BUILD := one

TESTS += sel_overload
sel_overload_TB   := dv/unit/sel/tb.f
sel_overload_TOP  := tb_brc_sel
sel_overload_C    := dv/model/brc_model.c
sel_overload_ARGS := +seed=12 +words=600 +codes=458:410,64:48,16:8,4:2 +tight +abort_pct=10
sel_overload_BUILD := one

TESTS += sel_overload_mix
sel_overload_mix_TB   := dv/unit/sel/tb.f
sel_overload_mix_TOP  := tb_brc_sel
sel_overload_mix_C    := dv/model/brc_model.c
sel_overload_mix_ARGS := +seed=13 +words=600 +codes=512:464,458:410,96:48,44:22,12:6,8:4,4:2 +tight +admit_pct=80 +abort_pct=40
sel_overload_mix_BUILD := one

TESTS += sel_starve
sel_starve_TB   := dv/unit/sel/tb.f
sel_starve_TOP  := tb_brc_sel
sel_starve_C    := dv/model/brc_model.c
sel_starve_ARGS := +seed=14 +words=120 +codes=458:410,200:152,64:48 +starve_every=10 +read_pct=60
sel_starve_BUILD := one

# Record store at the two-engine size: 12 entries and 4 read ports, every port reading every record
TESTS += sel_ports
sel_ports_TB   := dv/unit/sel/tb.f
sel_ports_TOP  := tb_brc_sel
sel_ports_C    := dv/model/brc_model.c
sel_ports_ARGS := +seed=15 +words=300 +codes=458:410,64:48,16:8,4:2 +cand_pct=90 +admit_pct=90 +abort_pct=10 +read_pct=90 +every_entry

TESTS += sel_ports_mixed
sel_ports_mixed_TB   := dv/unit/sel/tb.f
sel_ports_mixed_TOP  := tb_brc_sel
sel_ports_mixed_C    := dv/model/brc_model.c
sel_ports_mixed_ARGS := +seed=16 +words=300 +codes=458:410,512:464,200:152,64:48,13:9,4:2 +cand_pct=60 +admit_pct=80 +abort_pct=20 +idle_pct=20 +gap_pct=20 +read_pct=70 +reset_at=15000 +every_entry
