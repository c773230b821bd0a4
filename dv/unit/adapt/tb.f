+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/adapt/brc_adapt.sv
dv/model/brc_model_pkg.sv
dv/unit/adapt/tb_brc_adapt.sv
