+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/common/brc_fifo.sv
rtl/common/brc_ram_1r1w.sv
dv/macros/fakeregfile_128x64.sv
rtl/obuf/brc_obuf_store.sv
rtl/obuf/brc_obuf.sv
dv/unit/obuf/tb_brc_obuf.sv
