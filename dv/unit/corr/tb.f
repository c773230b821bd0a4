+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/pkg/brc_gf_pkg.sv
rtl/pkg/brc_gf_rom_pkg.sv
rtl/pkg/brc_soft_pkg.sv
rtl/hdd/brc_hdd_pkg.sv
rtl/soft/brc_era_pkg.sv
rtl/soft/brc_era_forney.sv
rtl/soft/brc_era_core.sv
rtl/corr/brc_corr_vpoly.sv
rtl/corr/brc_corr_chien.sv
rtl/corr/brc_corr_change.sv
rtl/corr/brc_corr_terms.sv
rtl/corr/brc_corr_commit.sv
rtl/corr/brc_corr_unreliable.sv
rtl/corr/brc_corr.sv
dv/model/brc_model_pkg.sv
dv/unit/corr/tb_brc_corr.sv
