Design review
=============

The architecture was reviewed before any design work. The review worked
concrete cases through it (operations that meet on the same state, full queues,
errors and resets in the middle of traffic) and recomputed its budgets. Each
finding below came with a failing case, and the architecture and the interface
specification carry the fix. A covering test described as not written yet is
planned but does not exist yet.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-1
     - A pass at index 37 of interpolator 0 is only known after iteration 38
       has overwritten the polynomials, and the interpolator has already moved
       to the next job. The error values cannot be computed.
     - high
     - brc_psel keeps double-buffered snapshots of q0 and q1. The passing pair
       is copied into a tagged buffer owned by brc_corr before brc_interp takes
       the next job.
     - interp_llr, interp_b2b and interp_dec_stall (passes at later indices
       of nonzero interpolators with the next job loaded and the decision
       held), corr_basic, top_soft_latency
   * - DR-2
     - A job expires in the cycle of a stage handoff (psel decision, CORR to
       COMMIT, or waiting in the second point buffer). Its slot is reused and
       the late commit corrupts the new word, while the old job completes twice.
     - high
     - READY state, job tags with a generation count, handoffs granted in the
       cycle expiry is evaluated with expiry winning, stale results and writes
       dropped, abort clears brc_psel.
     - sched_soft_expiry (each handoff swept around the expiry with slot
       reuse), the bounded soft task of make formal-sched, interp_abort,
       corr_abort, reenc_abort, sel_abort
   * - DR-3
     - At (458, 410) with η = 10 and ρ = 42 only six non-erased unreliable
       positions exist, yet the interpolators flip mask bits 6 to 9. A wrong
       word can pass.
     - high
     - η_job = min(η, n − k − ρ) in the job record, the model and the latency
       formula.
     - interp_small_eta and reenc_rho against the model, top_soft_erasures
   * - DR-4
     - The commit overwrites the received word and the recheck fails
       afterwards. The received word is lost and no undo fits the budget.
     - high
     - The corrected word's syndromes are checked before any write. The
       read-back check during the commit only raises an integrity fault with
       every symbol erased.
     - corr_check and corr_fail (nothing written on a failed check),
       corr_integrity, top_soft_integrity
   * - DR-5
     - OUT_PARITY with back-to-back input leaves no output slack, so each soft
       job costs about 345 cycles that are never recovered and the input
       finally stalls.
     - high
     - OUT_PARITY is a diagnostic mode whose figures need at least 10% idle
       input.
     - Deadline run in data-only mode (top_deadline5), and an OUT_PARITY run
       at reduced input rate checking zero syndromes (top_hard_parity). The
       soft backlog part waits for the soft path.
   * - DR-6
     - With 32 streams back to back, a released soft result and its two held
       words put about 530 cycles of latency on another stream's hard word.
     - high
     - None in the datapath, because one four-symbol port cannot carry both.
       The 256-cycle figure applies with no released backlog ahead, and
       deadlines bound every word.
     - Hard-latency test with back-to-back words (top_hard_b2b), and the 5%
       deadline run with its latency histogram (top_deadline5). A backlog
       after a soft job waits for the soft path.
   * - DR-7
     - With DEADLINE 8,500 and a failure every 2,300 cycles, the engine starts
       jobs that cannot finish, each of them expires, and almost nothing is
       corrected.
     - high
     - Per-profile SOFT_BUDGET. Only jobs that can still finish are dispatched,
       and admission applies the same test behind the queue.
     - sched_soft_saturate, top_deadline5_soft, top_soft_saturate
   * - DR-8
     - At (200, 152) back to back, pass 2 reads a one-port word buffer while a
       later word writes it. At (458, 410) the margin is zero. A one-port store
       fails the same way for the commit.
     - high
     - 1R1W word-buffer ring holding more than three maximum words, ingest
       spacing that counts ring occupancy, and a 1R1W store.
     - Back-to-back ring tests with RAM port assertions (hdd_b2b, hdd_b2b_200,
       hdd_b2b_512, hdd_b2b_runs, hdd_mixed, hdd_long_short, hdd_gaps) and
       top_hard_mix
   * - DR-9
     - Counting the root counter's latency as occupancy misses the 29-cycle pace
       above n = 468, and degree 25 is reported in the reference, so 5,075 is
       not a true bound.
     - medium
     - Snapshot accepted every ⌈n/18⌉ cycles with latency overlapped. The
       formula uses max(d, ⌈n/18⌉) with the iteration length d of DR-16, and
       tests report the largest degree.
     - interp_worst and interp_pace512 (29 cycles a snapshot at n = 512),
       top_soft_latency
   * - DR-10
     - A single stream carrying all traffic brings 67 words during one soft
       job, more than 64 slots, and the input stalls.
     - medium
     - Four-slot reserve with early expiry of the oldest pending soft job. The
       stream-mix assumption is stated.
     - sched_soft_reserve (1,500 back-to-back words on one stream, no cycle
       without a free slot), top_soft_single_stream
   * - DR-11
     - A failed word takes combine slot 2 and its record is dropped at a full
       FIFO. Firmware never learns of the slot, which is lost until reset.
     - medium
     - Per-slot state readable over APB and a free command.
     - Slot status and free command in combine_basic and csr_basic;
       top_reg_dr11 fills the record FIFO with retained failures, drops
       records, then finds and frees every slot from SLOT_STATE
   * - DR-12
     - An encoder beat in the first cycle after reset meets a generator that
       is only built on APPLY.
     - medium
     - The encoder builds the generator of every enabled profile after reset
       and holds tready low until it is ready.
     - enc_basic, enc_backpressure and enc_shapes offer a message in the first
       cycle after reset, as do top_enc_reset_first at the top and
       top_reg_dr12, which also times the rebuild after each APPLY
   * - DR-13
     - A stream's only word is released in the cycle a new word of the stream
       takes the slot just freed, and the list links the word to itself.
     - medium
     - A slot freed in a cycle is not reallocated in that cycle.
     - Same-cycle release and enqueue tests (sched_take_on_release,
       top_same_cycle_release) and the formal exactly-once proof (make formal,
       task safety)
   * - DR-14
     - The guard covers one word of the job's own length ahead, but a longer
       word of another profile can be ahead in the stream.
     - medium
     - The guard covers one maximum-length word ahead.
     - Mixed-profile streams on the hard path (top_mixed_deadline), and
       sched_soft_behind (a short-deadline word behind a pending soft job)
   * - DR-15
     - The re-encoder needs about 8,300 multiplications in 1,000 cycles and the
       corrector about 5,900 in 600. The reference's seven-multiplier
       re-encoder takes 4,608 cycles.
     - medium
     - Shared erasure-decoder core with about 16 multipliers a cycle.
     - reenc_basic (604 cycles), corr_latency (1,076 cycles), corr_512

Second review
-------------

Writing the interface specification brought three more cases, reviewed in the
same way.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - SR-1
     - n − k = 48 with 47 erasures and one error. The locator has degree 48,
       its 48 roots and values match the syndromes, and a wrong word is marked
       corrected.
     - high
     - The hard verdict also requires 2·(deg Λ − ρ) + ρ ≤ n − k.
     - Directed ρ = 47 with one error in hdd_core_rand, top_verdict_hole and
       model_selftest, expecting the received word as uncorrectable
   * - SR-2
     - A word with a short deadline queues behind words of the same stream
       with longer deadlines. The output choice and the forced expiry look
       only at the head, so the short word misses its deadline.
     - high
     - Per stream, the scheduler keeps the earliest of each word's deadline
       minus the output time of that word and all words ahead of it, as a
       running minimum reset when the stream empties. Output choice and expiry
       use it.
     - sched_effective_deadline and top_mixed_deadline on the hard path, and
       sched_soft_behind with words held by a soft job
   * - SR-3
     - A retained slot's word is still in the soft path when firmware frees
       and re-arms it, or a late soft completion of an older job frees a slot
       that now holds another word.
     - medium
     - A slot is PENDING while its word's soft outcome is open. Firmware free
       and arm are refused then, and the automatic free acts only when the
       stored job tag matches.
     - combine_basic (commands refused while PENDING, automatic free with a
       matching and a stale tag), top_combine_race (ARM and FREE swept around
       the cycle the slot leaves PENDING and around the automatic free) and
       top_combine_soft_autofree. A stale soft completion cannot be produced
       from the ports, so the top-level test runs jobs that reuse a busy slot's
       job ID with a later generation and checks that the slot stays BUSY

Soft-path review
----------------

The iteration of the interpolator was found wrong while the specification
was read, and the architecture was changed. The changed soft-path plan was then
reviewed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-16
     - The two polynomials form a reduced basis whose weighted degrees add up
       to N − 1, so the partner of the minimal polynomial can reach x-degree
       N + 1. One coefficient a cycle then needs up to 54 cycles an iteration,
       and the specification's 30-cycle iteration was neither a bound nor
       within 5,100 cycles a job. Truncating the partner breaks later
       backward steps.
     - high
     - Two coefficients of each of the four component polynomials a cycle
       over ⌈(N + 2)/2⌉ pairs, ⌈(N + 2)/2⌉ + 4 cycles an iteration for any
       input, storage for N + 2 coefficients.
     - interp_partner (largest partner x-degree 48 at N = 48, every snapshot
       against the model's from-scratch interpolation), interp_worst (4,525
       cycles, job interval 4,527)
   * - DR-17
     - (458, 410), DEADLINE 8,500, guard 283: a job arriving 5,100 cycles
       after another is refused, because admission charges the job in the
       interpolators its whole SOFT_BUDGET.
     - high
     - Jobs ahead are charged only their time in the interpolators, the new
       job its whole SOFT_BUDGET, and with an idle engine the start counts
       from the end of its own selection and re-encoding.
     - sched_soft_dr17 (12 jobs 5,100 cycles apart, all admitted and
       corrected), top_soft_dr17
   * - DR-18
     - The passing index is known only after the last root counts of every
       lower interpolator. Waiting for it before the next job starts puts
       about 42 cycles into the job interval.
     - high
     - brc_interp takes the next job at its last iteration, and the decided
       snapshot stays tagged in brc_psel until brc_corr takes it.
     - interp_b2b and interp_dec_stall (next job running while the decision
       waits), interp_worst (next job 2 cycles after the last iteration)
   * - DR-19
     - On a stream that never empties, the stream urgency keeps its first
       value while time runs on, so after about 4,300 cycles no failed word is
       admitted and the stream wins every output choice.
     - high
     - Each word keeps its key, and the urgency is recomputed from the words
       still in the stream plus the beats that have left.
     - sched_soft_dr19 (5,000 words on one stream, corrections to the end),
       top_soft_single_stream
   * - DR-20
     - (512, 504) with η = 6: a job takes about 300 cycles in brc_interp and
       1,270 in brc_corr. Of four failed words a few word times apart, the
       fourth is admitted because the three jobs ahead are charged only their
       interpolator intervals. It reaches brc_corr about 2,900 cycles after its
       estimate and expires, so a correction is lost and engine time wasted.
     - medium
     - Each job ahead is charged the largest of its interval, its correction
       time and the re-encoding of the job behind it, the oldest waiting job
       counts from the end of its own preparation, and a bound on the
       corrector backlog of the started jobs gives a third finish estimate.
       The dispatch test also sees the backlog.
     - sched_soft_dr20 (the fourth of four words refused, then 16 more with
       every admitted job corrected, each finish checked against its estimate
       by a_finish_bound), top_soft_dr20 and top_soft_dr20_b (runs of failed
       words at (512, 504) and (498, 482) as close as admission allows, no
       admitted job expires)
   * - DR-21
     - Soft entries were ordered by 4-bit sequence numbers compared modulo 16,
       which is right only while the live entries span fewer than eight
       allocations. With one job held in CORR while twelve later jobs were
       admitted and failed in brc_psel, a later pending job was taken as the
       oldest, and the slot reserve expired it instead of the held job. Two
       queue heads, and a re-encoder start carrying two jobs, would need two
       queued entries sixteen allocations apart, which the queue cannot hold.
     - high
     - Entries are ordered by an age matrix. A new entry takes every live entry
       as older and is cleared from every other row, so nothing wraps. The
       queue head, the oldest pending job, the retire order and the order
       checks read it. The proofs order jobs by their own admission record and
       place no limit on later admissions.
     - sched_soft_hold_corr (fails on the old ordering, where the reserve
       expiry took a later job), sched_soft_hold_commit, the assertions
       a_head_one, a_reenc_pick_one, a_interp_pick_one, a_corr_pick_one and
       a_age_order in every simulation, and the soft_safety and soft_progress
       proofs with p_head_one, p_reenc_one, p_interp_one, p_reenc_oldest and
       p_interp_oldest
   * - DR-22
     - The admission estimate charged the new job its SOFT_BUDGET as its run
       time. With SOFT_BUDGET below the job's own decision and correction
       bound (2,500 at (458, 410)) a job was admitted whose finish lay past its
       estimate, so it could expire, and a_finish_bound fired in
       top_soft_saturate.
     - medium
     - The admission pipeline forms the job's own bound D + C and charges the
       larger of it and SOFT_BUDGET in E_prep and E_queue. The entry keeps
       that value as its budget, so the expiry rule for waiting jobs uses it
       too. The enable of a_finish_bound is gone from the RTL.
     - top_soft_saturate (SOFT_BUDGET 2,500 and 0), a_finish_bound in every
       top-level test, top_soft_budget_sweep
   * - DR-23
     - The corrector bound n + ⌈n/4⌉ + 626 fits only n − k = 48. At (512, 504)
       brc_corr takes at most 727 cycles against a charge of 1,266, and
       admission refused words that would have finished. At (458, 410) it was
       not a bound either. With 17 corrections at the top of the word, two
       correction banks fold after the search, 1,223 cycles against 1,199.
     - medium
     - T_corr follows the schedule of brc_corr as a function of n, n − k and
       ρ and is computed per job in the admission pipeline. brc_corr asserts
       on every job that its result and its commit end within it. The solve
       core takes V(x) from the record read instead of building it again after
       its folds, which brings the worst case at (458, 410) to 1,123 cycles
       against a bound of 1,135.
     - a_result_time and a_commit_time in every simulation, corr_worst_458,
       corr_worst_48, corr_worst_48_short, corr_worst_16, corr_worst_16_short,
       corr_worst_8 and corr_worst_8_short (measured against the bound),
       top_soft_dr20 and top_soft_dr20_b (more words admitted, none expired)
   * - DR-24
     - An expired job was said to end within eight cycles, and the advice for
       EXPIRE_GUARD counted eight. That was proved at 4 slots only. At 64
       slots seven pending jobs can expire in one cycle, and with one retire a
       cycle by entry index the last could wait behind later jobs.
     - low
     - Entries retire oldest first. The specification states the bound at
       every size, the end of the job within eight cycles of its expiry test
       and the word final within nine, and the advice for EXPIRE_GUARD is
       ⌈n/4⌉ + 169.
     - a_expire_end in every simulation and in the soft_progress proof,
       sched_soft_expire_seven (seven jobs expire in one cycle, the last ends
       eight cycles later)
   * - DR-25
     - Two failed (12, 8) words with verdicts four cycles apart on an idle
       scheduler. The first job reached the queue head of the start estimate
       B about four cycles after its admission, so the second decision took
       B as TIME and left out the first job's preparation, about 1,030
       cycles. With a tight deadline the second word was admitted and then
       expired, and with roomy deadlines a_finish_bound fired.
     - medium
     - The load logic picks the queue head from the states of the same cycle
       as the waiting charge W. B and W then describe the jobs two cycles
       before the decision, which includes a job admitted three cycles
       earlier, the closest that decisions can be.
     - sched_soft_close_pair (the second word refused with Ug 1,600 cycles
       after its decision, and a second estimate of at least the first job's
       preparation and charge plus its own run time), a_finish_bound in every
       simulation
   * - DR-26
     - The reach expiry fired when TIME reached Ug − 3, where the
       specification said Ug, and the estimates used TIME three cycles before
       the decision. At (458, 410) with SOFT_BUDGET 7,000 words were admitted
       with E one and three cycles past Ug, and results two and three cycles
       before Ug expired. An admitted job could expire up to six cycles before
       the finish that its admission relied on.
     - low
     - The expiry keeps its lead, because it reads Ug late, and the
       specification states that a job expires when TIME reaches Ug − 3. The
       dispatch test compares both TIME + S and K + C with Ug − 3. The
       admission requires E ≤ Ug − 3, with TIME of the decision cycle, five
       cycles after the verdict.
     - sched_soft_reach_edge (results seven to four cycles before Ug commit,
       three and two expire), sched_soft_admit_bound (SOFT_BUDGET 7,000 at
       −4, −3, −1 and 0 cycles from Ug − 3), sched_soft_dispatch_corr (a
       waiting job starts with K + C one cycle below and at Ug − 3, and
       expires one cycle above)
   * - DR-27
     - (458, 410), ρ = 0, η = 10. A word that reaches the soft path failed the
       hard verdict, and its chosen index t* is the lowest that passes, so
       vector t* − 1 failed. Because neighbouring vectors differ in one
       symbol, the result lies exactly ⌊N/2⌋ from vector t*, so M = N mod 2
       and every soft result would fall in class 0 of the hard table. The
       margin tells nothing about a soft result.
     - medium
     - Soft results have their own entries, REL_SOFT_KEEP and REL_SOFT_FIX,
       which the commit writes into every row. M on the output and in the
       record is the hard path's margin, zero for soft results.
     - top_rel_soft_mix (soft-corrected words among hard words of every
       class, with soft failed, expired, not admitted and erasures words, every
       lane checked against the model), top_rel_events and
       top_rel_table_rewrite (combined and rewritten-table soft results),
       corr_basic and corr_512 (every committed row against the corrector
       testbench's own changes), cover bins rel_soft_keep, rel_soft_fix and
       soft_corrected
   * - DR-28
     - (458, 410). A burst erases 48 symbols and one more symbol is wrong
       with a single weak bit. Berlekamp-Massey spends all 48 steps on
       erasures, Forney fills them, and the verdict passes whatever the other
       410 symbols hold. The word is wrong in 49 places, yet e = 0 and M = 0
       would rank its symbols above every uncorrectable one.
     - medium
     - A word that passes the hard verdict with ρ = n − k and e = 0 is
       unchecked. Its outcome stays clean or corrected, but its lanes take
       min(r_i, UNC_CAP) like an uncorrectable word.
     - top_rel_hard_classes and its hard-only builds (ρ = n − k with e = 0,
       also with erased symbols that differ from their hard decisions, and
       ρ = n − k − 1 with e = 0), hdd_rel and hdd_rel_nollr, model_selftest,
       cover bin unchecked
   * - DR-34
     - REL_KEEP and REL_FIX take 32 bits, and with REL_SOFT_KEEP,
       REL_SOFT_FIX and UNC_CAP the table does not fit one register. The
       profile block had two free words, and threshold adaptation needs one of
       them.
     - low
     - PROF_REL at +0x18 holds REL_KEEP and REL_FIX, and PROF_SOFT bits 23:12
       hold the soft entries and UNC_CAP. The register header and the
       interface specification carry the layout.
     - top_rel_regs and its hard-only builds (reset, shadow and active copy,
       APPLY, refused APPLY), top_reg_map, csr_basic
   * - DR-29
     - Driven by final-word events, a window of 64 words (7,360 cycles at
       (458, 410)) counts soft-path failures 6,000 to 11,400 cycles after
       their verdicts, under the previous window's threshold. With
       F(τ) = 4 + 4·abs(τ − 2) and HYST = 2 the search steps 2, 3, 4, 3, 4, 5, …
       and sweeps the whole range, with 13.4 failures a window against 4 at
       τ = 2.
     - high
     - The controller counts at the hard verdict, which comes at a fixed
       latency and in input order, with the word's snapshot threshold, and
       counts only words decoded under its current threshold.
     - top_adapt_best_min and top_adapt_best_max (a channel with one best
       threshold, started at each bound, every word checked against the
       threshold that the model's controller gives), top_adapt_best_min_hard
       and _hardnc, adapt_basic, adapt_random, adapt_random_2, adapt_dense
   * - DR-30
     - WIN = 4 and fifteen words counted. A soft-corrected word of stream 3
       and a clean word of stream 7 become final a few cycles apart, in an
       order that the specification leaves free, so whether the window steps
       depends on which is sixteenth. The next word's erasure flags then
       differ, and the model cannot predict them without reading τ from the
       design.
     - high
     - The event is the verdict (DR-29). The specification states the
       verdict cycle from the port timing (V = L + 3 for words of 17 symbols
       or more) and that a first beat accepted two cycles after the verdict
       of a window's last word takes the new threshold.
     - top_adapt_step_apply (first beats around a step, one cycle before and
       at the stated cycle), and every top_adapt_* test, which predicts each
       word's threshold from the testbench's own port timing
   * - DR-31
     - Perturb and observe steps at every window with a failure. With
       F(1) = 8, F(2) = 4 and F(3) = 8 the threshold cycles 2, 3, 2, 1, …
       (6 failures a window against 4), and on a flat region with a cliff
       (F = 1 for τ ≤ 4, F(5) = 3, F(6) = 40) it walks onto the cliff every
       12 windows (4.6 against 1).
     - medium
     - Hold and probe: one step every 2^PROBE held windows, kept only when
       the probe window's failures fell by more than HYST against the last
       held window, otherwise stepped back with the direction reversed. A
       held window without failure never probes.
     - top_adapt_cliff (the threshold never stays past the cliff; the
       failure rate over the run is printed beside the best fixed
       threshold's), model_selftest
   * - DR-32
     - Profile 0 has adapted from 2 to 5. Firmware writes profile 1's shadows
       and sets APPLY to add a format. APPLY copies all four shadows, so
       profile 0 returns to 2 and loses its search.
     - medium
     - APPLY copies the threshold and restarts the controller only for
       profiles whose PROF_SOFT or PROF_ADAPT was written since their last
       accepted APPLY. A refused profile keeps its mark.
     - top_adapt_apply_other, top_adapt_apply_own, csr_basic
   * - DR-33
     - TAU_MIN = 0 with the best threshold at 0. The controller returns to
       the bound at each probe and would raise a bound interrupt every second
       window. An empty range (TAU_MIN > TAU_MAX) makes clamping depend on the
       order of the compares.
     - low
     - The bound interrupt is raised on the first arrival at a bound after a
       restart only. A profile is legal only with TAU_MIN ≤ TAU_MAX, WIN ≤ 10
       and, with ADAPT_EN, its threshold within the range.
     - top_adapt_bound_irq (one interrupt over a run pinned at a bound, and
       one more after a restart), top_adapt_empty_range, csr_basic

Second soft engine review
-------------------------

The plan for a second soft engine, with jobs bound to an engine and the
queue, selector, scheduler and store shared, was reviewed in the same way.
The review found one fault of the new plan and two older faults that a second
engine makes likelier. The review also worked through, and found sound, each
engine's 5,100-cycle interval with one bound job re-encoding under the current
interpolation, soft latency with an engine idle, per-engine record read and
commit ports that add no wait, two commits at their guard limits a word time
apart, out-of-order finishes across engines within one stream, an abort on one
engine while the other commits, an APPLY with jobs of the profile on both
engines, and the reduction of every rule to the single-engine rule at
SOFT_ENGINES = 1.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-35
     - (512, 464), η = 10, one profile. Engine 0 interpolates a ρ = 0 job for
       up to 256 more cycles, and the corrector of engine 1 holds a ρ = 46 job
       with a second one decided behind it. A new ρ = 46 job is estimated on
       engine 0 (finish t + 3,184 against Ug − 3 = t + 3,300), but a binding
       made when re-encoding starts sends it to engine 1, whose interpolators
       are idle. It reaches the corrector at t + 2,308 and would finish at
       t + 3,462, so it expires at dispatch. With both engines' interpolators
       idle, a tie rule likewise sends a job to an engine whose corrector is
       two jobs deep while the other engine is idle.
     - medium
     - A job is bound at admission to the engine with the earlier estimated
       finish, engine 0 on a tie. Each engine's estimate is the single-engine
       formula over that engine's own start estimate, waiting charge and
       corrector bound. The job table records the engine, and the job never
       moves.
     - top_engine_dr35_corr and top_engine_dr35_idle (both cases, every
       admitted job finishes within its estimate and none expires),
       sched_soft_bind_corr, sched_soft_bind_idle, sched_soft_bind_tie,
       a_finish_bound in every simulation
   * - DR-36
     - (512, 464) with ρ = 46 (N = 2). J and D counted N·d for the first
       vector's forward pass, but for small N the root counter's pace sets
       each iteration. D + C was 1,215 while T_int + T_corr is 1,242, and J
       was 37 against the specification's own interval of 68, so the
       admission estimate could be up to 31 cycles early.
     - low
     - J = max(N·s, F) + (G − 1)·s + 25 and D = J − 9 + ⌈n/18⌉, with
       s = max(d, ⌈n/18⌉), the per-iteration cost of the interpolation bound,
       and F its first-vector term, so that J ≥ I + 25 and D ≥ T_int for
       every code. J stays 5,100 at (458, 410) and becomes 83 at (512, 464)
       with ρ = 46.
     - sched_soft_admit_bound_n2 (at (512, 464) with ρ = 46, one cycle either
       side of the limit), top_soft_dr36
   * - DR-37
     - (458, 410), EXPIRE_GUARD 284, 103 output beats a word. Streams A and
       B each hold a soft job with one word behind it and reach their guarded
       urgency Ug in the same cycle, with one word of another stream on the
       port. Both jobs expire at Ug − 3, and the port sends that word (136
       cycles), then A, A2, B and B2. B ends at about Ug + 451 against its
       deadline of Ug + 387, and B2 at Ug + 554 against Ug + 490. The guard
       covers one word of another stream, not the backlog of a second stream,
       and two engines let two results end together.
     - medium
     - The expiry, dispatch and admission rules compare with
       Ug_s − 3 − X_s, where X_s counts the output beats still to leave in
       every stream served before s. brc_sched_backlog forms X_s from the
       output order and the beats of each stream, and the scheduler reads it
       three or four cycles late. The interface specification gives the
       argument, with a condition on the DEADLINE values of different
       profiles.
     - top_deadline_dr37_pair and top_deadline_dr37_pair_one (the case
       above, at two engines and at one), top_deadline_dr37_drain and
       top_deadline_dr37_drain_one (a second stream's backlog still
       draining), sched_soft_backlog, sched_backlog_directed,
       sched_backlog_random

Review of the landed second engine
----------------------------------

The integrated two-engine RTL was then read against the specification by a
reviewer with no part in it, who worked cases through the scheduler, the
engine wrapper, the record store and the commit ports and confirmed the
finding below in simulation. The review also checked, and found to hold, the
per-engine estimates and the binding at a worked case of each side, the
amended J and D, the lags of X_s and Ug_s in each rule, the live-entry bound
of ten and the expiry bound t + 11, the routing of aborts and record reads,
the record's engine bit, the busy bits, and the one-engine build.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-38
     - (458, 410), EXPIRE_GUARD 287. The scheduler chose the next word for
       the output as soon as the previous word started and held that choice
       until the output took it. Job j of stream 3 is bound to engine 0 near
       its limit, and job o of stream 5, which the output serves after
       stream 3, ends on engine 1 just before j, with six words of stream 5
       behind it. j's commit ends while a stream-5 word is on the port and
       the next stream-5 word is already chosen, so both go before stream 3.
       j's follower misses its deadline by up to 31 cycles. One engine was
       exposed too, and two engines make the case likelier.
     - high
     - The choice is made again in every cycle until the output starts the
       word, so only the word in progress goes ahead of a stream that has
       become more urgent, as the guard assumes. The interface
       specification states the rule under Release and ordering.
     - top_offer_give_way and top_offer_give_way_one (the case above over a
       sweep of offsets, failing on the old rule), the scheduler unit tests
       (whose model predicts the offer in every cycle), a_rel_head and
       a_rel_give_way in every simulation

Review of release 1.3: deadlines that differ and three faults
-------------------------------------------------------------

A code review of release 1.3 found that deadlines are missed when profiles
have different DEADLINEs. The fix was reviewed before it was built, by working
cases through it, and three faults of its first form were found (DR-40, DR-41,
DR-44). Further faults were found in the landed block: in the combining
datapath, the admission estimate, the layout's port constraints, the RAM
wrappers' checks and a path of the register block.
Cycle figures use (458, 410), data-only output (103 beats a word) and
EXPIRE_GUARD 600 unless a row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-39
     - Profiles with DEADLINE 8,754 (soft) and 2,000 enabled. Two failing words
       of the first profile hold streams 1 and 2 with 31 words behind them
       until their jobs end. The words of the second profile that arrive
       meanwhile have earlier latest starts than the held words, so the output
       serves them first, and the backlog released behind the jobs then delays
       every later word. A word of the second profile left 46 cycles late, and
       with DEADLINE 12,000 against 2,000 held words missed by up to 1,900
       cycles. The guarantee needed every enabled DEADLINE within
       ⌈n/4⌉ − out(w) of the others.
     - high
     - A word is long while its window exceeds DL_min, the shortest DEADLINE
       of the enabled profiles. While a long word is in the block, every
       pending soft job expires and every failed word is refused whenever Y,
       the output beats still to leave in every stream, exceeds
       DL_min − out_max − G_max − M. The specification drops the condition on
       DEADLINE differences and gives the argument under Expiry.
     - top_dlmix_report_soft, top_dlmix_report_hard, top_dlmix_dr39,
       top_dlmix_run32 and their ``_one`` versions (all but the last fail on
       release 1.3), sched_soft_drain_long, sched_soft_drain_off
   * - DR-40
     - The first form of the fix compared X_s, the backlog of the streams
       served first, with DL_min. DEADLINEs 12,000 and 2,000, X_9 = 1,030,
       stream 3 holds five released words of the long profile behind streams
       1 and 2. At the expiry of stream 9's job a short word joins stream 3,
       whose urgency then falls below stream 9's, so all 618 beats of stream 3
       go first and the held word of stream 9 ends about 126 cycles late.
     - high
     - The test uses Y, the beats of every stream, plus one word of the largest
       out(w), in place of X_s.
     - top_dlmix_dr40 and top_dlmix_dr40_one (fail on release 1.3)
   * - DR-41
     - Only profile 0 (12,000) enabled, 30 released words wait on the output.
       An APPLY enables profile 1 (2,000). Words of profile 1 at line rate go
       ahead of the last profile-0 word, which ends about 290 cycles late. An
       APPLY that shortens a profile's own DEADLINE does the same, and so does
       an APPLY that takes effect while soft jobs of the old DEADLINE are
       pending.
     - high
     - An APPLY that lowers DL_min stays pending until Y fits the limit of the
       new set. While it waits the test is on against that limit, so pending
       jobs expire and failed words are refused. STATUS bit 4 shows the wait,
       and the specification bounds it. The long flags are compared with the
       present DL_min in every cycle, so words of the old DEADLINE turn the
       test on once the APPLY has taken effect.
     - top_dlmix_report_apply, top_dlmix_dr41_released, top_dlmix_dr41_pending,
       top_dlmix_dr41_own and their ``_one`` versions (fail on release 1.3),
       top_engine_expire_ten (ten pending jobs expired by a waiting APPLY),
       sched_soft_drain_wait, sched_soft_drain_lower, csr_basic
   * - DR-44
     - Profile 1 (2,000) is disabled, so DL_min = 12,000, but a stream still
       tags words as profile 1. They leave uncorrectable with deadline
       a + 2,000 and pass a held word, which ends about 1,050 cycles late.
     - medium
     - The window of a word whose profile is not enabled is the larger of its
       DEADLINE and DL_min, taken with the profile snapshot of its first beat.
     - top_dlmix_dr44, top_dlmix_report_off and their ``_one`` versions (fail
       on release 1.3), csr_basic
   * - DR-45
     - Profile (96, 48) with RETAIN. A failed word is retained and its slot
       armed. Its re-read follows another word with no idle cycle, so its first
       row waits for the hard decoder while the second row is staged. In those
       cycles the slot RAM is not read, and brc_ingest added the RAM output of
       every held cycle to the staged row. The PDK's macro models give unknown
       data in a cycle without a read, so the combined word was decoded from
       wrong sums (err_count 20 where the sums give 19).
     - high
     - brc_ingest forms the sum only in the cycle after the slot read and keeps
       it in the staged row, and brc_combine drives the slot data only in the
       cycle after a read. Every other reader of RAM data was checked to use it
       only in the cycle after its read. The macro models of the testbench now
       lose their read data in every cycle without a read, as the PDK's do.
     - top_combine_held_reread (two seeds, full and hard-only builds),
       ingest_basic and combine_basic with the macro models (both fail on
       release 1.3), common_ram_rand
   * - DR-46
     - Four soft profiles of different codes. A (512, 504) η = 6 job is
       admitted behind a waiting (458, 410) η = 4 job whose decision bound D is
       983 cycles longer. The new job enters brc_corr only after the waiting
       job's correction, 183 cycles after its estimate, and a_finish_bound
       fires. The specification allowed the difference but the assertion did
       not. Two more cases of mixed codes break the same bound: the oldest
       waiting job held by the two-job limit of brc_psel while a longer job is
       in brc_corr, and a waiting job whose re-encoding can begin only at the
       start of the job ahead of it, later than the preparation charged to it.
     - low
     - A fourth term H_e + W_e + Dmax_e + C_j, with Dmax_e the largest D of
       the jobs waiting on engine e. Each waiting job is charged Q*, which also
       covers the largest C of the engine's jobs and a preparation longer than
       the smallest charge ahead of it, and H_e adds the brc_psel hold to the
       start of the oldest waiting job. The specification gives the recursion
       that the estimate bounds and why the new terms never decide with one
       code, η and ρ. a_finish_bound has no allowance.
     - sched_soft_chain_mixed and sched_soft_chain_mixed_one (fail on release
       1.3), sched_soft_finish_hold and sched_soft_finish_prep (46 and 67
       cycles late on the earlier estimate), top_soft_finish_psel,
       top_soft_finish_prep and their one-engine runs (a_finish_bound fires on
       the earlier estimate), top_soft_finish_mixed_s4,
       top_soft_finish_sharp_s37
   * - DR-47
     - The port constraints took the outside registers' clock as a virtual
       clock with 200 ps of source latency at both corners, while the block's
       own tree delay is about 330 ps at the fast corner and 560 ps at the slow
       one. The fast-corner hold figure was measured against an outside edge
       earlier than the stated assumption.
     - medium
     - The port delays are given relative to the clock at the block's own
       registers at each corner, so both corners time the ports against the
       insertion delay of the routed tree. The interface specification states
       the budgets and that assumption.
     - ``make pnr``: port setup and hold slack and the insertion delay of each
       corner in the sign-off figures
   * - DR-48
     - Every job (16, 8), one profile. A job in READY keeps the re-encoder
       until it starts in brc_interp, and at short codes the interpolators
       leave a job well within 1,024 cycles of its start. The job behind it
       then ends its preparation later than B_e allows, and finished 815
       cycles after its estimate.
     - medium
     - While the oldest waiting job is QUEUED or REENC, B_e also takes the
       last start in the engine's interpolators plus 1,024. This term can
       decide with one profile at codes whose interpolation is that short,
       such as (16, 8) or (458, 410) with η ≤ 5, so such runs can see fewer
       admissions than before.
     - sched_soft_finish_reenc (fails on the earlier estimate)
   * - DR-49
     - The RAM wrappers' port checks (a_rd_addr_range, a_wr_addr_range,
       a_no_rd_wr_collision, a_addr_range) were not disabled in reset, so a
       caller's enables and addresses, random until its registers are reset,
       fired a_rd_addr_range at the first clock edge for some simulator seeds.
     - low
     - The wrappers take a reset input that drives only their checks, and
       every caller connects its own reset. No synthesized logic changes.
     - top_hard_b2b_s5 and top_hard_b2b_one_s3 (the seeds that fired)
   * - DR-50
     - The deadline figures of the set that an APPLY would copy were formed in
       the cycle after the profile's legality and out(w), and reduced-build
       synthesis missed setup by 289.5 ps on that path.
     - medium
     - The set is registered before its figures are formed, so the figures
       take three cycles. An APPLY waits for formed figures as before, so it
       can take effect one cycle later than on release 1.3.
     - ``make pnr`` (reduced-build synthesis), ``make synth``, csr_basic

Register block
--------------

The cases of the register block (APPLY at a boundary and while a word is open,
a shadow write in the APPLY cycle, counter increment and clear together,
interrupt set and clear together, record push and pop together on a full and
on an empty FIFO, and an access in the first cycle after reset) are covered by
the csr_basic unit test.
