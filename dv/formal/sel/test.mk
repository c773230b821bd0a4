TESTS += sel_sort_props
sel_sort_props_TB   := dv/formal/sel/tb.f
sel_sort_props_TOP  := tb_brc_sel_sort_formal
sel_sort_props_ARGS := +seed=1 +cycles=20000
