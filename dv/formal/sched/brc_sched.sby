[tasks]
safety
progress
cover
soft

[options]
safety: mode prove
safety: depth 4
progress: mode prove
progress: depth 13
cover: mode cover
cover: depth 16
soft: mode bmc
soft: depth 18

[engines]
safety: smtbmc yices
progress: smtbmc yices
cover: smtbmc yices
soft: abc bmc3

[script]
safety: read_slang -DFORMAL -G CHECK_PROGRESS=0 --top brc_sched_formal brc_pkg.sv brc_soft_pkg.sv brc_sched_order.sv brc_sched_urgency.sv brc_sched_soft.sv brc_sched.sv brc_sched_formal.sv
cover: read_slang -DFORMAL -G CHECK_PROGRESS=0 --top brc_sched_formal brc_pkg.sv brc_soft_pkg.sv brc_sched_order.sv brc_sched_urgency.sv brc_sched_soft.sv brc_sched.sv brc_sched_formal.sv
progress: read_slang -DFORMAL -G PROGRESS_BOUND=11 --top brc_sched_formal brc_pkg.sv brc_soft_pkg.sv brc_sched_order.sv brc_sched_urgency.sv brc_sched_soft.sv brc_sched.sv brc_sched_formal.sv
soft: read_slang -DFORMAL -G WORDS_MAX=2 --top brc_sched_soft_formal brc_pkg.sv brc_soft_pkg.sv brc_sched_order.sv brc_sched_urgency.sv brc_sched_soft.sv brc_sched.sv brc_sched_soft_formal.sv
~soft: prep -top brc_sched_formal
soft: prep -top brc_sched_soft_formal
soft: cutpoint w:u_dut.g_soft.u_soft.reached_q w:u_dut.g_soft.u_soft.hopeless_q w:u_dut.g_soft.u_soft.a5_fits
soft: cutpoint w:u_dut.g_soft.u_soft.ug_job_q w:u_dut.g_soft.u_soft.ug_budget_q w:u_dut.g_soft.u_soft.a3_first_q
soft: cutpoint w:u_dut.g_soft.u_soft.a4_rest_q w:u_dut.g_soft.u_soft.a5_span_q w:u_dut.g_soft.u_soft.a4_finish_prep_q
soft: cutpoint w:u_dut.g_soft.u_soft.a5_finish_prep_q w:u_dut.g_soft.u_soft.a5_finish_queue_q
soft: cutpoint w:u_dut.g_soft.u_soft.a5_urgency_q w:u_dut.g_soft.u_soft.engine_end_q
soft: cutpoint w:u_dut.g_soft.u_soft.waiting_span_q w:u_dut.g_soft.u_soft.span_q w:u_dut.g_soft.u_soft.a2_pace_q
soft: cutpoint w:u_dut.g_soft.u_soft.a3_groups_q w:u_dut.g_soft.u_soft.a3_step_q w:u_dut.g_soft.u_soft.budget_q
soft: cutpoint w:u_dut.u_urgency.e2_guarded_q w:u_dut.u_urgency.e3_key_g_q w:u_dut.u_urgency.e3_urgency_g_q
soft: cutpoint w:u_dut.u_urgency.p2_key_g_q w:u_dut.u_urgency.p2_tap_g_q w:u_dut.u_urgency.u_order.ug_q
soft: cutpoint w:u_dut.u_urgency.u_order.fold_guard_q w:u_dut.u_urgency.u_order.pub_guard_q w:u_dut.u_urgency.u_order.tap_guard_q
cutpoint w:u_dut.u_urgency.u_order.prec_q w:u_dut.u_urgency.u_order.sweep_stale
cutpoint w:u_dut.u_urgency.e1_time_q w:u_dut.u_urgency.e2_deadline_q w:u_dut.u_urgency.e2_joined_q
cutpoint w:u_dut.u_urgency.e3_key_q w:u_dut.u_urgency.e3_urgency_q w:u_dut.u_urgency.p2_key_q
cutpoint w:u_dut.u_urgency.p2_tap_q w:u_dut.u_urgency.p2_tap_valid_q
cutpoint w:u_dut.u_urgency.joined_q w:u_dut.u_urgency.left_q
cutpoint w:u_dut.u_urgency.u_order.fold_key_q w:u_dut.u_urgency.u_order.fold_fresh_q
cutpoint w:u_dut.u_urgency.u_order.pub_q w:u_dut.u_urgency.u_order.tap_q
cutpoint w:u_dut.u_urgency.u_order.tap_valid_q w:u_dut.u_urgency.u_order.cmp_key_q
cutpoint w:u_dut.u_urgency.u_order.eff_q
opt_clean
progress: chformal -assert2assume c:* c:*p_head_progress %d

[files]
brc_assert.svh rtl/include/brc_assert.svh
brc_pkg.sv rtl/pkg/brc_pkg.sv
brc_soft_pkg.sv rtl/pkg/brc_soft_pkg.sv
brc_sched_order.sv rtl/sched/brc_sched_order.sv
brc_sched_urgency.sv rtl/sched/brc_sched_urgency.sv
brc_sched_soft.sv rtl/sched/brc_sched_soft.sv
brc_sched.sv rtl/sched/brc_sched.sv
brc_sched_formal.sv dv/formal/sched/brc_sched_formal.sv
brc_sched_soft_formal.sv dv/formal/sched/brc_sched_soft_formal.sv
