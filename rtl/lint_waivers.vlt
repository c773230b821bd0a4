`verilator_config

// The assertion macros disable on the asynchronous reset, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// Padding bits above WIDTH in the last column of macros are never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/brc_ram_1r1w.sv" -match "*rd_data_pad*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/brc_ram_1rw.sv" -match "*rdata_pad*"

// Package helpers take the whole profile for the callers' convenience and read only the code fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/brc_pkg.sv" -match "*Bits of function variable are not used: 'p'*"

// Raised by combining, which is not built yet
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/brc_pkg.sv" -match "*'IRQ_COMBINE'*"

// Encoder inputs are idle until the encoder is built
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/brc_top.sv" -match "*'s_enc_t*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/brc_top.sv" -match "*'m_enc_tready_i'*"

// Pass-2 fan-out feeds the soft path and combining, which are not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/brc_top.sv" -match "*'p2_*"
