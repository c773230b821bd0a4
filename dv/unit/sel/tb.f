+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/pkg/brc_gf_pkg.sv
rtl/pkg/brc_gf_rom_pkg.sv
rtl/pkg/brc_soft_pkg.sv
rtl/common/brc_ram_1r1w.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_32x46.sv
rtl/hdd/brc_hdd_pkg.sv
rtl/sel/brc_sel_pkg.sv
rtl/sel/brc_sel_sort.sv
rtl/sel/brc_sel_syn.sv
rtl/sel/brc_sel_hold.sv
rtl/sel/brc_sel_store.sv
rtl/sel/brc_sel.sv
dv/formal/sel/brc_sel_check.sv
dv/model/brc_model_pkg.sv
dv/unit/sel/tb_brc_sel.sv
