+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/pkg/brc_gf_pkg.sv
rtl/pkg/brc_gf_rom_pkg.sv
rtl/hdd/brc_hdd_pkg.sv
rtl/hdd/brc_hdd_word_pkg.sv
rtl/common/brc_fifo.sv
rtl/common/brc_ram_1r1w.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_32x46.sv
rtl/ingest/brc_sym_metric.sv
rtl/hdd/brc_hdd_syn.sv
rtl/hdd/brc_hdd_bm.sv
rtl/hdd/brc_hdd_chien.sv
rtl/hdd/brc_hdd_core.sv
rtl/hdd/brc_hdd_ring.sv
rtl/hdd/brc_hdd_epbuf.sv
rtl/hdd/brc_hdd_spacing.sv
rtl/hdd/brc_hdd_pass2.sv
rtl/hdd/brc_hdd.sv
dv/model/brc_model_pkg.sv
dv/unit/hdd/tb_brc_hdd.sv
dv/unit/hdd/tb_brc_hdd_nollr.sv
