[tasks]
safety
progress
cover
soft_safety
soft_progress
soft_cover
soft2_safety
soft2_progress
soft2_cover

[options]
safety: mode prove
safety: depth 4
progress: mode prove
progress: depth 13
cover: mode cover
cover: depth 16
soft_safety: mode prove
soft_safety: depth 4
soft_progress: mode prove
soft_progress: depth 14
soft_cover: mode cover
soft_cover: depth 27
soft2_safety: mode prove
soft2_safety: depth 4
soft2_progress: mode prove
soft2_progress: depth 14
soft2_cover: mode cover
soft2_cover: depth 27

[engines]
safety: smtbmc bitwuzla
progress: smtbmc bitwuzla
cover: smtbmc yices
soft_safety: smtbmc bitwuzla
soft_progress: smtbmc bitwuzla
soft_cover: smtbmc bitwuzla
soft2_safety: smtbmc bitwuzla
soft2_progress: smtbmc bitwuzla
soft2_cover: smtbmc bitwuzla

[script]
safety: read_slang -DFORMAL -G CHECK_PROGRESS=0 --top brc_sched_formal -I rtl/include rtl/pkg/brc_pkg.sv rtl/pkg/brc_soft_pkg.sv rtl/sched/*.sv brc_sched_formal.sv
cover: read_slang -DFORMAL -G CHECK_PROGRESS=0 --top brc_sched_formal -I rtl/include rtl/pkg/brc_pkg.sv rtl/pkg/brc_soft_pkg.sv rtl/sched/*.sv brc_sched_formal.sv
progress: read_slang -DFORMAL -G PROGRESS_BOUND=11 --top brc_sched_formal -I rtl/include rtl/pkg/brc_pkg.sv rtl/pkg/brc_soft_pkg.sv rtl/sched/*.sv brc_sched_formal.sv
soft_safety: read_slang -DFORMAL -G SOFT_ENGINES=1 -G CHECK_PROGRESS=0 --top brc_sched_soft_formal -I rtl/include rtl/pkg/brc_pkg.sv rtl/pkg/brc_soft_pkg.sv rtl/sched/*.sv brc_sched_soft_formal.sv
soft_cover: read_slang -DFORMAL -G SOFT_ENGINES=1 -G CHECK_PROGRESS=0 -G WORDS_MAX=1 --top brc_sched_soft_formal -I rtl/include rtl/pkg/brc_pkg.sv rtl/pkg/brc_soft_pkg.sv rtl/sched/*.sv brc_sched_soft_formal.sv
soft_progress: read_slang -DFORMAL -G SOFT_ENGINES=1 --top brc_sched_soft_formal -I rtl/include rtl/pkg/brc_pkg.sv rtl/pkg/brc_soft_pkg.sv rtl/sched/*.sv brc_sched_soft_formal.sv
soft2_safety: read_slang -DFORMAL -G SOFT_ENGINES=2 -G CHECK_PROGRESS=0 --top brc_sched_soft_formal -I rtl/include rtl/pkg/brc_pkg.sv rtl/pkg/brc_soft_pkg.sv rtl/sched/*.sv brc_sched_soft_formal.sv
soft2_cover: read_slang -DFORMAL -G SOFT_ENGINES=2 -G CHECK_PROGRESS=0 -G WORDS_MAX=4 --top brc_sched_soft_formal -I rtl/include rtl/pkg/brc_pkg.sv rtl/pkg/brc_soft_pkg.sv rtl/sched/*.sv brc_sched_soft_formal.sv
soft2_progress: read_slang -DFORMAL -G SOFT_ENGINES=2 --top brc_sched_soft_formal -I rtl/include rtl/pkg/brc_pkg.sv rtl/pkg/brc_soft_pkg.sv rtl/sched/*.sv brc_sched_soft_formal.sv
safety: prep -top brc_sched_formal
progress: prep -top brc_sched_formal
cover: prep -top brc_sched_formal
soft_safety: prep -top brc_sched_soft_formal
soft_progress: prep -top brc_sched_soft_formal
soft_cover: prep -top brc_sched_soft_formal
soft2_safety: prep -top brc_sched_soft_formal
soft2_progress: prep -top brc_sched_soft_formal
soft2_cover: prep -top brc_sched_soft_formal
cutpoint w:u_dut.u_urgency.u_order.prec_q w:u_dut.u_urgency.u_order.sweep_stale
cutpoint w:u_dut.u_urgency.e1_time_q w:u_dut.u_urgency.e2_deadline_q w:u_dut.u_urgency.e2_joined_q
cutpoint w:u_dut.u_urgency.e3_key_q w:u_dut.u_urgency.e3_urgency_q w:u_dut.u_urgency.p2_key_q
cutpoint w:u_dut.u_urgency.p2_tap_q w:u_dut.u_urgency.p2_tap_valid_q
cutpoint w:u_dut.u_urgency.joined_q w:u_dut.u_urgency.left_q
cutpoint w:u_dut.u_urgency.u_order.fold_key_q w:u_dut.u_urgency.u_order.fold_fresh_q
cutpoint w:u_dut.u_urgency.u_order.pub_q w:u_dut.u_urgency.u_order.tap_q
cutpoint w:u_dut.u_urgency.u_order.tap_valid_q w:u_dut.u_urgency.u_order.cmp_key_q
cutpoint w:u_dut.u_urgency.u_order.eff_q
soft_safety: cutpoint w:u_dut.g_soft.u_soft.u_expiry.reached_q w:u_dut.g_soft.u_soft.u_expiry.hopeless_q w:u_dut.g_soft.u_soft.u_admit.a5_fits
soft_progress: cutpoint w:u_dut.g_soft.u_soft.u_expiry.reached_q w:u_dut.g_soft.u_soft.u_expiry.hopeless_q w:u_dut.g_soft.u_soft.u_admit.a5_fits
soft_cover: cutpoint w:u_dut.g_soft.u_soft.u_expiry.reached_q w:u_dut.g_soft.u_soft.u_expiry.hopeless_q w:u_dut.g_soft.u_soft.u_admit.a5_fits
soft2_safety: cutpoint w:u_dut.g_soft.u_soft.u_expiry.reached_q w:u_dut.g_soft.u_soft.u_expiry.hopeless_q w:u_dut.g_soft.u_soft.u_admit.a5_fits
soft2_progress: cutpoint w:u_dut.g_soft.u_soft.u_expiry.reached_q w:u_dut.g_soft.u_soft.u_expiry.hopeless_q w:u_dut.g_soft.u_soft.u_admit.a5_fits
soft2_cover: cutpoint w:u_dut.g_soft.u_soft.u_expiry.reached_q w:u_dut.g_soft.u_soft.u_expiry.hopeless_q w:u_dut.g_soft.u_soft.u_admit.a5_fits
soft_safety: cutpoint w:u_dut.u_urgency.e2_guarded_q w:u_dut.u_urgency.e3_key_g_q w:u_dut.u_urgency.e3_urgency_g_q
soft_progress: cutpoint w:u_dut.u_urgency.e2_guarded_q w:u_dut.u_urgency.e3_key_g_q w:u_dut.u_urgency.e3_urgency_g_q
soft_cover: cutpoint w:u_dut.u_urgency.e2_guarded_q w:u_dut.u_urgency.e3_key_g_q w:u_dut.u_urgency.e3_urgency_g_q
soft2_safety: cutpoint w:u_dut.u_urgency.e2_guarded_q w:u_dut.u_urgency.e3_key_g_q w:u_dut.u_urgency.e3_urgency_g_q
soft2_progress: cutpoint w:u_dut.u_urgency.e2_guarded_q w:u_dut.u_urgency.e3_key_g_q w:u_dut.u_urgency.e3_urgency_g_q
soft2_cover: cutpoint w:u_dut.u_urgency.e2_guarded_q w:u_dut.u_urgency.e3_key_g_q w:u_dut.u_urgency.e3_urgency_g_q
soft_safety: cutpoint w:u_dut.u_urgency.p2_key_g_q w:u_dut.u_urgency.p2_tap_g_q w:u_dut.u_urgency.u_order.ug_q
soft_progress: cutpoint w:u_dut.u_urgency.p2_key_g_q w:u_dut.u_urgency.p2_tap_g_q w:u_dut.u_urgency.u_order.ug_q
soft_cover: cutpoint w:u_dut.u_urgency.p2_key_g_q w:u_dut.u_urgency.p2_tap_g_q w:u_dut.u_urgency.u_order.ug_q
soft2_safety: cutpoint w:u_dut.u_urgency.p2_key_g_q w:u_dut.u_urgency.p2_tap_g_q w:u_dut.u_urgency.u_order.ug_q
soft2_progress: cutpoint w:u_dut.u_urgency.p2_key_g_q w:u_dut.u_urgency.p2_tap_g_q w:u_dut.u_urgency.u_order.ug_q
soft2_cover: cutpoint w:u_dut.u_urgency.p2_key_g_q w:u_dut.u_urgency.p2_tap_g_q w:u_dut.u_urgency.u_order.ug_q
soft_safety: cutpoint w:u_dut.u_urgency.u_order.fold_guard_q w:u_dut.u_urgency.u_order.pub_guard_q w:u_dut.u_urgency.u_order.tap_guard_q
soft_progress: cutpoint w:u_dut.u_urgency.u_order.fold_guard_q w:u_dut.u_urgency.u_order.pub_guard_q w:u_dut.u_urgency.u_order.tap_guard_q
soft_cover: cutpoint w:u_dut.u_urgency.u_order.fold_guard_q w:u_dut.u_urgency.u_order.pub_guard_q w:u_dut.u_urgency.u_order.tap_guard_q
soft2_safety: cutpoint w:u_dut.u_urgency.u_order.fold_guard_q w:u_dut.u_urgency.u_order.pub_guard_q w:u_dut.u_urgency.u_order.tap_guard_q
soft2_progress: cutpoint w:u_dut.u_urgency.u_order.fold_guard_q w:u_dut.u_urgency.u_order.pub_guard_q w:u_dut.u_urgency.u_order.tap_guard_q
soft2_cover: cutpoint w:u_dut.u_urgency.u_order.fold_guard_q w:u_dut.u_urgency.u_order.pub_guard_q w:u_dut.u_urgency.u_order.tap_guard_q
soft2_safety: cutpoint w:u_dut.g_soft.u_soft.g_engine[0].u_engine.start_base_o w:u_dut.g_soft.u_soft.g_engine[0].u_engine.waiting_charge_o w:u_dut.g_soft.u_soft.g_engine[0].u_engine.corr_free_o
soft2_safety: cutpoint w:u_dut.g_soft.u_soft.g_engine[1].u_engine.start_base_o w:u_dut.g_soft.u_soft.g_engine[1].u_engine.waiting_charge_o w:u_dut.g_soft.u_soft.g_engine[1].u_engine.corr_free_o
soft2_progress: cutpoint w:u_dut.g_soft.u_soft.g_engine[0].u_engine.start_base_o w:u_dut.g_soft.u_soft.g_engine[0].u_engine.waiting_charge_o w:u_dut.g_soft.u_soft.g_engine[0].u_engine.corr_free_o
soft2_progress: cutpoint w:u_dut.g_soft.u_soft.g_engine[1].u_engine.start_base_o w:u_dut.g_soft.u_soft.g_engine[1].u_engine.waiting_charge_o w:u_dut.g_soft.u_soft.g_engine[1].u_engine.corr_free_o
soft2_cover: cutpoint w:u_dut.g_soft.u_soft.g_engine[0].u_engine.start_base_o w:u_dut.g_soft.u_soft.g_engine[0].u_engine.waiting_charge_o w:u_dut.g_soft.u_soft.g_engine[0].u_engine.corr_free_o
soft2_cover: cutpoint w:u_dut.g_soft.u_soft.g_engine[1].u_engine.start_base_o w:u_dut.g_soft.u_soft.g_engine[1].u_engine.waiting_charge_o w:u_dut.g_soft.u_soft.g_engine[1].u_engine.corr_free_o
chformal -remove c:*a_frame_fits* c:*a_rem_frame*
soft_safety: chformal -remove c:*a_finish_bound*
soft_progress: chformal -remove c:*a_finish_bound*
soft_cover: chformal -remove c:*a_finish_bound*
soft2_safety: chformal -remove c:*a_finish_bound*
soft2_progress: chformal -remove c:*a_finish_bound*
soft2_cover: chformal -remove c:*a_finish_bound*
soft_safety: chformal -remove c:*a_expire_end*
soft_cover: chformal -remove c:*a_expire_end*
soft2_safety: chformal -remove c:*a_expire_end*
soft2_cover: chformal -remove c:*a_expire_end*
soft_cover: chformal -remove -cover c:u_dut.*
soft_cover: chformal -remove -assert
soft2_cover: chformal -remove -cover c:u_dut.*
soft2_cover: chformal -remove -assert
opt_clean
progress: chformal -assert2assume c:* c:*p_head_progress %d
soft_progress: chformal -assert2assume c:* c:*p_head_progress c:*p_leave c:*a_expire_end* %u %d
soft2_progress: chformal -assert2assume c:* c:*p_head_progress c:*p_leave c:*a_expire_end* %u %d

[files]
rtl/include rtl/include
rtl/pkg rtl/pkg
rtl/sched rtl/sched
brc_sched_formal.sv dv/formal/sched/brc_sched_formal.sv
brc_sched_soft_formal.sv dv/formal/sched/brc_sched_soft_formal.sv
