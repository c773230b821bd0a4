+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/pkg/brc_soft_pkg.sv
rtl/sched/brc_sched_order.sv
rtl/sched/brc_sched_urgency.sv
rtl/sched/brc_sched_backlog.sv
rtl/sched/brc_sched_long.sv
rtl/sched/brc_sched_admit.sv
rtl/sched/brc_sched_load.sv
rtl/sched/brc_sched_expiry.sv
rtl/sched/brc_sched_engine.sv
rtl/sched/brc_sched_soft.sv
rtl/sched/brc_sched_free.sv
rtl/sched/brc_sched_table.sv
rtl/sched/brc_sched_candidate.sv
rtl/sched/brc_sched_record.sv
rtl/sched/brc_sched.sv
dv/unit/sched/tb_brc_sched.sv
