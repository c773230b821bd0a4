`verilator_config

// The assertion macros disable on the asynchronous reset, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// The last stage of the reset synchronizer is both a stage of its own chain and the released reset
lint_off -rule SYNCASYNCNET -file "*rtl/common/brc_rst_sync.sv" -match "*'*u_rst_sync.sync_q'*"

// Padding bits above WIDTH in the last column of macros are never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/brc_ram_1r1w.sv" -match "*rd_data_pad*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/brc_ram_1rw.sv" -match "*rdata_pad*"

// Package helpers take the whole profile for the callers' convenience and read only the code fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/brc_pkg.sv" -match "*Bits of function variable are not used: 'p'*"

// Pass-2 fan-out has no reader in the build without the soft path and combining
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/brc_top.sv" -match "*'p2_*"

// Ingest forms ready from the skid count, and the full flag feeds only the overflow assertion
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingest/brc_ingest.sv" -match "*'skid_full'*"

// The beat to the hard decoder carries hard decisions and erasures, and the hard decoder forms
// reliability and the weak bit again from the LLRs it keeps
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingest/brc_ingest.sv" -match "*'metric'*"

// The encoder takes no part in threshold adaptation, whose fields are the low 24 bits of a profile
lint_off -rule UNUSEDSIGNAL -file "*rtl/enc/brc_enc.sv" -match "*'first_profile'[23:0]*"

// Combining keeps the LLRs of a word whatever engine its job is bound to
lint_off -rule UNUSEDSIGNAL -file "*rtl/combine/brc_combine.sv" -match "*'admit_i'[53]*"

// The lag of the backlog sums is the specification's figure, which the backlog unit testbench
// holds the unit to; the unit writes its two register stages out
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/brc_soft_pkg.sv" -match "*'BACKLOG_LAG'*"
