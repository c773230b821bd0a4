+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/pkg/brc_soft_pkg.sv
rtl/hdd/brc_hdd_word_pkg.sv
rtl/combine/brc_combine_pkg.sv
rtl/common/brc_fifo.sv
rtl/common/brc_ram_1rw.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_256x34.sv
dv/macros/fakeram7_64x21.sv
dv/macros/fakeram7_64x25.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_64x28.sv
rtl/combine/brc_combine_slot.sv
rtl/combine/brc_combine.sv
dv/unit/combine/tb_brc_combine.sv
