+incdir+rtl/include
rtl/common/brc_rst_sync.sv
rtl/common/brc_fifo.sv
dv/unit/common/tb_brc_fifo.sv
