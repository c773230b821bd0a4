TESTS += common_fifo_rand
common_fifo_rand_TB   := dv/unit/common/fifo_tb.f
common_fifo_rand_TOP  := tb_brc_fifo
common_fifo_rand_ARGS := +seed=1 +words=2000

TESTS += common_fifo_seed7
common_fifo_seed7_TB   := dv/unit/common/fifo_tb.f
common_fifo_seed7_TOP  := tb_brc_fifo
common_fifo_seed7_ARGS := +seed=7 +words=1000

TESTS += common_ram_rand
common_ram_rand_TB   := dv/unit/common/ram_tb.f
common_ram_rand_TOP  := tb_brc_ram
common_ram_rand_ARGS := +seed=1 +words=2000
