+incdir+rtl/include
rtl/sel/brc_sel_sort.sv
dv/formal/sel/brc_sel_sort_formal.sv
dv/formal/sel/tb_brc_sel_sort_formal.sv
