# Re-encoder weight_valid_q reset value

# The re-encoder has no parameters, so it is checked at its only size. gold/ is
# the unchanged rtl/ and gate/ the mutated copy, both linked into the working
# folder by the mutant runner. BRC_NO_ASSERT leaves out the simulation-only
# checks, which are not part of the design. The erasure core is not mutated and
# is read as a black box in both copies; its inputs are still matched and proved
# equal.

# Async resets are converted to synchronous ones. Both copies are taken to start
# from the same reset state: gold registers start unknown, and a gate output is
# only compared where the gold output is known.

[gold]
read_slang -D BRC_NO_ASSERT -I gold/include gold/pkg/brc_pkg.sv gold/pkg/brc_gf_pkg.sv gold/pkg/brc_gf_rom_pkg.sv gold/pkg/brc_soft_pkg.sv gold/soft/brc_era_pkg.sv gold/soft/brc_era_forney.sv gold/soft/brc_era_core.sv gold/reenc/brc_reenc.sv --top brc_reenc --keep-hierarchy
blackbox brc_era_core*
prep -top brc_reenc
memory_map
async2sync

[gate]
read_slang -D BRC_NO_ASSERT -I gate/include gate/pkg/brc_pkg.sv gate/pkg/brc_gf_pkg.sv gate/pkg/brc_gf_rom_pkg.sv gate/pkg/brc_soft_pkg.sv gate/soft/brc_era_pkg.sv gate/soft/brc_era_forney.sv gate/soft/brc_era_core.sv gate/reenc/brc_reenc.sv --top brc_reenc --keep-hierarchy
blackbox brc_era_core*
prep -top brc_reenc
memory_map
async2sync

# Leave the mutated register unmatched, so it differs only inside its readers
[match *]
gold-nomatch weight_valid_q

[collect *]
join *

# Give the readers of the register the state register behind start_ready_o
[partition *]
amend start_ready_o
amend state_q

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
