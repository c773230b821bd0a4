# Boracite-RS

Boracite-RS is a Reed-Solomon codec IP block for run-time GF(2^10) codes of up
to 512 symbols with up to 48 parity symbols, written in SystemVerilog for the
read channel of a tape drive. Every codeword crosses a four-symbol-a-cycle
errors-and-erasures hard decoder with constant latency. A word that the hard
decoder fails can be decoded again by one of two low-complexity Chase (LCC)
soft-decision engines under a deadline, and each word leaves in stream order,
corrected or marked uncorrectable with its erasure flags. The block also
holds a four-symbol-a-cycle systematic encoder and four slots of retained LLRs
that a re-read of the same block is added into.

This is release 1.3 of the block. Its ID register reads 0x4252_0103, the
block code and release 1.3. Release 1.1 added a reliability for every output
symbol, release 1.2 added erasure threshold adaptation, and release 1.3 added
the second soft engine.

```
 s_dec (200b AXI-S) --> brc_ingest --> brc_hdd --pass 2--+--> brc_obuf (codeword store, one commit port an engine) --> m_dec (40b AXI-S)
                          ^  metrics,    |  syndromes,    |          ^                     ^
                          |  combine     |  BM, Chien,    +--> brc_sel (record store, two read ports an engine)
                          |  add         |  verdict       |          |                     |
                     brc_combine <-------+                |          v                     |
                     (4 LLR slots)       v                |   soft engine 0: brc_reenc -> brc_interp (P) -> brc_psel -> brc_corr
                          brc_sched (jobs, binding, admission, deadlines, expiry, release)
                                         ^                |   soft engine 1: brc_reenc -> brc_interp (P) -> brc_psel -> brc_corr
                                         +---- start / abort / done of each engine ----+
 APB4 --> brc_csr (profiles, APPLY, counters, records, combine slots, engine state, irq)
                 ^  thresholds
                 |
          brc_adapt (one controller per profile) <-- hard verdicts from brc_hdd
 s_enc (40b AXI-S) --> brc_enc (generator built in hardware) --> m_enc (40b AXI-S)
```

## Features

* GF(2^10) with x^10 + x^3 + 1, first root α^1, four run-time profiles of
  (n, k) with n ≤ 512 and 2 ≤ n − k ≤ 48, shadowed and applied between words.
* 200-bit decoder input (four symbols of ten 5-bit LLRs a beat) with stream,
  profile and tag in tuser, and symbol reliability, weak bit and erasure flag
  per symbol.
* Hard decoder: 4-parallel syndromes, a systolic inversionless
  Berlekamp-Massey for errors and erasures, 8-parallel Chien search and Forney
  with the error pattern's syndromes rechecked before any symbol is written.
  Latency is constant per profile.
* Two LCC soft engines (SOFT_ENGINES = 2 in the full build, 1 as an option),
  each with its own re-encoder, P interpolators (default eight), root counter
  and corrector, sharing the selector and its record store, the four-deep soft
  queue, the scheduler and the codeword store. Streaming selection of the
  n − k least reliable positions, re-encoding by erasure decoding with the
  coordinate transform, interpolators that run Kötter's forward algorithm for
  their first test vector and one unified backward-forward iteration for each
  further vector, two coefficient pairs a cycle, 18-lane Chien root counters
  choosing the lowest passing test vector, and a corrector that checks the
  result before one commit pass writes it back with a read-back syndrome check.
  A saturated queue starts two jobs every 5,100 cycles at (458, 410), which
  covers a hard-path failure rate of about one in 22.
* Scheduler with a four-deep soft queue, binding of each job at its admission
  to the engine with the earlier estimated finish, admission against the
  deadline with the output backlog of the streams served first, expiry and
  abort of the unit holding a job, per-stream in-order release with the
  stream's urgency, and completion records (with the engine of a soft job)
  read over APB.
* Four retained LLR slots that firmware arms for a re-read, added in with
  saturation before the symbol metrics.
* A 4-bit reliability for every output symbol, for the outer code to rank
  symbols by. It comes from a per-profile table by how the word was decoded
  (the hard path's unused margin M, or the soft path), whether the decoder
  changed the symbol, and the symbol's channel reliability for uncorrectable
  words. m_dec tuser carries the four lane reliabilities and M.
* Erasure threshold adaptation: a controller per profile counts the hard
  verdicts of the words decoded under its threshold, probes one step every few
  windows and keeps it only when the failures fall by more than a margin, with
  the threshold held within a programmed range and an interrupt on the first
  arrival at a bound.
* Systematic encoder at four symbols a cycle whose generators are built in
  hardware after reset and after a profile change.
* Builds: full (`SOFT_EN=1 COMBINE_EN=1 SOFT_ENGINES=2`, default), full with
  one soft engine (`SOFT_ENGINES=1`), hard-only (`SOFT_EN=0 COMBINE_EN=1`) and
  hard-only without combining (`SOFT_EN=0 COMBINE_EN=0`).

You can find the ports, registers, code format and every rule a verifier
needs in the [interface specification](doc/interface.rst). The
[architecture](doc/architecture.rst) describes the units and budgets, the
[soft-decision path design](doc/soft_path.rst) describes the soft-path units,
their handshakes and the backward-forward step, and the
[design review](doc/design_review.rst) keeps the review of the architecture
with the test that covers each finding. The software register header is
[sw/brc_regs.h](sw/brc_regs.h).

## Layout of the repository

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL by unit, the file list `rtl/brc.f` and the lint waivers |
| `dv/model/` | C reference model over DPI, with its self-test and the Python field-library and brute-force Chase checks |
| `dv/top/` | top-level testbench and its scenarios |
| `dv/unit/` | unit testbenches |
| `dv/formal/` | formal proofs of the scheduler with soft jobs and of the selector |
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
`make mutants-ci`. On a machine with six or more cores the proofs run beside
the tests, which then run at a lower priority, and on a smaller one after
them. Each proof file has a time limit of 1,800 s (`FORMAL_TIMEOUT`), and a
proof that reaches it fails. A run needs about 3 GB of disk
under `build/`, because each testbench build deletes its precompiled headers
once it links and each mutant copy deletes its builds once its test ends.

| Command | What it does |
| --- | --- |
| `make test` | the CI set: every unit and top-level test and the Python checks, with the short run of each long scenario, each writing coverage data. It closes with "N passed, M failed" |
| `make test TESTS_ONLY=top_hard_b2b` | one test, of the CI or the release set |
| `make release-test` | the long figure runs that `make test` leaves out (table below) |
| `make release` | everything outside CI, run before each release: `make release-test`, `make mutants`, `make sim-alt-all`, `make chase`, `make adapt-figure`, `make synth` and `make pnr`. A failed step does not stop the steps after it, and the target fails at the end |
| `make lint` | Verilator `-Wall` and slang on the four builds |
| `make elab` | synthesis design-rule check of the four builds (latches, loops, undriven and multiply driven nets) |
| `make formal` | scheduler and selector proofs |
| `make formal-sched-cover` | reachability of the scheduler's soft-job states, on request only, because it does not finish |
| `make chase` | Chase agreement of the soft path at scale, outside CI |
| `make adapt-figure` | threshold adaptation at working probe periods on the reference model, outside CI |
| `make coverage-report` | line, branch and cover-point coverage from the data of the last `make test` |
| `make coverage` | `make test`, then `make coverage-report` |
| `make mutants` | the mutant table in `dv/mutants.tsv` against its tests, and the eqy proofs of the rows marked equivalent |
| `make mutants-ci` | the rows of the units listed in `dv/mutants_units.txt` |
| `make synth` | full-size synthesis (two soft engines, P = 8, 64 slots) for ASAP7 at 333 MHz (needs `FLOW_HOME`) |
| `make pnr` | layout of the reduced build (two soft engines with P = 2 each, OBUF_SLOTS = 8) with sign-off figures, equivalence of the routed netlist, a gate-level test and a reset from unknown state |
| `make sim-alt TEST=name` | one test in the second simulator |
| `make sim-alt-ci` | one test of each testbench and build, and the top-level soft, encoder, combining and register scenarios, in the second simulator |
| `make sim-alt-all` | every simulation test in the second simulator |

Set `PYTHON` to an interpreter that has galois when you run `make test`
outside CI.

### Release-only tests

The tests below run only in `make release`, which must pass before each
release. CI runs every one of their scenarios on every landing, as a short run
with the same seed and checks and a smaller length setting: fewer words
(`+words`), a coarser step across the commit (`+fine_step`), fewer codes
(`+codes`) or fewer runs a pass (`+runs`). The figures that the long runs
measure name `make release` in the results table.

| Release-only test | Build | Length | CI run | Length in CI |
| --- | --- | --- | --- | --- |
| top_deadline5 | two engines | 2,000 | top_deadline5_short | 400 |
| top_deadline5_ready70 | two engines | 2,000 | top_deadline5_ready70_short | 400 |
| top_deadline5_soft | two engines | 1,500 | top_deadline5_soft_short | 300 |
| top_deadline5_soft_one | one engine | 1,500 | top_deadline5_soft_one_short | 300 |
| top_deadline4_soft | two engines | 640 | top_deadline4_soft_short | 200 |
| top_deadline4_soft_one | one engine | 640 | top_deadline4_soft_one_short | 200 |
| top_mixed_random | two engines | 700 | top_mixed_random_short | 200 |
| top_mixed_random_s2 | two engines, seed 2 | 700 | top_mixed_random_s2_short | 200 |
| top_mixed_random_hard | hard only | 700 | top_mixed_random_hard_short | 200 |
| top_mixed_random_hardnc | hard only, no combining | 700 | top_mixed_random_hardnc_short | 200 |
| top_hard_b2b_reduced | laid-out size | whole scenario | top_hard_b2b in the shipped builds | whole scenario |
| top_deadline5_soft_reduced | laid-out size | 320 | top_deadline5_soft_short | 300 |
| top_soft_single_stream | two engines | 1,500 words | top_soft_single_stream_short | 800 words |
| top_soft_expire_sweep | two engines | 26 offsets, 5 cycles apart across the commit | top_soft_expire_sweep_short | 14 offsets, 20 cycles apart |
| top_soft_saturate | two engines | 240 words a phase | top_soft_saturate_short | 120 words a phase |
| top_soft_budget_sweep | two engines | five codes alone, then four profiles | top_soft_budget_sweep_short | (458, 410) and (512, 504) alone, then four profiles |
| top_soft_mixed_profiles | two engines | nine runs a pass | top_soft_mixed_profiles_short | three runs a pass |
| top_chase, top_chase_check | two engines | 102 failing words | top_chase_short, top_chase_short_check | six words of each of the four profiles |

The two tests of the laid-out size (P = 2, OBUF_SLOTS = 8) need a testbench
build of their own, so they run beside `make pnr` in the release, and their
scenarios run in CI in the shipped builds.

`make list-release-tests` prints the set. You move a test to it with one line
in its `test.mk`, `$(eval $(call SHORT_RUN,name,+words=N))`, which also
registers `name_short` for CI.

### Simulation builds

Each testbench is built once for each build that its tests name, and every
test of that build runs on the one binary. The C++ of the builds whose tests
run long is compiled at -O1 (`SIM_O1_BUILDS` in the Makefile), and the rest at
-O0. The top-level testbench with two engines took about 250 s of processor
time to build at -O0 and more than 700 s at -O1. Its C++ is always joined
into 16 files (`SIM_TOP_GROUPS`), whatever the build jobs. With the
simulator's default of one file a build job, a build on two cores gets two
files of about 40 MB, and the compiler took over 20 minutes and 3.6 GB of
memory on one of them at -O1. `make test` starts the top-level builds first
and runs the tests in `RUN_FIRST` ahead of the others, so that the short unit
tests fill the end of the run on every core. Every CI build counts line,
branch and cover-point coverage, because `make coverage-report` needs the data
of every test in the CI set. The reference model is compiled once at -O2 and linked
into every build that calls it, because the soft tests spend much of their time
in it. The compiler cache lives in `build/ccache`, so a clean clone starts it
empty and it serves the builds and mutant copies of one run.

`make mutants-ci` takes the baseline of each test from the `make test` that CI
ran just before, and `make mutants` builds the testbench of each test that its
rows name once for the baseline. Each mutant copy then builds that testbench
only, at -O0, without coverage and with its C++ in 16 files, so that the cache
supplies every file that the planted fault leaves unchanged. A copy stops at
the first failed check or assertion in its log, which kills the mutant. A test
whose passing log already holds such a line runs to its end instead.

## Measured results

Figures below were measured on this tree by the make target named, except
where a row says otherwise. Targets are the specification's.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Hard-path latency, (458, 410) back to back, data-only, last input beat to last output beat | ≤ 256, constant | 229 for every word that leaves on the hard path, 0 to 24 errors and erasure mixes (223 in the builds without the soft path) | `make test` (top_hard_b2b) |
| Threshold adaptation on a channel with one best threshold (4), (120, 96), WIN 5, PROBE 0, HYST 1, range 0 to 10, 1,400 words, started at each bound | reaches the best threshold and holds it, every step as the model predicts | reaches 4 after 255 (from 0) and 383 (from 10) counted words and holds it between probes; every word's erasure flags, outcome and output match the model's threshold. Hard failures 13.1% (from 0) and 18.9% (from 10) of the words, against 2.8% at the best fixed threshold, because the runs start at a bound and with PROBE 0 every held window is followed by a probe window one step away | `make test` (top_adapt_best_min, top_adapt_best_max) |
| Threshold adaptation at working probe periods on the same channel, (120, 96), WIN 5, HYST 1, range 0 to 10, 6,000 words on the reference model's controller, started at each bound | reaches and holds the best threshold | PROBE 2: holds 4 from counted word 959 (from 0) and 1,279 (from 10), then 5.0% and 4.8% hard failures against 2.9% at the best fixed threshold. PROBE 3: from word 2,271 and 2,303, then 3.8% and 4.4% against 3.2%. PROBE 0 on the same words: from word 383, then 8.5% | `make adapt-figure` (outside CI, reference model only) |
| Threshold adaptation on a flat region with a cliff (failures 1.7% up to threshold 4, 4.6% at 5, 59% at 6), WIN 4, PROBE 0, 700 words, started at 4 | never stays past the cliff | never held at 6 or above; hard failures 1.7% of the words, the same as the best fixed thresholds 0 to 4 | `make test` (top_adapt_cliff) |
| Adaptation rules: APPLY of another profile, APPLY of its own fields (also one that waits for the backlog), an empty range, the bound interrupt, two profiles at once, an APPLY in the cycle of a window end, reset in mid-traffic | as the specification states | every threshold, ADAPT_STATUS and ADAPT_FAILS as the model gives; one bound interrupt a restart | `make test` (top_adapt_apply_other, top_adapt_apply_own, top_adapt_apply_own_wait, top_adapt_empty_range, top_adapt_bound_irq, top_adapt_two_profiles, top_adapt_step_apply, top_adapt_reset_mid, top_adapt_regs, adapt_basic, adapt_random, adapt_dense) |
| Output reliability of every lane and the margin M, against the reference model | every lane of every word in every top-level test, three builds | exact in every top-level test; every table entry, the capped rule below and at UNC_CAP, erased and invalid lanes, hard classes 0 to 3, unchecked, soft-corrected and uncorrectable words all reached | `make test` (top_rel_hard_classes, top_rel_soft_mix, top_rel_events, top_rel_table_rewrite, top_rel_regs and their hard-only builds, and every other top-level test) |
| Input stalls, (458, 410) back to back | none | 0 | `make test` (top_hard_b2b) |
| Soft-path latency, (458, 410), η = 10, P = 8, chosen vector up to index 1,023, last input to last output beat | ≤ 8,500 | 6,596 (6,698 at (512, 464)) against the bound T_soft of 7,064; 6,596 on every job with both engines busy; 6,596 in the one-engine build | `make test` (top_soft_latency, top_engine_latency, top_soft_latency_one) |
| Interval between soft jobs, saturated queue, (458, 410), η = 10 | ≤ 5,100 on each engine; two jobs every 5,100 cycles with two engines | 4,527 between the results of each engine (I + 25 = 4,556); all results 2,275 cycles apart on average with two engines (worst 2,393), 4,527 with one | `make test` (top_engine_saturate, top_engine_saturate_one, top_soft_interval, top_soft_interval_one, interp_worst) |
| Interpolation, start to last snapshot, (458, 410), η = 10, P = 8 | ≤ 5,075 | 4,525 | `make test` (interp_worst) |
| Root counter pace at n = 512, n − k = 48 | one snapshot every 29 cycles | 29 | `make test` (interp_pace512) |
| Re-encoding at n − k = 48 | ≤ 1,000 | 604 | `make test` (reenc_basic) |
| Correction and commit, start in brc_corr to the end of the commit, against the job's own bound T_corr | within T_corr on every job; 1,200 planned at (458, 410) | (458, 410): 1,076 on random words, 1,123 worst case, against T_corr 1,135; (512, 464) 1,190 of 1,202; (96, 48) 680 of 690; (512, 496) 770 of 780; (32, 16) 170 of 180; (512, 504) 718 of 728; (16, 8) 98 of 108 | `make test` (corr_latency, corr_worst_458, corr_worst_48, corr_worst_48_short, corr_worst_16, corr_worst_16_short, corr_worst_8, corr_worst_8_short) |
| Deadline runs with the soft path, 32 streams at (458, 410), 1,500 words with 6% failing the hard verdict and 640 words with one failing word in 25 | no deadline missed, no reorder | none missed, none reordered in either build. 6%: two engines admitted 60, corrected 45, refused 1, expired 0; one engine 43, 30, 18, 0. One in 25: two engines 20, 15, 0, 0; one engine 16, 13, 4, 0 | `make release` (top_deadline5_soft, top_deadline5_soft_one, top_deadline4_soft, top_deadline4_soft_one; short runs in `make test`) |
| Admission when the corrector is the slower stage, runs of failed words as close as admission allows at (512, 504) η = 6 and (498, 482) η = 3 | no admitted job expires | two engines: (512, 504) 37 admitted, 37 corrected, 18 refused, 0 expired; (498, 482) 27, 27, 28, 0. One engine: (512, 504) 20, 20, 35, 0 | `make test` (top_soft_dr20, top_soft_dr20_b, top_soft_dr20_one) |
| Admission at every SOFT_BUDGET from 0 to 65,535 over (458, 410), (512, 504), (255, 223), (204, 172) with erasures and (96, 48), one profile and four at once, and jobs of different codes queued behind each other, two engines | every finish within its admission estimate, no admitted job expires, no word with room refused on an idle engine | a_finish_bound never fired; 0 admitted jobs expired; 65 corrected, 21 soft failed and 25 refused in the sweep, 47 corrected and 13 soft failed with mixed profiles | `make release` (top_soft_budget_sweep, top_soft_mixed_profiles; short runs in `make test`) |
| Expiry of every pending job in one cycle at 64 slots (ten with two engines, seven with one), from the expiry test to the end of the job | ≤ 11 cycles with two engines (word final ≤ 12), ≤ 8 with one (≤ 9) | the last ends 11 cycles after the expiry with two engines and 8 with one; at the top level ten pending jobs (seven with one engine) expired together with no deadline missed | `make test` (sched_soft_expire_ten, sched_soft_expire_seven, top_engine_expire_ten, top_engine_expire_ten_one) |
| Binding at admission (DR-35): a new job beside an engine whose corrector is two jobs deep, with the other engine interpolating or idle; equal estimates | bound to the engine with the earlier estimated finish, engine 0 on a tie; no admitted job expires | bound as the estimates give, engine 0 on ties; every admitted job finished within its estimate and deadline | `make test` (sched_soft_bind_corr, sched_soft_bind_idle, sched_soft_bind_tie, top_engine_dr35_corr, top_engine_dr35_idle) |
| Admission of short jobs (DR-36), (512, 464) with ρ = 46 and (16, 8) with ρ = 4 | admitted exactly when the estimate with J = max(N·s, F) + (G − 1)·s + 25 fits | admitted and refused to the cycle that the formulas give; every finish within its estimate | `make test` (sched_soft_admit_bound_n2, sched_soft_admit_bound_short, top_soft_dr36, top_soft_dr36_one) |
| Two streams at their limits in one cycle, and a stream's backlog draining when another reaches its limit (DR-37), one and two engines | no deadline missed | none missed | `make test` (top_deadline_dr37_pair, top_deadline_dr37_pair_one, top_deadline_dr37_drain, top_deadline_dr37_drain_one, sched_soft_backlog) |
| A soft job whose commit ends near its limit while a less urgent stream's released backlog drains (DR-38), nine pairs of offsets and chosen vectors, one and two engines | no deadline missed | smallest slack +65 cycles with two engines and +161 with one; the job went out right after the word in progress inside the other stream's backlog in 8 of 9 runs | `make test` (top_offer_give_way, top_offer_give_way_one) |
| Profiles whose DEADLINEs differ (DR-39 to DR-41, DR-44): profiles of DEADLINE 8,754 and 2,000 (short profile with and without soft decoding, disabled, and an APPLY that lowers the DEADLINE), 12,000 against 2,000 with a held backlog, a short word joining a stream of unsent long words, APPLYs that enable or shorten a DEADLINE over a released backlog or pending jobs, and words of a disabled short profile, one and two engines | no deadline missed, an APPLY that lowers the shortest DEADLINE takes effect only once the backlog fits | none missed in any of the 20 runs, and no APPLY that lowers the shortest DEADLINE took effect before the unsent output beats fitted its limit | `make test` (top_dlmix_*) |
| Deadline run with two DEADLINEs, 32 streams at (458, 410), 320 words, 6% failing, DEADLINE 12,000 with soft decoding and 2,000 | no deadline missed, no reorder | none missed, none reordered; two engines admitted 11, corrected 9, refused 0, expired 2; one engine 10, 6, 1, 4 | `make test` (top_dlmix_run32, top_dlmix_run32_one) |
| Combined re-read whose first row waits for the hard decoder, with macro models that lose their read data in a cycle without a read (DR-45) | every combined word as the model decodes the saturated sums | exact in 24 rounds over two seeds in the full and hard-only builds | `make test` (top_combine_held_reread, top_combine_held_reread_s2, top_combine_held_reread_hard, top_combine_held_reread_hard_s2) |
| Admission estimate with jobs of different codes on one engine (DR-46, DR-48): four profiles of different codes, 150 words on eight streams; a waiting job held by the two-job limit of brc_psel behind a longer correction; a waiting job whose re-encoding waits for the start of the job ahead; a READY job holding the re-encoder at (16, 8) | a_finish_bound never fires, every word as the model gives | never fired. With four profiles 52 admitted, 22 corrected, 30 soft failed, 29 refused, 0 expired | `make test` (top_soft_finish_mixed_s4, top_soft_finish_sharp_s37, top_soft_finish_psel, top_soft_finish_prep and their one-engine runs, sched_soft_chain_mixed, sched_soft_chain_mixed_one, sched_soft_finish_hold, sched_soft_finish_prep, sched_soft_finish_reenc, and at the admission boundary behind a stored charge and a least waiting charge sched_soft_stored_charge, sched_soft_least_charge) |
| Both engines' events in one cycle: commits, results, records, combine-slot frees, and an abort beside the other engine's commit | every word as the model gives, each slot freed once, every record read back | both commit ports wrote in one cycle in 9 of 9 trials, an abort fell beside the other engine's commit in 8; every word, record and slot as expected | `make test` (top_engine_same_cycle, top_engine_abort_commit, sched_soft_same_cycle) |
| Reset in mid-traffic with both engines busy, then an APB access and a decoder beat in the first cycle after reset | both complete as the interface specification states; traffic after reset as the model gives | STATUS read both engines busy before the reset; the access and the beat completed at edge 4; every later word matched | `make test` (top_engine_reset_mid, top_soft_reset_mid, top_reset_mid) |
| Admission and expiry at their boundaries, two failed words decided four cycles apart, and candidates decided just after a lone job enters brc_corr | to the cycle that the specification gives | admitted only with E ≤ Ug − 3 (SOFT_BUDGET 0 and 7,000, 10 to 90 cycles of room and −4 to 0 cycles); results 7 to 4 cycles before Ug committed, 3 and 2 expired; the second close word charged the first job's preparation and refused when it could not finish; a job behind a corrector backlog at (512, 504) started with K + C at 40, 1 and 0 cycles below Ug − 3 and expired before its start at 1 cycle above; with K_e lowered to the corrector start plus C, (16, 8) candidates behind a (512, 504) job were refused at E_corr one cycle past Ug − 3 − X and admitted at E_corr equal to it | `make test` (sched_soft_admit_bound, sched_soft_reach_edge, sched_soft_close_pair, sched_soft_dispatch_corr, sched_soft_corr_lower) |
| Hard-path latency at the laid-out size (P = 2, OBUF_SLOTS = 8), (458, 410) back to back | ≤ 256, constant | 229 for every hard-path word; words waiting on the output behind expired soft results are outside the figure | `make release` (top_hard_b2b_reduced) |
| Deadline run at the laid-out size, 320 words over 32 streams, 6% failing | no deadline missed, no reorder | none missed, none reordered; every soft job expires at the slot reserve | `make release` (top_deadline5_soft_reduced) |
| Deadline run, hard path, 2,000 words over 32 streams | no deadline missed, no reorder | none missed, none reordered | `make release` (top_deadline5; a 400-word run in `make test`) |
| Chase agreement of the RTL's soft results with a brute-force Chase decoder | ≥ 99% | 100% of 102 channel words | `make release` (top_chase, top_chase_check; a 24-word run in `make test`) |
| Chase agreement at scale: failing channel words of (458, 410) η = 10 (1,040 words, seeds 101 to 116), (255, 223) η = 8 (220, seeds 201 and 202) and (204, 172) η = 8 with odd N and erasures (220, seeds 301 and 302), misses printed | ≥ 99% in each | 100% in each (826, 152 and 154 corrected, the rest soft failed as the brute-force check also finds), no miss, no word refused or expired | `make chase` (outside CI and not run on this tree, whose soft decoding differs from the release 1.0 tree only in the reliabilities that the commit writes. The figures are from that tree, 1,321 s and 3,966 s of processor time with 4 processes. top_chase and top_chase_check run in `make release`) |
| Chase agreement of the reference model's LCC decoder | ≥ 99% | 100% of 142 words | `make test` (model_chase) |
| Encoder, back to back with `m_enc_tready_i` high | one codeword every ⌈n/4⌉ cycles | exactly ⌈n/4⌉ for (458, 410) (115), (512, 464), (255, 223), (96, 48), (204, 188), (12, 10), (13, 9) and (8, 4) in the three builds, and 1 for (4, 2) | `make test` (top_enc_b2b, top_enc_b2b_hard, top_enc_b2b_hardnc, enc_basic) |
| Encoder output against the model, every n − k from 2 to 48, n up to 512, shortened, all n mod 4 and k mod 4 | exact | 346 codewords exact | `make test` (top_enc_profiles) |
| Generator build after reset or an APPLY that changes n, k or ENABLE | ≤ 1,024 cycles with `s_enc_tready_o` low | at most 205 cycles | `make test` (top_enc_apply, top_reg_dr12) |
| Combining of a re-read, full and hard-only builds | every combined word decodes as the model decodes the saturated sums | blocks whose two reads each fail decode once combined, on the hard path and on the soft path; sums at both ends of the LLR range exact | `make test` (top_combine_two_reads, top_combine_saturate and their `_hard` versions) |
| Selection at the hard decoder's tightest word spacing, codes from (512, 464) to (4, 2) | every admitted candidate gets its record, done ≤ 16 cycles after pass 2 ends | every one, done 4 to 15 cycles after the last pass-2 row | `make test` (sel_overload, sel_overload_mix) |
| Records waiting in front of the selector's writer, every word sequence at the hard decoder's start spacing, every code | ≤ 3 | 3, over 327,521 states of a cycle model that matched simulation in every cycle of three runs | `python3 scripts/sel_queue_search.py` (outside CI, about a minute) |
| Lint, four builds | clean | clean | `make lint` |
| Line and branch coverage of rtl/ over every simulation test | ≥ 90% | 98.4% of lines, 98.8% of branches; 196 of 197 cover properties (see Known issues) and 112 of 112 covergroup bins hit | `make test`, then `make coverage-report` |
| Design-rule check, four builds | clean | clean | `make elab` |
| Scheduler with soft jobs (4 slots, 2 streams, the soft units as a free environment with aborts): every word released exactly once, no stale result committed or reported, stream order, one queue head, each start naming one job and the oldest eligible, an expired job ended within eight cycles, a soft job final within eight cycles of its last answer, a final head released within 11 cycles | proved | proved unbounded by k-induction, with no limit on the admissions behind a live job (admission and expiry decisions left free) | `make formal` |
| Scheduler with two soft engines (4 slots, 2 streams, each engine's units a free environment with aborts): the properties above, one holder of each job and only units of its own engine, starts and aborts on the bound engine, one queue head and oldest-first starts per engine | proved | proved unbounded by k-induction (soft2_safety, soft2_progress), with the binding and the admission left free | `make formal` |
| Scheduler reachability with soft jobs: a soft-corrected word through every job state, aborts in each unit, every outcome | covered | not complete: a run reached a soft-corrected word and aborts by step 21 before it was stopped; the simulation test sched_soft_props shows the same states on every CI run | `make formal-sched-cover` (outside CI) |
| Selector records, n ≤ 8 and n − k ≤ 4, with ties and erasures: the n − k least reliable positions in order, ranks, symbols and syndromes; every admitted record done within 15 cycles; sorter at capacity 4 | proved | proved unbounded by k-induction; the record queue stays empty at these sizes | `make formal` |
| Mutants (58: the 30 drawn over every unit, three on the long-word flags and the APPLY wait of the total backlog test, four on the admission's charge terms, one each on the age matrix and the admission's corrector term, six on the output reliability logic, four on the threshold adaptation, six on the second engine (two on the per-engine admission and binding, one on the per-engine expiry, one on the backlog sums and two on the codeword store's write ports), and one each on the job table's per-engine charge, an entry's stream and the corrector bound's candidate choice) | all killed or proved equivalent, at most two waived | 52 killed. m017, m023, m028 and m043 proved equivalent by eqy. m021 and m031 waived, with their reasons in `dv/mutants_waivers.txt`. `make mutants-ci` on this tree: 54 rows, 50 killed (m059, m060 and m061 by sched_soft_finish_prep, sched_soft_basic and sched_soft_corr_lower), 2 proved equivalent, 2 waived. `make mutants` runs every row, and `make mutants-ci` the rows of the units listed in `dv/mutants_units.txt`, which are all but the four of brc_interp and brc_psel (m018, m020, m023 and m028, see Known issues). Both prove the rows marked equivalent with eqy. Those four were not run on this tree, because the interpolator and root counter have not changed in function since their last run | `make mutants`, `make mutants-ci` |
| Reduced-build synthesis (two soft engines, P = 2 each, 8 slots), ASAP7 slow corner, 3.0 ns | no negative slack | +246.5 ps, 117,347.2 µm² | `make pnr` |
| Reduced-build layout | every net routed, no router or final rule violation | 1,000,791 cells, 186 macros, die 589.8 µm square, 0 unrouted nets, 0 router and 0 final violations | `make pnr` |
| Sign-off timing of the routed reduced build, ports timed from the clock at the block's registers | no negative setup or hold slack at either corner | slow: setup +764.7 ps, hold +67.5 ps (inputs: setup +1,019.6, hold +73.7; outputs: setup +1,175.5, hold +115.6). Fast: setup +1,720.7 ps, hold +24.7 ps (inputs: setup +1,720.7, hold +37.9; outputs: setup +1,764.8, hold +40.8). The clock arrivals of this layout are in the interface specification, Port timing | `make pnr` |
| Equivalence of the routed netlist with the RTL | proved | proved, in two jobs (see Known issues): the RTL against the synthesized netlist, and the synthesized against the routed netlist, 395 s for both | `make pnr` |
| Gate-level top_hard_b2b on the routed netlist, and reset from unknown state | pass, every control output known | passed (51 words); every control output known in all 256 cycles after reset | `make pnr` (2,183 s in all: synthesis 225 s, layout 1,463 s, sign-off 54 s, equivalence 395 s, gate-level test 33 s, reset 13 s; 10.5 GB of memory at most) |
| Full-size synthesis (two soft engines, P = 8, 64 slots), ASAP7 slow corner, 3.0 ns | no negative slack | +94.5 ps worst setup slack, no failing endpoint (worst path from a profile shadow register into the count of profile 1's threshold controller); 1,174,688 cells, 199,857.1 µm² | `make synth` |

## Known issues

* While a word whose window is longer than the shortest enabled DEADLINE is
  in the block, the total backlog test expires every pending soft job and
  refuses every failed word once the unsent output beats of all streams
  exceed DL_min − out_max − G_max − 20. With DEADLINE 12,000 and 2,000 at
  (458, 410) that leaves room for about twelve unsent words, so the soft path
  corrects fewer words than with one DEADLINE. An APPLY that lowers the
  shortest DEADLINE waits until the backlog fits, which at full input rate in
  data-only output takes about ten cycles for every beat above the new limit.
  The argument in the interface specification (Expiry) is a written
  argument, not a proof, and it assumes that EXPIRE_GUARD covers the word in
  progress on the output.
* The testbench's register and adaptation models date an APPLY that waits for
  the backlog from `irq_o` with only IRQ_APPLIED enabled, or from a CTRL or
  STATUS read that shows it done. A test that does neither and then checks
  the registers would compare them with the wrong cycle. reg_dr12_wait and
  adapt_apply_own_wait date every waiting APPLY this way.
* X_s counts every stream that the output serves first, normal traffic
  included, so admission and expiry are somewhat earlier than they need be.
  Admission reads X_s at the decision, so a stream that later moves ahead of
  the job's stream can expire an admitted job. The deadline still holds, but
  the correction is lost. The port-level checks of the admission tests allow
  for that growth.
* The scheduler proofs leave the binding free, because TIME and the engines'
  load figures are free inputs there, so the binding rule is checked in
  simulation only. The two-engine reachability run (`make formal-sched-cover`,
  outside CI) reached a binding to engine 1, a tie bound to engine 0, an
  expiry and aborts in four units within 22 steps before its hour ran out,
  but not both engines' events in one cycle, which the simulation tests
  sched_soft_props_two, sched_soft_same_cycle and top_engine_same_cycle
  reach.
* Full-size synthesis uses spare time to save area, so a small change to the
  RTL can move its worst slack by a hundred picoseconds, on paths far from the
  change. `make synth` fails on a negative worst setup slack, so run it after
  every RTL change. The design has not been laid out at full size.
* `make pnr` lays out a reduced build only (two soft engines with P = 2 each,
  OBUF_SLOTS = 8). The port delays are measured from the clock at the reset
  synchronizer's output flop, so they assume that the registers outside the
  block see a clock tree of the block's own insertion delay at each corner
  (the interface specification, Port timing, gives the figures). The
  equivalence check proves the RTL against the synthesized netlist with its
  clock-and-reset control rule off, because every ASAP7 flip-flop stores the
  complement of its input, and the synthesized against the routed netlist
  with the rule on (tools/README.rst gives the reason). The RTL job does not
  always answer in its time limit. A run that ends with no answer fails
  `make pnr`, and `make pnr-eqcheck` then reruns that step alone on the same
  layout.
* CI time pinned to 2 cores is far above the 60 minutes aimed at, and close
  to CI's limit of 120 minutes. The last complete run, on the previous tree,
  took 6,950 s wall (116 minutes) under `taskset -c 0,1`. A clean clone of
  this tree, run the same way, took 92 s for lint, 4,806 s for `make test`
  (345 passed), 12 s for the coverage report and 14 s for elab. Its later
  steps were not timed to the end on this tree. `make formal` alone, pinned
  to two cores, took 787 s. The top-level builds and runs are the largest
  parts. In two profiled top-level runs, 46% and 53% of the simulation time
  was spent in the hard decoder's constant multiplication (hdd_mul_const)
  and the multiply by alpha that it calls (gf_mul_alpha), and 5% and 6% in
  the general field multiply (gf_mul). Cuts not yet made: a form of those
  multiplications that the simulator evaluates without function calls,
  shorter deadline and mixed-random runs in CI, and mutant copies that reuse
  the compiled C++ of `make test`. An -O0 build of the one-engine top-level
  testbench was tried and ran its tests about five times slower.
* One cover property of the two-engine proof harness, four expiries in one
  cycle (c_expire_four), is not hit by the simulated property tests. Ten
  expiries in one cycle are reached by sched_soft_expire_ten and
  top_engine_expire_ten.
* The mutant rows of brc_interp and brc_psel (m018, m020, m023, m028) are run
  by `make mutants` but not by `make mutants-ci`, because the proofs of m023
  and m028 take about four and two minutes. Both proofs are of the unit at
  P = 2, the size of the reduced build. At P = 8 they also passed, in 855 s and
  441 s, above the runner's limit of 600 s a row.
* brc_sel queues up to three finished records in front of its record writer,
  and three are reached, so the queue has no spare slot. That three are
  enough rests on scripts/sel_queue_search.py, a search of every word sequence
  at the hard decoder's start spacing on a cycle model of the selector, not on
  a proof of the RTL. The model admits every job at the latest decision and
  takes words of 13 rows or more by their first rows with the loosest spacing,
  both argued to be the worst case but not checked by machine. The selector
  proof covers n ≤ 8 and n − k ≤ 4 only. The assertions a_array_free and
  a_push_fits check both bounds in every simulation, and sel_starve drives the
  case in which a word finds the array busy.
* The admission estimate bounds the finish for every mix of codes (interface
  specification, Admission test), and a_finish_bound checks it with no
  allowance. Its term for the re-encoder held by a READY job (the last start
  plus 1,024) can decide with one profile at codes whose interpolation ends
  within about 1,024 cycles of its start, such as (16, 8) or (458, 410) with
  η ≤ 5, so such runs can see fewer admissions than they would without it.
  The term is kept because without it the finish in sched_soft_finish_reenc
  would be 815 cycles late.
* The admission's start estimate B and waiting charge W describe the jobs as
  they were two cycles before the decision, and the brc_psel hold term of
  H_e three cycles before it. A job that starts or leaves in
  those two cycles is still charged, so the estimate is conservative there.
* a_finish_bound compares each finish with the RTL's own estimate, so it
  cannot show an estimate that is too long. sched_soft_admit_bound,
  sched_soft_admit_bound_n2 and sched_soft_admit_bound_short check the
  estimate against the specification's formulas at its boundary, and the
  scheduler's soft unit testbench checks every binding against the formulas
  wherever the two engines' estimates clearly differ or tie. Its slow stand-in
  tests move the estimate that a_finish_bound reads out of the way, because
  their soft units run slower than the specification's bounds to reach expiry
  and queue cases.
* T_corr is two cycles above the corrector's schedule when two banks of
  corrections fold after the search (1,133 at (458, 410) against the stated
  1,135), and one to four cycles above it for n < 8. The specification keeps
  the simpler formula, which errs on the safe side.
* The erasure core's own testbench runs the mode in which the core takes V(x)
  from its input (era_vpoly, era_vpoly_p48) with loaded rows only. The way the
  corrector uses it, with corrections fed as terms, runs in the corrector's
  tests and in every top-level soft test.
* The bound from an expiry to the end of a soft job (eight cycles, the word
  final after nine) is proved at 4 slots only. At 64 slots the assertion
  a_expire_end checks it in every simulation, and sched_soft_expire_seven
  reaches it with seven jobs expiring in one cycle.
* At the laid-out size (OBUF_SLOTS = 8) a soft job under back-to-back traffic
  holds the slot that takes the store to its reserve, so it expires soon after
  admission. The reduced build therefore corrects nothing on the soft path at
  line rate, and its deadline run checks only deadlines and order.
* brc_psel keeps the state of two jobs. With short codes and a busy corrector
  a third job can be started, and its engines wait until a decision is taken.
* No test drives the partner polynomial to x-degree N + 1: the largest seen is
  N (interp_partner).
* The single-stream soft run (top_soft_single_stream) admits few jobs: with the
  urgency rule 65 of 75 failures on one full-rate stream are refused, because
  the stream's backlog leaves no slack for a 6,700-cycle job.
* Four cases that no test reaches are shown impossible and checked by
  assertions instead of cover properties: the corrector's radius check
  (a_within_radius), the correction list's overflow (a_no_overflow) and the
  hard decoder's bank and ring spacing rules (a_ep_implied, a_ring_room). The
  bank-rule argument rests on an enumeration of every legal geometry of three
  consecutive words that is not part of the project. The logic behind the
  first two is kept in the RTL as a guard.
* Words of codes with n ≤ 12 stall the input for one to three cycles each,
  because the Chien stage holds a word for at least four cycles.
* The scheduler proofs leave the admission and expiry decisions free, so
  they prove delivery, order and progress for any decision but not the
  admission bound itself. The assertion a_finish_bound checks that bound in
  simulation only.
* The completion record's margin field reads 0 in every record, because a
  record is written only for a word without a passing hard verdict. The field
  is wired from the verdict and checked to be 0.
* The threshold controllers take each hard verdict at a fixed latency, but
  the port timing places that verdict (L + 3 cycles after the last input
  beat) only for words of 17 symbols or more. A word of 16 symbols or fewer
  can be accepted whole while its first row waits for the hard decoder, so a
  testbench cannot tell from the port alone which later words take a step it
  causes. The adaptation tests use longer codes, and the top-level testbench
  fails a run in which such a word changes a threshold.
* brc_sched.sv has about 800 lines and brc_sched_soft.sv about 850, past the
  guide of about 600 lines of logic for one module. The per-engine handoffs
  are in brc_sched_engine, and the engine ports and the backlog sums keep both
  files above the 600-line split point.
* Mutant rows m040 to m043 were drawn and run in a copy of the tree before
  the table that holds them was committed. `make mutants-ci` runs them from
  the committed table.
