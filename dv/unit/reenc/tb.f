+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/pkg/brc_gf_pkg.sv
rtl/pkg/brc_gf_rom_pkg.sv
rtl/pkg/brc_soft_pkg.sv
rtl/soft/brc_era_pkg.sv
rtl/soft/brc_era_forney.sv
rtl/soft/brc_era_core.sv
rtl/reenc/brc_reenc.sv
dv/model/brc_model_pkg.sv
dv/unit/reenc/tb_brc_era_core.sv
dv/unit/reenc/tb_brc_reenc.sv
dv/unit/reenc/tb_brc_era_core_vpoly.sv
