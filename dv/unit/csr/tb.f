+incdir+rtl/include
rtl/pkg/brc_pkg.sv
rtl/pkg/brc_soft_pkg.sv
rtl/combine/brc_combine_pkg.sv
rtl/csr/brc_csr_pkg.sv
rtl/common/brc_rst_sync.sv
rtl/common/brc_fifo.sv
rtl/csr/brc_csr_deadline.sv
rtl/csr/brc_csr_profiles.sv
rtl/csr/brc_csr_records.sv
rtl/csr/brc_csr_counters.sv
rtl/csr/brc_csr_slots.sv
rtl/csr/brc_csr.sv
dv/unit/csr/tb_brc_csr.sv
