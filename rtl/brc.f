+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/pkg/brc_gf_pkg.sv
rtl/pkg/brc_gf_rom_pkg.sv
rtl/pkg/brc_soft_pkg.sv
rtl/common/brc_rst_sync.sv
rtl/common/brc_fifo.sv
rtl/common/brc_ram_1rw.sv
rtl/common/brc_ram_1r1w.sv
rtl/ingest/brc_sym_metric.sv
rtl/ingest/brc_ingest.sv
rtl/hdd/brc_hdd_pkg.sv
rtl/hdd/brc_hdd_word_pkg.sv
rtl/hdd/brc_hdd_syn.sv
rtl/hdd/brc_hdd_bm.sv
rtl/hdd/brc_hdd_chien.sv
rtl/hdd/brc_hdd_core.sv
rtl/hdd/brc_hdd_ring.sv
rtl/hdd/brc_hdd_epbuf.sv
rtl/hdd/brc_hdd_spacing.sv
rtl/hdd/brc_hdd_pass2.sv
rtl/hdd/brc_hdd.sv
rtl/sched/brc_sched_order.sv
rtl/sched/brc_sched.sv
rtl/obuf/brc_obuf_store.sv
rtl/obuf/brc_obuf.sv
rtl/csr/brc_csr.sv
rtl/enc/brc_enc_gen.sv
rtl/enc/brc_enc_step.sv
rtl/enc/brc_enc.sv
rtl/top/brc_top.sv
