-f rtl/brc.f
+incdir+dv/top
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_256x34.sv
dv/macros/fakeram7_64x21.sv
dv/macros/fakeram7_64x25.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_64x28.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
dv/model/brc_model_pkg.sv
dv/top/brc_tb_pkg.sv
dv/top/brc_tb_enc_pkg.sv
dv/top/brc_dec_in_if.sv
dv/top/brc_dec_out_if.sv
dv/top/brc_apb_if.sv
dv/top/tb_brc_top.sv
+define+BRC_TB_COMMIT_RDATA=dut.cm_rd_data
