# Polynomial selection pass buffer reset value

# gold/ is the unchanged rtl/ and gate/ the mutated copy, both linked into the
# working folder by the mutant runner. BRC_NO_ASSERT leaves out the
# simulation-only checks. The unit is checked at P = 2, the size of the
# reduced build, to keep well within the runner's time limit.

# The pass buffers and the decision's buffer index differ between the copies
# after reset, so they are left unmatched. The decision reads the index only
# when its pass flag is set, and a pass flag is set only in the cycle that
# writes its buffer entry.

[gold]
read_slang -D BRC_NO_ASSERT -G P=2 --unroll-limit 100000 -I gold/include gold/pkg/brc_pkg.sv gold/pkg/brc_gf_pkg.sv gold/pkg/brc_gf_rom_pkg.sv gold/pkg/brc_soft_pkg.sv gold/hdd/brc_hdd_pkg.sv gold/psel/brc_psel_pkg.sv gold/psel/brc_psel_roots.sv gold/psel/brc_psel.sv --top brc_psel
prep -top brc_psel -flatten
memory_map
async2sync

[gate]
read_slang -D BRC_NO_ASSERT -G P=2 --unroll-limit 100000 -I gate/include gate/pkg/brc_pkg.sv gate/pkg/brc_gf_pkg.sv gate/pkg/brc_gf_rom_pkg.sv gate/pkg/brc_soft_pkg.sv gate/hdd/brc_hdd_pkg.sv gate/psel/brc_psel_pkg.sv gate/psel/brc_psel_roots.sv gate/psel/brc_psel.sv --top brc_psel
prep -top brc_psel -flatten
memory_map
async2sync

[match *]
gold-nomatch pass_buf_q
gold-nomatch pass_buf_d
gold-nomatch dec_buf_q

# Bind the pass flags and the decision flags, so that the decision's partition
# holds their history. Cut there, a pass flag could rise without a buffer
# write, which gives a false counterexample.
[collect *]
join *
bind passed_q
bind passed_d
bind dec_pass_q
bind decided_pass
bind decided_interp

[partition *]
name decision dec_o

# The decision's partition holds both copies of the bound flags and the
# buffers. k-induction starts from states where the copies disagree, so that
# partition is proved by PDR.
[strategy sby]
use sby
noapply brc_psel.decision
depth 3
engine smtbmc bitwuzla

[strategy pdr]
use sby
apply brc_psel.decision
engine abc pdr
