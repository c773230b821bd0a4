+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/pkg/brc_gf_pkg.sv
rtl/pkg/brc_gf_rom_pkg.sv
rtl/pkg/brc_soft_pkg.sv
rtl/combine/brc_combine_pkg.sv
rtl/csr/brc_csr_pkg.sv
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
rtl/sel/brc_sel_pkg.sv
rtl/sel/brc_sel_sort.sv
rtl/sel/brc_sel_syn.sv
rtl/sel/brc_sel_hold.sv
rtl/sel/brc_sel_store.sv
rtl/sel/brc_sel.sv
rtl/soft/brc_era_pkg.sv
rtl/soft/brc_era_forney.sv
rtl/soft/brc_era_core.sv
rtl/reenc/brc_reenc.sv
rtl/interp/brc_interp_pkg.sv
rtl/interp/brc_interp_pipe.sv
rtl/interp/brc_interp_walk.sv
rtl/interp/brc_interp_core.sv
rtl/interp/brc_interp.sv
rtl/psel/brc_psel_pkg.sv
rtl/psel/brc_psel_roots.sv
rtl/psel/brc_psel.sv
rtl/corr/brc_corr_vpoly.sv
rtl/corr/brc_corr_chien.sv
rtl/corr/brc_corr_change.sv
rtl/corr/brc_corr_terms.sv
rtl/corr/brc_corr_commit.sv
rtl/corr/brc_corr_unreliable.sv
rtl/corr/brc_corr.sv
rtl/soft/brc_soft_engine.sv
rtl/sched/brc_sched_order.sv
rtl/sched/brc_sched_urgency.sv
rtl/sched/brc_sched_backlog.sv
rtl/sched/brc_sched_long.sv
rtl/sched/brc_sched_admit.sv
rtl/sched/brc_sched_load.sv
rtl/sched/brc_sched_expiry.sv
rtl/sched/brc_sched_soft.sv
rtl/sched/brc_sched_engine.sv
rtl/sched/brc_sched_free.sv
rtl/sched/brc_sched_table.sv
rtl/sched/brc_sched_candidate.sv
rtl/sched/brc_sched_record.sv
rtl/sched/brc_sched.sv
rtl/obuf/brc_obuf_store.sv
rtl/obuf/brc_obuf.sv
rtl/combine/brc_combine_slot.sv
rtl/combine/brc_combine.sv
rtl/adapt/brc_adapt.sv
rtl/csr/brc_csr_deadline.sv
rtl/csr/brc_csr_profiles.sv
rtl/csr/brc_csr_records.sv
rtl/csr/brc_csr_counters.sv
rtl/csr/brc_csr_slots.sv
rtl/csr/brc_csr.sv
rtl/enc/brc_enc_gen.sv
rtl/enc/brc_enc_step.sv
rtl/enc/brc_enc.sv
rtl/top/brc_top.sv
