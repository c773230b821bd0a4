[tasks]
sort
sort_wide
sort_cover
queue
array
store0
store1
cover

[options]
sort: mode prove
sort: depth 4
sort_wide: mode prove
sort_wide: depth 4
sort_cover: mode cover
sort_cover: depth 6
queue: mode prove
queue: depth 2
array: mode prove
array: depth 1
store0: mode prove
store0: depth 1
store1: mode prove
store1: depth 1
cover: mode cover
cover: depth 16

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
sort: read_slang -DFORMAL --top brc_sel_sort_formal brc_sel_sort.sv brc_sel_sort_formal.sv
sort_cover: read_slang -DFORMAL --top brc_sel_sort_formal brc_sel_sort.sv brc_sel_sort_formal.sv
sort_wide: read_slang -DFORMAL -G WORD_ROWS=3 --top brc_sel_sort_formal brc_sel_sort.sv brc_sel_sort_formal.sv
queue: read_slang -DFORMAL -G CHECK_DATA=0 --top brc_sel_formal brc_pkg.sv brc_gf_pkg.sv brc_gf_rom_pkg.sv brc_soft_pkg.sv brc_hdd_pkg.sv brc_sel_pkg.sv brc_ram_1r1w.sv brc_sel_sort.sv brc_sel_syn.sv brc_sel_hold.sv brc_sel_store.sv brc_sel.sv brc_sel_check.sv brc_sel_formal.sv
array: read_slang -DFORMAL --top brc_sel_formal brc_pkg.sv brc_gf_pkg.sv brc_gf_rom_pkg.sv brc_soft_pkg.sv brc_hdd_pkg.sv brc_sel_pkg.sv brc_ram_1r1w.sv brc_sel_sort.sv brc_sel_syn.sv brc_sel_hold.sv brc_sel_store.sv brc_sel.sv brc_sel_check.sv brc_sel_formal.sv
store0: read_slang -DFORMAL --top brc_sel_formal brc_pkg.sv brc_gf_pkg.sv brc_gf_rom_pkg.sv brc_soft_pkg.sv brc_hdd_pkg.sv brc_sel_pkg.sv brc_ram_1r1w.sv brc_sel_sort.sv brc_sel_syn.sv brc_sel_hold.sv brc_sel_store.sv brc_sel.sv brc_sel_check.sv brc_sel_formal.sv
store1: read_slang -DFORMAL --top brc_sel_formal brc_pkg.sv brc_gf_pkg.sv brc_gf_rom_pkg.sv brc_soft_pkg.sv brc_hdd_pkg.sv brc_sel_pkg.sv brc_ram_1r1w.sv brc_sel_sort.sv brc_sel_syn.sv brc_sel_hold.sv brc_sel_store.sv brc_sel.sv brc_sel_check.sv brc_sel_formal.sv
cover: read_slang -DFORMAL --top brc_sel_formal brc_pkg.sv brc_gf_pkg.sv brc_gf_rom_pkg.sv brc_soft_pkg.sv brc_hdd_pkg.sv brc_sel_pkg.sv brc_ram_1r1w.sv brc_sel_sort.sv brc_sel_syn.sv brc_sel_hold.sv brc_sel_store.sv brc_sel.sv brc_sel_check.sv brc_sel_formal.sv
sort: prep -top brc_sel_sort_formal
sort_wide: prep -top brc_sel_sort_formal
sort_cover: prep -top brc_sel_sort_formal
queue: prep -flatten -top brc_sel_formal
array: prep -flatten -top brc_sel_formal
store0: prep -flatten -top brc_sel_formal
store1: prep -flatten -top brc_sel_formal
cover: prep -flatten -top brc_sel_formal
queue: chformal -remove c:*a_arrival_order c:*a_key_order c:*a_valid_prefix c:*a_load_filled
array: chformal -remove c:*d_store c:*d_read c:*d_mapped c:*d_entry c:u_check.g_data.*
array: chformal -assert2assume c:* c:*g_data.* c:*a_arrival_order c:*a_key_order c:*a_valid_prefix c:*a_load_filled %u %u %u %u %d
array: cutpoint w:u_dut.u_store.*mem_q w:u_dut.u_store.*rd_data_q w:u_dut.u_hold.stage_*
store0: chformal -remove c:*g_port?1?.*
store0: chformal -assert2assume c:* c:*g_port?0?.* c:*d_mapped c:*d_entry %u %u %d
store0: cutpoint w:u_dut.u_sort.*_q w:u_dut.u_syn.syn_q w:u_dut.s0_metric_q w:u_dut.u_hold.stage_* w:u_dut.u_store.g_port?1?.*mem_q w:u_dut.u_store.g_port?1?.*rd_data_q
store1: chformal -remove c:*g_port?0?.*
store1: chformal -assert2assume c:* c:*g_port?1?.* c:*d_mapped c:*d_entry %u %u %d
store1: cutpoint w:u_dut.u_sort.*_q w:u_dut.u_syn.syn_q w:u_dut.s0_metric_q w:u_dut.u_hold.stage_* w:u_dut.u_store.g_port?0?.*mem_q w:u_dut.u_store.g_port?0?.*rd_data_q
cover: chformal -remove c:u_dut.* c:u_dut.c_discard c:u_dut.c_hold_drop c:u_dut.c_commit_abort %u %u %d
cover: chformal -assert -remove
cover: cutpoint w:u_dut.u_sort.*_q w:u_dut.u_syn.syn_q w:u_dut.s0_metric_q w:u_dut.u_hold.stage_* w:u_dut.u_hold.unrel_q w:u_dut.u_hold.syn_q w:u_dut.u_store.*mem_q w:u_dut.u_store.*rd_data_q
~sort_cover: opt_clean

[files]
brc_assert.svh rtl/include/brc_assert.svh
brc_pkg.sv rtl/pkg/brc_pkg.sv
brc_gf_pkg.sv rtl/pkg/brc_gf_pkg.sv
brc_gf_rom_pkg.sv rtl/pkg/brc_gf_rom_pkg.sv
brc_soft_pkg.sv rtl/pkg/brc_soft_pkg.sv
brc_hdd_pkg.sv rtl/hdd/brc_hdd_pkg.sv
brc_sel_pkg.sv rtl/sel/brc_sel_pkg.sv
brc_sel_sort.sv rtl/sel/brc_sel_sort.sv
brc_sel_syn.sv rtl/sel/brc_sel_syn.sv
brc_sel_hold.sv rtl/sel/brc_sel_hold.sv
brc_sel_store.sv rtl/sel/brc_sel_store.sv
brc_sel.sv rtl/sel/brc_sel.sv
brc_ram_1r1w.sv dv/formal/sel/brc_ram_1r1w.sv
brc_sel_check.sv dv/formal/sel/brc_sel_check.sv
brc_sel_formal.sv dv/formal/sel/brc_sel_formal.sv
brc_sel_sort_formal.sv dv/formal/sel/brc_sel_sort_formal.sv
