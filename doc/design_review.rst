Design review
=============

The architecture was reviewed before any design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in the middle of traffic, and its budgets recomputed. Each finding below
came with a failing case, and the architecture and the interface specification
carry the fix. A covering test marked "not yet written" is planned but does not
exist yet.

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
     - A pass at index 37 of engine 0 is only known after iteration 38 has
       overwritten the polynomials, and the engine has already moved to the
       next job. The error values cannot be computed.
     - high
     - brc_psel keeps double-buffered snapshots of q0 and q1. The passing pair
       is copied into a tagged buffer owned by brc_corr before brc_interp takes
       the next job.
     - Soft decode passing at a later index of a nonzero engine with the next
       job waiting, checked against the model (not yet written)
   * - DR-2
     - A job expires in the cycle of a stage handoff (psel decision, CORR to
       COMMIT, or waiting in the second point buffer). Its slot is reused and
       the late commit corrupts the new word, while the old job completes twice.
     - high
     - READY state, job tags with a generation count, handoffs granted in the
       cycle expiry is evaluated with expiry winning, stale results and writes
       dropped, abort clears brc_psel.
     - Directed expiry at every handoff with immediate slot reuse, and the
       formal exactly-once proof (not yet written)
   * - DR-3
     - At (458, 410) with η = 10 and ρ = 42 only six non-erased unreliable
       positions exist, yet the engines flip mask bits 6 to 9. A wrong word can
       pass.
     - high
     - η_job = min(η, n − k − ρ) in the job record, the model and the latency
       formula.
     - Soft jobs with ρ from n − k − η + 1 to n − k − 2 against the model (not
       yet written)
   * - DR-4
     - The commit overwrites the received word and the recheck fails
       afterwards. The received word is lost and no undo fits the budget.
     - high
     - The corrected word's syndromes are checked before any write. The
       read-back check during the commit only raises an integrity fault with
       every symbol erased.
     - brc_corr unit test of the pre-commit check, and a top-level test that
       forces a read-back fault (not yet written)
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
     - 5% deadline run reporting soft-corrected words and expiries after
       dispatch (not yet written)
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
       formula uses max(d + 5, ⌈n/18⌉) and d = 25, and tests report the largest
       degree.
     - Soft-latency measurement at (458, 410) and at n = 512, n − k = 48
       (not yet written)
   * - DR-10
     - A single stream carrying all traffic brings 67 words during one soft
       job, more than 64 slots, and the input stalls.
     - medium
     - Four-slot reserve with early expiry of the oldest pending soft job. The
       stream-mix assumption is stated.
     - Single-stream run with soft failures: no stall, exactly once, in order
       (not yet written)
   * - DR-11
     - A failed word takes combine slot 2 and its record is dropped at a full
       FIFO. Firmware never learns of the slot, which is lost until reset.
     - medium
     - Per-slot state readable over APB and a free command.
     - Fill the record FIFO, retain, then find and free the slot over APB
       (not yet written)
   * - DR-12
     - An encoder beat in the first cycle after reset meets a generator that
       is only built on APPLY.
     - medium
     - The encoder builds profile 0 after reset and holds tready low until it
       is ready.
     - Encoder beat offered in the first cycle after reset (not yet written)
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
     - Mixed-profile streams on the hard path (top_mixed_deadline). Expiry
       behind a long word waits for the soft path (not yet written)
   * - DR-15
     - The re-encoder needs about 8,300 multiplications in 1,000 cycles and the
       corrector about 5,900 in 600. The reference's seven-multiplier
       re-encoder takes 4,608 cycles.
     - medium
     - Shared erasure-decoder core with about 16 multipliers a cycle.
     - brc_reenc and brc_corr unit tests measuring ≤ 1,000 and ≤ 1,200
       cycles at (458, 410) (not yet written)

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
     - sched_effective_deadline and top_mixed_deadline on the hard path. The
       case with words held by a soft job waits for the soft path (not yet
       written)
   * - SR-3
     - A retained slot's word is still in the soft path when firmware frees
       and re-arms it, or a late soft completion of an older job frees a slot
       that now holds another word.
     - medium
     - A slot is PENDING while its word's soft outcome is open. Firmware free
       and arm are refused then, and the automatic free acts only when the
       stored job tag matches.
     - Combine test with a firmware command during the soft job and a stale
       completion (not yet written)

Register block
--------------

The register block's own cases (APPLY at a boundary and while a word is open,
a shadow write in the APPLY cycle, counter increment and clear together,
interrupt set and clear together, record push and pop together on a full and
on an empty FIFO, and an access in the first cycle after reset) are covered by
the csr_basic unit test.
