dv/model/brc_model_pkg.sv
dv/model/selftest/tb_brc_model_selftest.sv
