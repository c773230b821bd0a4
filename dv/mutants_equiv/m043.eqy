# Register block, default of the controller-state read decode

# The decode's index is one bit wide and both values have their own branch, so
# the default branch is never taken. gold/ is the unchanged rtl/ and gate/ the
# mutated copy, both linked into the working folder by the mutant runner.
# BRC_NO_ASSERT leaves out the simulation-only checks. The block is checked at
# its default parameters.

# Async resets are converted to synchronous ones.

[gold]
read_slang -D BRC_NO_ASSERT -I gold/include gold/pkg/brc_pkg.sv gold/pkg/brc_soft_pkg.sv gold/combine/brc_combine_pkg.sv gold/csr/brc_csr_pkg.sv gold/common/brc_fifo.sv gold/csr/brc_csr_deadline.sv gold/csr/brc_csr_profiles.sv gold/csr/brc_csr_records.sv gold/csr/brc_csr_counters.sv gold/csr/brc_csr_slots.sv gold/csr/brc_csr.sv --top brc_csr
prep -top brc_csr
memory_map
async2sync

[gate]
read_slang -D BRC_NO_ASSERT -I gate/include gate/pkg/brc_pkg.sv gate/pkg/brc_soft_pkg.sv gate/combine/brc_combine_pkg.sv gate/csr/brc_csr_pkg.sv gate/common/brc_fifo.sv gate/csr/brc_csr_deadline.sv gate/csr/brc_csr_profiles.sv gate/csr/brc_csr_records.sv gate/csr/brc_csr_counters.sv gate/csr/brc_csr_slots.sv gate/csr/brc_csr.sv --top brc_csr
prep -top brc_csr
memory_map
async2sync

[collect *]
join *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
