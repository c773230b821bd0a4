[tasks]
prove
wide
cover

[options]
prove: mode prove
prove: depth 4
wide: mode prove
wide: depth 4
cover: mode cover
cover: depth 6

[engines]
smtbmc yices

[script]
~wide: read_slang -DFORMAL --top brc_sel_sort_formal brc_sel_sort.sv brc_sel_sort_formal.sv
wide: read_slang -DFORMAL -G WORD_ROWS=3 --top brc_sel_sort_formal brc_sel_sort.sv brc_sel_sort_formal.sv
prep -top brc_sel_sort_formal

[files]
brc_assert.svh rtl/include/brc_assert.svh
brc_sel_sort.sv rtl/sel/brc_sel_sort.sv
brc_sel_sort_formal.sv dv/formal/sel/brc_sel_sort_formal.sv
