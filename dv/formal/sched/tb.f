+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/pkg/brc_soft_pkg.sv
rtl/sched/brc_sched_order.sv
rtl/sched/brc_sched_urgency.sv
rtl/sched/brc_sched_soft.sv
rtl/sched/brc_sched.sv
dv/formal/sched/brc_sched_formal.sv
dv/formal/sched/tb_brc_sched_formal.sv
