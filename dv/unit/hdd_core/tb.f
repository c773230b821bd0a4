+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/pkg/brc_gf_pkg.sv
rtl/pkg/brc_gf_rom_pkg.sv
rtl/hdd/brc_hdd_pkg.sv
rtl/hdd/brc_hdd_syn.sv
rtl/hdd/brc_hdd_bm.sv
rtl/hdd/brc_hdd_chien.sv
rtl/hdd/brc_hdd_core.sv
dv/model/brc_model_pkg.sv
dv/unit/hdd_core/tb_brc_hdd_core.sv
