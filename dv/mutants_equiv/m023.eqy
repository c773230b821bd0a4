# Interpolator pass backward flag

# gold/ is the unchanged rtl/ and gate/ the mutated copy, both linked into the
# working folder by the mutant runner. BRC_NO_ASSERT leaves out the
# simulation-only checks, which are the only readers of the flag. The unit is
# checked at P = 2, the size of the reduced build, to keep well within the
# runner's time limit. Every interpolator core is the same code.

# The flag is bit 65 of the pass constants. Split the three wires that carry it
# into bits, so that the flag alone can be left unmatched while every other bit
# and every port is still matched and proved. Were the flag read by real logic,
# the partition of that logic would hold both copies of the flag register and
# fail.

[gold]
read_slang -D BRC_NO_ASSERT -G P=2 -I gold/include gold/pkg/brc_pkg.sv gold/pkg/brc_gf_pkg.sv gold/pkg/brc_gf_rom_pkg.sv gold/pkg/brc_soft_pkg.sv gold/interp/brc_interp_pkg.sv gold/interp/brc_interp_walk.sv gold/interp/brc_interp_pipe.sv gold/interp/brc_interp_core.sv gold/interp/brc_interp.sv --top brc_interp
prep -top brc_interp -flatten
memory_map
splitnets -format _ w:*u_core.pass_d w:*u_core.pass_q w:*u_pipe.pass_i
async2sync

[gate]
read_slang -D BRC_NO_ASSERT -G P=2 -I gate/include gate/pkg/brc_pkg.sv gate/pkg/brc_gf_pkg.sv gate/pkg/brc_gf_rom_pkg.sv gate/pkg/brc_soft_pkg.sv gate/interp/brc_interp_pkg.sv gate/interp/brc_interp_walk.sv gate/interp/brc_interp_pipe.sv gate/interp/brc_interp_core.sv gate/interp/brc_interp.sv --top brc_interp
prep -top brc_interp -flatten
memory_map
splitnets -format _ w:*u_core.pass_d w:*u_core.pass_q w:*u_pipe.pass_i
async2sync

[match *]
gold-nomatch *u_core.pass_d_65
gold-nomatch *u_core.pass_q_65
gold-nomatch *u_pipe.pass_i_65

# Prove the split bits of each wire together
[collect *]
join *
group *u_core.pass_d_*
group *u_core.pass_q_*
group *u_pipe.pass_i_*

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
