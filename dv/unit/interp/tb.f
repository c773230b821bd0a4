+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/pkg/brc_gf_pkg.sv
rtl/pkg/brc_gf_rom_pkg.sv
rtl/pkg/brc_soft_pkg.sv
rtl/hdd/brc_hdd_pkg.sv
rtl/interp/brc_interp_pkg.sv
rtl/psel/brc_psel_pkg.sv
-y rtl/interp
-y rtl/psel
-y rtl/common
-y dv/macros
+libext+.sv
dv/model/brc_model_pkg.sv
dv/unit/interp/tb_brc_interp.sv
dv/unit/interp/tb_brc_interp_p2.sv
dv/unit/interp/tb_brc_interp_p1.sv
