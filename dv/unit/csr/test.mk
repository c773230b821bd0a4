TESTS += csr_basic
csr_basic_TB   := dv/unit/csr/tb.f
csr_basic_TOP  := tb_brc_csr
csr_basic_ARGS := +seed=1
