+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/sched/brc_sched_order.sv
rtl/sched/brc_sched.sv
dv/unit/sched/tb_brc_sched.sv
