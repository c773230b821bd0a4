# Boracite-RS

Boracite-RS is a Reed-Solomon codec IP block for run-time GF(2^10) codes of up
to 512 symbols with up to 48 parity symbols, written in SystemVerilog for the
read channel of a tape drive. Every codeword crosses a four-symbol-a-cycle
errors-and-erasures hard decoder with constant latency. A word that the hard
decoder fails can be decoded again by a low-complexity Chase (LCC)
soft-decision engine under a deadline, and every word leaves in its stream's
order, corrected or marked uncorrectable with its erasure flags. The block also
holds a four-symbol-a-cycle systematic encoder and four slots of retained LLRs
that a re-read of the same block is added into.

```
 s_dec (200b AXI-S) --> brc_ingest --> brc_hdd --pass 2--+--> brc_obuf (codeword store) --> m_dec (40b AXI-S)
                          ^  metrics,    |  syndromes,    |          ^
                          |  combine     |  BM, Chien,    +--> brc_sel --> brc_reenc --> brc_interp (P engines)
                          |  add         |  verdict       |                                 |
                     brc_combine <-------+----------------+                              brc_psel
                     (4 LLR slots)       v                                                  |
                          brc_sched (jobs, admission, deadlines, expiry, release) <---> brc_corr --> store commit
                          ^
 APB4 --> brc_csr (profiles, APPLY, counters, records, combine slots, irq)
 s_enc (40b AXI-S) --> brc_enc (generator built in hardware) --> m_enc (40b AXI-S)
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
* LCC soft decoder: streaming selection of the n − k least reliable positions,
  re-encoding by erasure decoding with the coordinate transform, P (default
  eight) interpolation engines that run Kötter's forward algorithm for their
  first test vector and one unified backward-forward iteration for each further
  vector, two coefficient pairs a cycle, 18-lane Chien root counters per engine
  choosing the lowest passing test vector, and a corrector that checks the
  result before one commit pass writes it back with a read-back syndrome check.
* Scheduler with a four-deep soft queue, admission against the deadline, expiry
  and abort of the unit holding a job, per-stream in-order release with the
  stream's urgency, and completion records read over APB.
* Four retained LLR slots that firmware arms for a re-read, added in with
  saturation before the symbol metrics.
* Systematic encoder at four symbols a cycle whose generators are built in
  hardware after reset and after a profile change.
* Builds: full (`SOFT_EN=1 COMBINE_EN=1`, default), hard-only
  (`SOFT_EN=0 COMBINE_EN=1`) and hard-only without combining
  (`SOFT_EN=0 COMBINE_EN=0`).

The ports, registers, code format and every rule a verifier needs are in
[doc/interface.rst](doc/interface.rst). [doc/architecture.rst](doc/architecture.rst)
describes the units and budgets, [doc/soft_path.rst](doc/soft_path.rst) the
soft-path units, their handshakes and the backward-forward step, and
[doc/design_review.rst](doc/design_review.rst) keeps the review of the
architecture with the test that covers each finding. The software register
header is [sw/brc_regs.h](sw/brc_regs.h).

## Layout of the repository

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL by unit, the file list `rtl/brc.f` and the lint waivers |
| `dv/model/` | C reference model over DPI, with its self-test and the Python field-library and brute-force Chase checks |
| `dv/top/` | top-level testbench and its scenarios |
| `dv/unit/` | unit testbenches |
| `dv/formal/` | formal proofs of the scheduler and the selector's sorter |
| `dv/macros/` | simulation models of the PDK's RAM macros |
| `syn/` | timing constraints and the layout configuration |
| `scripts/` | table generator, mutant runner, coverage report |
| `tools/` | everything specific to the synthesis, layout, second simulator and equivalence tools (see [tools/README.rst](tools/README.rst)) |

## Building and testing

You need Verilator, slang, SymbiYosys with eqy, and Python 3 with the packages in
`dv/model/py/requirements.txt`. ccache, when it is installed, caches the C++ of
the simulation builds. `.ci/run` installs the Python packages into a virtual
environment under `build/` and runs the CI steps: `make lint`, `make test`,
`make coverage-report`, `make elab`, `make formal`, `make sim-alt-ci` and
`make mutants-ci`.

| Command | What it does |
| --- | --- |
| `make test` | every unit and top-level test and the Python checks, each writing coverage data; closes with "N passed, M failed" |
| `make test TESTS_ONLY=top_hard_b2b` | one test |
| `make lint` | Verilator `-Wall` and slang on the three builds |
| `make elab` | synthesis design-rule check of the three builds (latches, loops, undriven and multiply driven nets) |
| `make formal` | scheduler and sorter proofs |
| `make coverage-report` | line, branch and cover-point coverage from the data of the last `make test` |
| `make coverage` | `make test`, then `make coverage-report` |
| `make mutants` | the mutant table in `dv/mutants.tsv` against its tests, and the eqy proofs of the rows marked equivalent |
| `make mutants-ci` | the rows of the units listed in `dv/mutants_units.txt` |
| `make synth` | full-size synthesis for ASAP7 at 333 MHz (needs `FLOW_HOME`) |
| `make pnr` | layout of the reduced build (P = 2, OBUF_SLOTS = 8) with sign-off figures, equivalence of the routed netlist, a gate-level test and a reset from unknown state |
| `make sim-alt TEST=name` | one test in the second simulator |
| `make sim-alt-ci` | one test of each testbench and build, and the top-level soft, encoder, combining and register scenarios, in the second simulator |
| `make sim-alt-all` | every simulation test in the second simulator |

Set `PYTHON` to an interpreter that has galois when you run `make test`
outside CI.

## Measured results

Figures below were measured on this tree by the make target named; targets are
the specification's.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Hard-path latency, (458, 410) back to back, data-only, last input beat to last output beat | ≤ 256, constant | 229 for every word that leaves on the hard path, 0 to 24 errors and erasure mixes (223 in the builds without the soft path) | `make test` (top_hard_b2b) |
| Input stalls, (458, 410) back to back | none | 0 | `make test` (top_hard_b2b) |
| Soft-path latency, (458, 410), η = 10, P = 8, chosen vector up to index 1,023, last input to last output beat | ≤ 8,500 | 6,696 (6,798 at (512, 464)) | `make test` (top_soft_latency) |
| Interval between soft jobs, saturated queue | ≤ 5,100 | 4,527 | `make test` (top_soft_interval, interp_worst) |
| Interpolation, start to last snapshot, (458, 410), η = 10, P = 8 | ≤ 5,075 | 4,525 | `make test` (interp_worst) |
| Root counter pace at n = 512, n − k = 48 | one snapshot every 29 cycles | 29 | `make test` (interp_pace512) |
| Re-encoding at n − k = 48 | ≤ 1,000 | 604 | `make test` (reenc_basic) |
| Correction and commit, (458, 410) | ≤ 1,199 | 1,176 | `make test` (corr_latency) |
| Deadline run with the soft engine, 32 streams, 5% failing the hard verdict | no deadline missed, no reorder | none missed, none reordered | `make test` (top_deadline5_soft) |
| Deadline run, hard path, 2,000 words over 32 streams | no deadline missed, no reorder | none missed, none reordered | `make test` (top_deadline5) |
| Chase agreement of the RTL's soft results with a brute-force Chase decoder | ≥ 99% | 100% of 102 channel words | `make test` (top_chase, top_chase_check) |
| Chase agreement of the reference model's LCC decoder | ≥ 99% | 100% of 142 words | `make test` (model_chase) |
| Encoder, back to back with `m_enc_tready_i` high | one codeword every ⌈n/4⌉ cycles | exactly ⌈n/4⌉ for (458, 410) (115), (512, 464), (255, 223), (96, 48), (204, 188), (12, 10), (13, 9) and (8, 4) in the three builds, and 1 for (4, 2) | `make test` (top_enc_b2b, top_enc_b2b_hard, top_enc_b2b_hardnc, enc_basic) |
| Encoder output against the model, every n − k from 2 to 48, n up to 512, shortened, all n mod 4 and k mod 4 | exact | 346 codewords exact | `make test` (top_enc_profiles) |
| Generator build after reset or an APPLY that changes n, k or ENABLE | ≤ 1,024 cycles with `s_enc_tready_o` low | at most 205 cycles | `make test` (top_enc_apply, top_reg_dr12) |
| Combining of a re-read, full and hard-only builds | every combined word decodes as the model decodes the saturated sums | blocks whose two reads each fail decode once combined, on the hard path and on the soft path; sums at both ends of the LLR range exact | `make test` (top_combine_two_reads, top_combine_saturate and their `_hard` versions) |
| Lint, three builds | clean | clean | `make lint` |
| Line and branch coverage of rtl/ over every simulation test | ≥ 90% | 97.8% of lines, 98.2% of branches; 103 of 111 cover properties and 81 of 97 covergroup bins hit | `make test`, then `make coverage-report` |
| Design-rule check, three builds | clean | clean, with two index-width warnings in brc_corr (see Known issues) | `make elab` |
| Scheduler exactly-once, stream order, release within 11 cycles (4 slots); soft jobs exactly once and in order (bounded, depth 18) | proved | proved | `make formal` |
| Selector sorter keeps exactly the best entries in order (capacity 4) | proved | proved by k-induction | `make formal` |
| Mutants (30, over every unit) | all killed or proved equivalent, at most two waived | 25 killed; m017 proved equivalent by eqy; m021 (simulation-only check logic) and m031 (equivalent at the roots of q1) waived; m023 and m028 survive (see Known issues); m019 did not build and was replaced by m031 | `make mutants` |
| Full-size synthesis (P = 8, 64 slots), ASAP7 slow corner, 3.0 ns | no negative slack | +6 ps worst setup slack (a scheduler record path), 715,902 cells, 129,108 µm² | `make synth` |

## Known issues

* Full-size synthesis meets 3.0 ns with 6 ps to spare (`make synth`), down
  from 71 ps before the last changes, on a scheduler path from the finished
  slot to the record. The tool trades spare time for area, so the margin moves
  by tens of picoseconds between runs, and the design has not been laid out at
  full size.
* The design-rule check (`make elab`) passes but warns of two reads in
  brc_corr (the erased flag and test-vector symbol at the current output
  index) whose index is wider than the array. They are left unguarded because
  they are on the unit's longest path, and an assertion checks the index range.
  The other 13 such reads were reviewed one by one, guarded and given
  assertions. One of them (the interpolator walk at the end of a 48-point job)
  did read past the end, into registers that are reloaded before use.
* `make pnr` lays out a reduced build only (P = 2, OBUF_SLOTS = 8). The layout
  figures of the last release were taken before the soft path, the encoder and
  combining were built, and `make pnr` has not been run since. The equivalence
  check of the routed netlist runs with its clock-and-reset control rule off,
  because with the rule on it finds no partner in the RTL for the reset
  synchronizer's output flop and gives no answer.
* `.ci/run` took 999 s (about 17 minutes) on a clean clone on an 8-core
  machine, above the ten-minute aim: lint 44 s, test 482 s, coverage-report
  3 s, elab 5 s, formal 282 s, sim-alt-ci 27 s, mutants-ci 135 s. It used
  about 81 CPU-minutes in all, so a 2-core machine needs about 40 minutes or
  more. Most of the test step is the C++ build of the testbenches; the
  top-level testbench is built once for each of the three builds of the
  design.
* Two mutants survive: m023 (the backward flag of an interpolator pass, read
  only by a simulation-only check of the pipeline's division) and m028 (the
  reset value of brc_psel's pass buffer, read only where a pass flag that
  resets to 0 is set in the same cycle as the buffer). Both are believed
  equivalent, and an uncommitted yosys equivalence script proved m028 at
  P = 2, but no eqy
  job proves them yet: eqy rejects combinational loops that the SystemVerilog
  front end builds from indexed writes in brc_interp_pipe, and the m028 job
  gave a counterexample that looks like an artefact of how it cuts the design.
  The rows of brc_interp and brc_psel (m018, m020, m023, m028) are therefore
  run by `make mutants` but not by `make mutants-ci`, which runs the other 26
  rows.
* brc_sel has one sorted array and one record writer. A failed word whose
  pass 2 starts while the previous candidate's array still waits for the writer
  gets no record, and its soft job expires. This needs a long-code candidate
  followed by two short-code candidates within about 12 cycles (sel_overload).
* brc_psel keeps the state of two jobs. With short codes and a busy corrector
  a third job can be started, and its engines wait until a decision is taken.
* No test drives the partner polynomial to x-degree N + 1: the largest seen is
  N (interp_partner).
* The single-stream soft run (top_soft_single_stream) admits few jobs: with the
  urgency rule 65 of 75 failures on one full-rate stream are refused, because
  the stream's backlog leaves no slack for a 6,700-cycle job.
* The encoder's top-level tests run with the decoder input idle, so no test
  times an APPLY against an encoder message and a decoder word open together,
  and none resets the block during encoder traffic with decoder words in
  flight. No combining test uses a short combined word (missing symbols taking
  the retained LLRs) or resets the block while a slot is PENDING.
* Eight cover properties of the RTL are never hit: c_fail_radius,
  c_check_term_stall (brc_corr), c_overflow (brc_corr_change), c_wait_ep and
  c_wait_ring (brc_hdd_spacing), c_wait_behind_pop (brc_obuf),
  c_start_after_done (brc_reenc) and c_stale_raise (brc_sched_order). The
  testbench's outcome-by-reason cross counts 15 impossible pairs (clean or
  corrected with a failure reason, uncorrectable without one) as missed,
  because the simulator ignores `binsof` in ignore bins. See
  `make coverage-report`.
* Words of codes with n ≤ 12 stall the input for one to three cycles each,
  because the Chien stage holds a word for at least four cycles.
* The scheduler's soft proof is bounded at depth 18 and does not reach a
  complete soft job. Admission and expiry decisions are left free in it.
