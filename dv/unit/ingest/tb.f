+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/combine/brc_combine_pkg.sv
rtl/common/brc_fifo.sv
rtl/ingest/brc_sym_metric.sv
rtl/ingest/brc_ingest.sv
dv/model/brc_model_pkg.sv
dv/unit/ingest/tb_brc_ingest.sv
