[tasks]
safety
progress
cover

[options]
safety: mode prove
safety: depth 4
progress: mode prove
progress: depth 13
cover: mode cover
cover: depth 16

[engines]
safety: smtbmc yices
progress: smtbmc yices
cover: smtbmc yices

[script]
~progress: read_slang -DFORMAL -G CHECK_PROGRESS=0 --top brc_sched_formal brc_pkg.sv brc_sched_order.sv brc_sched.sv brc_sched_formal.sv
progress: read_slang -DFORMAL -G PROGRESS_BOUND=11 --top brc_sched_formal brc_pkg.sv brc_sched_order.sv brc_sched.sv brc_sched_formal.sv
prep -top brc_sched_formal
cutpoint w:u_dut.u_order.prec_q w:u_dut.u_order.sweep_stale
progress: chformal -assert2assume c:* c:*p_head_progress %d

[files]
brc_assert.svh rtl/include/brc_assert.svh
brc_pkg.sv rtl/pkg/brc_pkg.sv
brc_sched_order.sv rtl/sched/brc_sched_order.sv
brc_sched.sv rtl/sched/brc_sched.sv
brc_sched_formal.sv dv/formal/sched/brc_sched_formal.sv
