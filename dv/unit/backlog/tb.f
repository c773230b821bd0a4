+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/pkg/brc_soft_pkg.sv
rtl/sched/brc_sched_backlog.sv
dv/unit/backlog/tb_brc_sched_backlog.sv
