# Boracite-RS

Boracite-RS is a Reed-Solomon codec IP block for run-time GF(2^10) codes of up
to 512 symbols with up to 48 parity symbols, written in SystemVerilog for the
read channel of a tape drive. Every codeword crosses a four-symbol-a-cycle
errors-and-erasures hard decoder with constant latency and leaves in its
stream's order, corrected or marked uncorrectable with its erasure flags. The
low-complexity Chase soft decoder, LLR combining and the encoder are specified
but not built yet (see Known issues).

```
 s_dec (200b AXI-S) --> brc_ingest --> brc_hdd --pass 2--+--> brc_obuf (codeword store) --> m_dec (40b AXI-S)
                          |  skid,        |  syndromes,   |
                          |  profile,     |  BM, Chien,   +--> soft path and combining (not built)
                          |  metrics      |  Forney,
                          v               v  verdict
                      brc_sched (job table, stream lists, deadline order, records)
                          ^
 APB4 --> brc_csr (profiles, APPLY, time base, counters, record FIFO, irq)
 s_enc, m_enc: idle until the encoder is built
```

## Features

* GF(2^10) with x^10 + x^3 + 1, first root α^1, four run-time profiles of
  (n, k) with n ≤ 512 and 2 ≤ n − k ≤ 48, shadowed and applied between words.
* 200-bit decoder input (four symbols of ten 5-bit LLRs a beat) with stream,
  profile and tag in tuser; symbol reliability, weak bit and erasure flag per
  symbol.
* Hard decoder: 4-parallel syndromes, a systolic inversionless
  Berlekamp-Massey for errors and erasures, 8-parallel Chien search and Forney
  with the error pattern's syndromes rechecked before any symbol is written.
  Latency is constant per profile.
* 64-slot codeword store with cut-through output, data-only or full-codeword
  output, per-lane erasure flags and per-word outcome, reason, path and error
  count.
* Scheduler with per-stream in-order release, earliest effective deadline
  first among streams, and completion records read over APB.
* Builds: full (`SOFT_EN=1 COMBINE_EN=1`, default), hard-only
  (`SOFT_EN=0 COMBINE_EN=1`) and hard-only without combining
  (`SOFT_EN=0 COMBINE_EN=0`).

The ports, registers, code format and every rule a verifier needs are in
[doc/interface.rst](doc/interface.rst). [doc/architecture.rst](doc/architecture.rst)
describes the units and budgets, and [doc/design_review.rst](doc/design_review.rst)
keeps the review of the architecture with the test that covers each finding.
The software register header is [sw/brc_regs.h](sw/brc_regs.h).

## Layout of the repository

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL by unit, the file list `rtl/brc.f` and the lint waivers |
| `dv/model/` | C reference model over DPI, with its self-test and the Python field-library and brute-force Chase checks |
| `dv/top/` | top-level testbench |
| `dv/unit/` | unit testbenches |
| `dv/formal/` | formal proofs of the scheduler |
| `dv/macros/` | simulation models of the PDK's RAM macros |
| `syn/` | timing constraints and the layout configuration |
| `scripts/` | table generator, mutant runner, coverage report |
| `tools/` | everything specific to the synthesis, layout, second simulator and equivalence tools (see [tools/README.rst](tools/README.rst)) |

## Building and testing

You need Verilator, slang, SymbiYosys and Python 3 with the packages in
`dv/model/py/requirements.txt`. `.ci/run` installs the Python packages into a
virtual environment under `build/` and runs the CI steps.

| Command | What it does |
| --- | --- |
| `make test` | every unit and top-level test and the Python checks; closes with "N passed, M failed" |
| `make test TESTS_ONLY=top_hard_b2b` | one test |
| `make lint` | Verilator `-Wall` and slang on the three builds |
| `make elab` | synthesis design-rule check of the three builds (latches, loops, undriven and multiply driven nets) |
| `make formal` | scheduler proofs |
| `make coverage` | line, branch and cover-point coverage over all tests |
| `make mutants` | the mutant table in `dv/mutants.tsv` against its tests |
| `make synth` | full-size synthesis for ASAP7 at 333 MHz (needs `FLOW_HOME`) |
| `make pnr` | layout of the reduced build (P = 2, OBUF_SLOTS = 8) with sign-off figures, equivalence of the routed netlist, a gate-level test and a reset from unknown state |
| `make sim-alt TEST=name` | one test in the second simulator |
| `make sim-alt-all` | every simulation test in the second simulator |

Set `PYTHON` to an interpreter that has galois when you run `make test`
outside CI.

## Measured results

Figures below were measured on this tree by the make target named; targets are
the specification's.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Hard-path latency, (458, 410) back to back, data-only, last input beat to last output beat | ≤ 256, constant | 223 for every word, 0 to 24 errors and erasure mixes | `make test` (top_hard_b2b) |
| Input stalls, (458, 410) back to back | none | 0 | `make test` (top_hard_b2b) |
| Hard-path latency with OUT_PARITY, 10% idle input | ≤ 256 | 235 | `make test` (top_hard_parity) |
| Deadline run, 2,000 words over 32 streams, 5.3% failing the hard verdict | no deadline missed, no reorder | none missed, none reordered | `make test` (top_deadline5) |
| Brute-force Chase agreement of the reference model's LCC decoder | ≥ 99% | 100% of 142 words | `make test` (model_chase) |
| Full-size synthesis (P = 8, 64 slots), ASAP7 slow corner, 3.0 ns | no negative slack | +10 ps worst setup slack, 187,057 cells (22,932 registers), 48,335 µm² | `make synth` |
| Lint, three builds | clean | clean | `make lint` |
| Design-rule check, three builds | clean | clean | `make elab` |
| Scheduler exactly-once, stream order, release within 11 cycles (4 slots) | proved | proved by k-induction | `make formal` |
| Mutants drawn so far (16 of 30, over the built units) | all killed | 16 killed | `make mutants-ci` |
| Line and branch coverage of `rtl/` over all simulation tests | ≥ 90% | 99.4% of lines, 98.7% of branches; 73 of 95 covergroup bins | `make coverage` |
| Every simulation test in the second simulator | all pass | 52 passed | `make sim-alt-all` |
| Layout of the reduced build (P = 2, OBUF_SLOTS = 8), 283.6 µm square, 26 RAM macros | all nets routed, no DRC violation | 0 unrouted, 0 violations | `make pnr` |
| Setup and hold worst slack after layout, slow (WC) and fast (BC) corners, 3.0 ns | no negative slack | WC setup +321 ps, hold +93 ps; BC setup +1,406 ps, hold +7 ps | `make pnr` |
| Routed netlist against the RTL | equivalent | equivalent (control rule off, see Known issues) | `make pnr` |
| Gate-level `hard_b2b` on the synthesized netlist, and control outputs after a reset from unknown state | pass, all known | pass, all known | `make pnr` |

## Known issues

* The soft-decision path (brc_sel, brc_reenc, brc_interp, brc_psel,
  brc_corr) is not built. Every word the hard decoder fails leaves as
  uncorrectable with reason not admitted, so the soft-path targets (8,500
  cycles, a job every 5,100 cycles, 99% Chase agreement of the RTL) are unmet.
* With the backward-forward degree bound of 25 that the specification uses, the
  soft engine's worst-case job interval at (458, 410), η = 10, P = 8 is 5,227
  cycles, above the 5,100-cycle target. It meets the target only at degree 24.
* Combining (brc_combine) is not built. The combine-slot registers at 0x300
  return pslverr, and the COMBINE_MISMATCH counter and the combine interrupt
  never change.
* The encoder (brc_enc) is not built. `s_enc_tready` stays low and `m_enc`
  never sends.
* `make pnr` lays out a reduced build only (P = 2, OBUF_SLOTS = 8, about
  145,000 cells after synthesis). The full-size design is synthesized and
  timed by `make synth` but not laid out. The equivalence check of the routed
  netlist runs with its clock-and-reset control rule off, because with the
  rule on it finds no partner in the RTL for the reset synchronizer's output
  flop and gives no answer, so glitches on clocks and resets are not looked
  for. The gate-level test runs on the synthesized netlist without timing, not
  on the routed one. Hold at the fast corner has only a few picoseconds to
  spare, and hold repair adds about 20,000 buffers.
* Words of codes with n ≤ 12 stall the input for one to three cycles each,
  because the Chien stage holds a word for at least four cycles.
* Coverage is measured by `make coverage` but is not part of CI yet. Of the
  95 covergroup bins, 22 are missed: the soft-path reasons (soft failed,
  integrity, expired) cannot occur without the soft path, and most of the
  outcome-by-reason cross is impossible by definition (a clean word has no
  reason) but is not yet marked as ignored.
* Only 16 of the 30 mutants are drawn, over the units built so far. The rest
  are drawn as the remaining units land.
* `.ci/run` took 10.5 minutes on a clean clone on an 8-core machine, just
  above the ten-minute aim. The mutant runs (3.5 minutes) and the formal
  proofs (2 minutes) take the most time, and a 2-core machine takes longer.
* Formal proofs cover the scheduler only, at four slots with soft decoding
  off. The order between streams is left free in the proof and is checked by
  the scheduler's unit tests.
