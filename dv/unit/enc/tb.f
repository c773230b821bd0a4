+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/pkg/brc_gf_pkg.sv
rtl/common/brc_fifo.sv
rtl/enc/brc_enc_gen.sv
rtl/enc/brc_enc_step.sv
rtl/enc/brc_enc.sv
dv/model/brc_model_pkg.sv
dv/unit/enc/tb_brc_enc.sv
