TESTS += csr_basic
csr_basic_TB   := dv/unit/csr/tb.f
csr_basic_TOP  := tb_brc_csr
csr_basic_ARGS := +seed=1

TESTS += csr_nocomb
csr_nocomb_TB    := dv/unit/csr/tb.f
csr_nocomb_TOP   := tb_brc_csr
csr_nocomb_BUILD := hardnc
csr_nocomb_ARGS  := +seed=2

TESTS += csr_one
csr_one_TB    := dv/unit/csr/tb.f
csr_one_TOP   := tb_brc_csr
csr_one_BUILD := one
csr_one_ARGS  := +seed=3
