TESTS += interp_llr
interp_llr_TB   := dv/unit/interp/tb.f
interp_llr_TOP  := tb_brc_interp
interp_llr_C    := dv/model/brc_model.c
interp_llr_ARGS := +seed=1 +jobs=12 +codes=458:410,200:152,120:88 +eta=10,8,6 +rho=0,1,2 +kinds=llr,channel

TESTS += interp_random
interp_random_TB   := dv/unit/interp/tb.f
interp_random_TOP  := tb_brc_interp
interp_random_C    := dv/model/brc_model.c
interp_random_ARGS := +seed=2 +jobs=40 +codes=458:410,255:223,128:112,64:54,40:34,32:28 +eta=10,7,5,4,3 +rho=0,1,2,3 +kinds=random,curve,zero,far

TESTS += interp_partner
interp_partner_TB   := dv/unit/interp/tb.f
interp_partner_TOP  := tb_brc_interp
interp_partner_C    := dv/model/brc_model.c
interp_partner_ARGS := +seed=3 +jobs=12 +codes=458:410,300:260 +eta=10,7 +rho=0,1 +kinds=zero,far,curve

TESTS += interp_odd
interp_odd_TB   := dv/unit/interp/tb.f
interp_odd_TOP  := tb_brc_interp
interp_odd_C    := dv/model/brc_model.c
interp_odd_ARGS := +seed=4 +jobs=14 +codes=458:410,200:160,90:72 +eta=10,8,5 +rho=1,3 +kinds=llr,curve,random,far

TESTS += interp_small_eta
interp_small_eta_TB   := dv/unit/interp/tb.f
interp_small_eta_TOP  := tb_brc_interp
interp_small_eta_C    := dv/model/brc_model.c
interp_small_eta_ARGS := +seed=5 +jobs=30 +codes=458:410,100:80,64:56 +eta=1,2,3 +rho=0,1 +kinds=llr,curve,random,zero

TESTS += interp_small_code
interp_small_code_TB   := dv/unit/interp/tb.f
interp_small_code_TOP  := tb_brc_interp
interp_small_code_C    := dv/model/brc_model.c
interp_small_code_ARGS := +seed=6 +jobs=40 +codes=64:62,200:196,512:508,16:12,458:456,30:26 +eta=1,2,3,4 +rho=0,1 +kinds=llr,curve,random,zero,far

TESTS += interp_pace512
interp_pace512_TB   := dv/unit/interp/tb.f
interp_pace512_TOP  := tb_brc_interp
interp_pace512_C    := dv/model/brc_model.c
interp_pace512_ARGS := +seed=7 +jobs=4 +codes=512:464 +eta=10 +rho=0 +kinds=random,far +perf

TESTS += interp_worst
interp_worst_TB   := dv/unit/interp/tb.f
interp_worst_TOP  := tb_brc_interp
interp_worst_C    := dv/model/brc_model.c
interp_worst_ARGS := +seed=8 +jobs=6 +codes=458:410 +eta=10 +rho=0 +kinds=random,far,llr +perf

TESTS += interp_abort
interp_abort_TB   := dv/unit/interp/tb.f
interp_abort_TOP  := tb_brc_interp
interp_abort_C    := dv/model/brc_model.c
interp_abort_ARGS := +seed=9 +jobs=42 +codes=200:160,120:88,458:410 +eta=8,6,10 +rho=0,1 +kinds=random,curve,llr,far +aborts=70 +start_delay=0 +all_phases

TESTS += interp_b2b
interp_b2b_TB   := dv/unit/interp/tb.f
interp_b2b_TOP  := tb_brc_interp
interp_b2b_C    := dv/model/brc_model.c
interp_b2b_ARGS := +seed=10 +jobs=10 +codes=458:410,255:207 +eta=8,10 +rho=0,2 +kinds=curve,llr,channel,random +perf

TESTS += interp_p2
interp_p2_TB   := dv/unit/interp/tb.f
interp_p2_TOP  := tb_brc_interp_p2
interp_p2_C    := dv/model/brc_model.c
interp_p2_ARGS := +seed=11 +jobs=20 +codes=458:410,128:96,64:56 +eta=8,4,1 +rho=0,1 +kinds=llr,curve,random,far +aborts=30 +start_delay=0

TESTS += interp_p2_perf
interp_p2_perf_TB   := dv/unit/interp/tb.f
interp_p2_perf_TOP  := tb_brc_interp_p2
interp_p2_perf_C    := dv/model/brc_model.c
interp_p2_perf_ARGS := +seed=12 +jobs=3 +codes=458:410 +eta=8 +rho=0 +kinds=random,far +perf

TESTS += interp_p1
interp_p1_TB   := dv/unit/interp/tb.f
interp_p1_TOP  := tb_brc_interp_p1
interp_p1_C    := dv/model/brc_model.c
interp_p1_ARGS := +seed=13 +jobs=16 +codes=458:410,100:84,40:36 +eta=6,3,1 +rho=0,1 +kinds=llr,curve,random +aborts=30 +start_delay=0

TESTS += interp_small_perf
interp_small_perf_TB   := dv/unit/interp/tb.f
interp_small_perf_TOP  := tb_brc_interp
interp_small_perf_C    := dv/model/brc_model.c
interp_small_perf_ARGS := +seed=14 +jobs=30 +codes=64:62,32:28,40:36,200:196,512:508,100:84,458:456 +eta=1,2,3,4 +rho=0,1 +kinds=random,curve,zero,far +perf

TESTS += interp_dec_stall
interp_dec_stall_TB   := dv/unit/interp/tb.f
interp_dec_stall_TOP  := tb_brc_interp
interp_dec_stall_C    := dv/model/brc_model.c
interp_dec_stall_ARGS := +seed=31 +jobs=40 +codes=458:410,255:223,128:112,64:54,40:34,32:28,512:464 +eta=10,7,5,4,3,2,1 +rho=0,1,2,3 +kinds=random,curve,zero,far,llr,channel +dec_delay=40 +start_delay=30
