Soft-decision path design
=========================

The soft path takes a word that failed the hard verdict and decodes it with
the low-complexity Chase (LCC) algorithm of Hardware Complexities of Algebraic
Soft-decision Reed-Solomon Decoders and Comparisons, Sections II and IV.B. The
work is done by soft engines. An engine (brc_soft_engine) holds one brc_reenc,
one brc_interp with P interpolators, one brc_psel and one brc_corr, and the
block has SOFT_ENGINES of them. brc_sel, the soft queue and brc_sched are
shared. The units of an engine run as a pipeline of jobs. While its brc_interp
works on one job, its brc_reenc prepares the next one and its brc_corr
finishes the previous one. brc_sched owns the jobs, binds each job to an
engine when it admits it, grants each handoff between the units and aborts
the unit that holds a job when the job expires. What is computed is defined
in the interface specification. Here you find how the units split the work
and what passes between them.

Job flow
--------

===========  ==============================================  =====================
Job state    Held by                                         Leaves on
===========  ==============================================  =====================
QUEUED       brc_sel record (written while pass 2 streams)   reenc start
REENC        brc_reenc                                       reenc done
READY        brc_interp load buffer                          interp start
INTERP       brc_interp interpolators, then brc_psel         psel decision
CORR         brc_corr                                        corr result
COMMIT       brc_corr, writing the store                     commit done
===========  ==============================================  =====================

From REENC on, the units are those of the engine that the job is bound to.
brc_sched admits a word at its hard verdict, binds it to an engine and gives
it a record entry, one of 4 + 4·SOFT_ENGINES (8 or 12). brc_sel writes the job
record into that entry, and the entry stays allocated until the job is final.
At most four jobs are QUEUED, REENC or READY together, whatever their engines.
Each engine holds at most two jobs in INTERP (one in its interpolators and one
with a decided vector in its brc_psel) and one in CORR or COMMIT, and one more
entry of each engine can belong to a job that has just ended. The entry count
is therefore enough.

brc_sched grants the handoffs of each engine on its own, as follows.

===================  =============================================================
Handoff              Granted to engine e when
===================  =============================================================
Re-encoder start     The oldest QUEUED job bound to e has its record written, e
                     holds no job in REENC or READY, and the second point buffer
                     of its interpolators is free
Interpolator start   A job bound to e is READY, and e's brc_psel has room (fewer
                     than two jobs of e in INTERP)
Corrector start      e's brc_psel has a passing decision, and e holds no job in
                     CORR or COMMIT
Commit grant         e's corrector has a passing result, and the job has not
                     reached its expiry
===================  =============================================================

Jobs pass the units of one engine in admission order, and each brc_psel
decides its oldest job first. Between engines the order is free, so a younger
job can finish first. Release already holds a final word behind the older
words of its stream, so a stream still leaves in order. brc_sched keeps the
decision bound and correction time of each entry, its charge on every engine,
and for each engine the start estimate, waiting charge and corrector bound of
the jobs bound to it, for the admission test of the interface specification.
The admission forms a new job's charge for both engines in parallel with the
engine choice and writes both, so that the choice drives only the entry's
engine field and no charge select. Each engine's bookkeeping reads the charges
of its own column, which holds the bound engine's charge for each of its jobs. The admission
pipeline (brc_sched_admit), the load bookkeeping (one brc_sched_load for each
engine), the expiry tests (brc_sched_expiry) and the backlog sums of the
output (brc_sched_backlog) are submodules of brc_sched_soft.

Each message between the soft units carries the job tag (slot and
generation). brc_sched sends an abort with the tag of an expired job to the
engine that holds it, at most one abort a cycle, and brc_sel sees the aborts
of every engine. A unit that holds that tag drops the job in
the next cycle and is then free for a new one. Because a unit also drops any
later message of an aborted job, a stale result cannot reach the store.

Unit interfaces
---------------

All handshakes transfer in a cycle in which valid and ready are both high. A
source holds its valid and data until the transfer. The types are defined in
``brc_soft_pkg``.

Soft engine
~~~~~~~~~~~

brc_soft_engine has the parameter P and connects its four units as the
sections below describe. Its ports to the shared units are these.

=====================  =====================================================
Ports                  Connected to
=====================  =====================================================
``reenc_*``            brc_sched, index e of its per-engine ports
``interp_*``           brc_sched, index e
``dec_*``              brc_sched, index e
``corr_*``             brc_sched, index e
``commit_*``           brc_sched, index e
``abort_*``            brc_sched, the abort of engine e
``rec_rd*``            brc_sel, read port 2e (index 0, re-encoder) and read
                       port 2e + 1 (index 1, corrector)
``cm_*``               brc_obuf, commit port e
=====================  =====================================================

brc_sched takes the per-engine ports as packed arrays indexed by engine, and
brc_obuf takes its commit ports the same way. No port of one engine waits for
the other engine, so both engines can hand off, decide, commit and end a
commit in the same cycle. brc_sel takes the OR of the abort valids with the
job of the valid one. brc_combine frees its slots from the scheduler's end
message and needs no abort.

Admission and selection
~~~~~~~~~~~~~~~~~~~~~~~

==========================  ===========  =================================================
Signal                      Direction    Meaning
==========================  ===========  =================================================
``verdict_valid``           hdd → sel    Hard verdict. A word with ``ok`` clear and reason
                                         NONE is a candidate
``p2_valid``, ``p2``        hdd → sel    Pass-2 rows of every word, lane 0 highest position
``admit_valid``, ``admit``  sched → sel  One decision for every candidate, in verdict
                                         order, 2 to 8 cycles after its verdict, with
                                         the engine it binds the job to
``rec_done_valid``,         sel → sched  The record of an admitted job is written
``rec_done_job``
``rec_rd_valid[R]``,        reenc, corr  Record row read, with data one cycle later on
``rec_rd[R]``               → sel        ``rec_rd_data[R]``, R = 2·SOFT_ENGINES. Port
                                         2e serves the brc_reenc of engine e and port
                                         2e + 1 its brc_corr
==========================  ===========  =================================================

brc_sel takes the pass-2 rows of each candidate while the decision is still
open. It merges four candidates a cycle into a sorted array of 48 entries keyed
by (not erased, reliability) and arrival. Because positions arrive highest
first, a later arrival with the same key always ranks ahead. This gives the
order of the interface specification, with erased positions first and each
group sorted by reliability and then by position. Fill symbols arrive first
with the highest key and cannot reach the first n − k entries. The first n − k entries of the array are
R̄ in selection order. Row i of a record holds entry i of R̄ (position, hard
symbol, second symbol, erased) and the syndrome S_(i+1) of the hard word. The
non-erased entries of R̄ in row order have ranks 0, 1, 2 and so on.

The record store has four banks (row i in bank i mod 4), which lets brc_sel
write four rows a cycle. Each bank is kept once for each read port, so that
every port reads without waiting. brc_sel writes a record into a spare copy as
soon as the word has ended, without waiting for the admission decision. A
small table maps each entry number to a copy. An admitted record is renamed
into its entry, and a refused or aborted one returns its copy to the spares.

brc_sel has one sorted array and one writer. A finished array goes straight to
the writer when the writer is free, and otherwise into a queue of three records
of 24 rows each, which frees the array for the next word. A word of R pass-2
rows has at most min(2R, 48) record rows, so the writer spends at most ⌈R/2⌉
cycles on its record, and never more than 12. Under the hard decoder's start
spacing the writer therefore never has more than 12 cycles of work left when a
word's pass 2 starts. A record waits only if its word has at most 11 rows (22
record rows).

The program scripts/sel_queue_search.py checks that three queued records are
enough. It steps a cycle model of the array, the queue, the writer, the spare
copies and the commits, and searches every sequence of words that the hard
decoder's start spacing allows, for every code with n ≤ 512, 2 ≤ n − k ≤ 48 and
k ≥ n − k, mixed in any order and with any gaps. Every word is admitted 8
cycles after its verdict, because an earlier or a refusing decision only
shortens or drops a record. A word of 13 rows or more is modelled by its first
13 rows, or as many more as the search chooses, followed by the loosest spacing
of any long word. Run ``python3 scripts/sel_queue_search.py`` (about a minute).
It visits 327,521 states and finds at most three records waiting at once and no
word that finds the array busy. Three are reached, in the search and in the
simulation of the tests sel_overload and sel_overload_mix, so the queue has no
spare slot. With ``--replay`` the program runs the verdicts, rows and decisions
that a selector testbench run with ``+queue_trace`` prints, and it reproduces
the simulated queue depth in every cycle. The assertions a_array_free and
a_push_fits check both bounds in every simulation.

Every candidate is therefore selected. A record is complete ⌈(n − k)/4⌉ + 3
cycles after the last pass-2 row when the writer is free and within 15 cycles
of it otherwise, or one cycle after the admission decision if that is later.

Should a word still find the array busy at its first row, brc_sel does not
select it and sends no ``rec_done_valid`` for its job, which then expires at
its deadline. Later jobs bound to the same engine wait until then, because
the re-encoder of an engine only starts the oldest queued job bound to it. The array of the word before it is kept and
written once the writer takes it. The test sel_starve holds the writer from the
testbench to drive this case.

Re-encoding
~~~~~~~~~~~

===================================  ==============  ==================================
Signal                               Direction       Meaning
===================================  ==============  ==================================
``reenc_start_valid/ready``,         sched → reenc   Start a QUEUED job whose record is
``reenc_start``                                      written and whose points have a
                                                     free load buffer
``pt_wr_valid``, ``pt_wr``           reenc → interp  One point a cycle, index 0 upward
``reenc_done_valid``,                reenc → sched,  All points are written and the job
``reenc_done_job``                   interp          is READY
===================================  ==============  ==================================

brc_reenc reads the n − k record rows and runs the erasure-decoder core with
R̄ erased. The core returns, for each entry m of R̄, the value e_m that the
codeword φ takes there and V'(α^(l_m)). Point j is the j-th non-erased entry of
R̄ (its rank is j when j < η_job), with

   y_hard = (hard + e_m)·α^(l_m)·V'(α^(l_m)),
   y_second = (second + e_m)·α^(l_m)·V'(α^(l_m)).

brc_reenc and brc_corr each instantiate a copy of the same erasure-decoder
core (brc_era_core). It loads the n − k erased positions l_m, the value of the
word at each of them and the syndromes of the word, folds in further sparse
terms (position and value) if given, and then returns e_m and V'(α^(l_m)) for
m = 0 … n − k − 1 and the coefficients of V(x) = Π (x − α^(l_m)). It builds
V(x) after its folds, one factor a step, unless its VPOLY_IN parameter is set.
It then loads V(x) from an input when the last fold ends and goes straight on
to the evaluator, which saves the 100 locator cycles of a 48-parity job. In
check mode it folds the terms into the syndromes and reports whether they are
all zero. It runs 16 multipliers a cycle, and in brc_reenc it finishes a
48-parity job 552 cycles after its last load. Because extra terms are folded
sixteen at a time, the core paces them with a ready signal.

Interpolation and selection
~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================================  ================  ===================================
Signal                             Direction         Meaning
=================================  ================  ===================================
``interp_start_valid/ready``,      sched → interp,   Move the READY job into the
``interp_start``                   psel              interpolators. Ready rises within
                                                     25 cycles of the last iteration of
                                                     the previous job
``interp_done_valid``,             interp → sched    All interpolators have ended their
                                                     walks
``interp_done_job``
``snap_valid[g]/ready[g]``,        interp → psel     Minimal polynomial of one test
``snap[g]``                                          vector of interpolator g
``stop[g]``                        psel → interp     Interpolator g ends its walk
``dec_valid/ready``, ``dec``       psel → sched,     Lowest passing test vector of the
                                   corr              job, or no pass
=================================  ================  ===================================

A snapshot carries q0 and q1 of the minimal polynomial up to x^24, the degree
of q1 (63 when q1 is zero), the test-vector index and a flag for the last
index of the interpolator's range. brc_psel rejects a snapshot whose q1 degree
is above ⌊N/2⌋ at once, and counts the roots of the others over α^0 … α^(n−1)
with 18 lanes, one snapshot every ⌈n/18⌉ cycles. It raises ``stop[g]`` when
interpolator g passes or a lower interpolator has passed. The decision is the
first pass of the lowest passing interpolator, once all lower interpolators
have ended without a pass. It stays in the second snapshot buffer of that
interpolator until brc_sched hands it to brc_corr, and only that interpolator
waits if it needs the buffer first. brc_psel keeps the state of two jobs. A
third job that the interpolators take while brc_psel still holds two (possible
with short codes while brc_corr is busy) is parked. Its interpolators see no
snapshot ready and no stop until a decision is taken. An interpolator that is
told to stop withdraws a snapshot that has not been transferred.

Correction and commit
~~~~~~~~~~~~~~~~~~~~~

=================================  ================  ===================================
Signal                             Direction         Meaning
=================================  ================  ===================================
``corr_start_valid/ready``,        sched → corr      Start correction of a passing
``corr_start``                                       decision, together with ``dec``
``corr_result_valid``,             corr → sched      Pre-commit checks done
``corr_result``
``commit_go``                      sched → corr      Start the commit (tag checked)
``cm_rd``, ``cm_wr``               corr → obuf       Store read and write of the slot,
                                                     on the engine's own commit port
``commit_done_valid``,             corr → sched      Commit ended, with the read-back
``commit_done``                                      syndrome verdict
=================================  ================  ===================================

brc_corr runs a serial Chien search over positions 0 … n − 1 of q1, q0, q1'
and V, and forms e_j = α^(−j)·q0(α^j) / (q1'(α^j)·V(α^j)) at each root in R.
It then runs its erasure-decoder core with those corrections as sparse terms
and R̄ erased, and counts the distance to the chosen test vector. This core
takes V(x) from brc_corr, which builds it one factor a cycle while the record
rows are read, and starts its evaluator as soon as its last fold ends. A
second copy of the core, in check mode, folds each change as soon as it is
known and checks the syndromes of the whole change set. Nothing is written
unless both checks pass. The commit reads each row of the store slot of the
job, writes it back with the changes applied and the erasure flags cleared,
and forms the syndromes of what it wrote. A nonzero read-back syndrome gives
reason integrity, and the output then shows all lanes erased.

Backward-forward interpolation
------------------------------

Each interpolator holds two polynomials Q_0 = q0_0 + y·q1_0 and Q_1 = q0_1 +
y·q1_1, with weighted degrees w_0 and w_1, where the weighted degree of q0 +
y·q1 is max(deg q0, deg q1 − 1). The leading term of Q_0 lies in q0 and that
of Q_1 in q1, and Q_1 counts as the lower of the two when w_0 = w_1. This
order is the tie rule of the interface specification. It makes the minimal
polynomial unique up to a scale factor, and the interpolators and the
from-scratch interpolation of the reference model therefore agree on it. Q_0 =
1 and Q_1 = y at the start, and w_0 + w_1 = N − 1 after N points.

A forward step at a point (a, b) forms the discrepancies d_j = Q_j(a, b),
takes as pivot the lower polynomial with a nonzero discrepancy, replaces the
other one by d_p·Q_o + d_o·Q_p and the pivot by (x − a)·Q_p.

The step from one test vector to the next replaces point (a, b) by (a, b')
with b' ≠ b. From the old pair it needs, for each j, the backward
discrepancy B_j = q1_j(a) and the derivative value D_j = q0_j'(a) + b'·q1_j'(a),
where ' is the formal derivative in x. At least one B_j is nonzero. The
backward pivot p is the lower polynomial among those with B_j ≠ 0, and o is the
other one. Then

* M = B_p·Q_o + B_o·Q_p is divisible by (x − a), and R = M / (x − a) has
  weighted degree w_o − 1,
* the forward discrepancies of the pair (R, Q_p) at (a, b') are
  d_R = B_p·D_o + B_o·D_p and d_p = B_p·(b + b') ≠ 0,
* the forward pivot is Q_p, unless d_R ≠ 0 and R is the lower of the two.

With Q_p as forward pivot, Q_o becomes d_p·R + d_R·Q_p (weighted degree
w_o − 1) and Q_p becomes (x − a)·Q_p (w_p + 1). With R as forward pivot, Q_p
becomes d_R·Q_p + d_p·R (w_p) and Q_o becomes M (w_o). Because each polynomial
keeps the component of its leading term, the indices do not swap. Each output
is a combination of Q_p, M, M / (x − a) and (x − a)·Q_p, and one pass over the
coefficient pairs forms all four. The division runs from the lowest coefficient up,
r_i = a^(−1)·(r_(i−1) + m_i), the same direction as the multiplication by
(x − a). The pass also forms the values and derivatives that the next step
needs at its point, which is known in advance because the walk is fixed.
It updates two coefficients of each of the four component polynomials a
cycle over ⌈(N + 2)/2⌉ pairs and takes ⌈(N + 2)/2⌉ + 4 cycles with its
four-stage pipeline, 29 cycles at N = 48.

Walk
~~~~

Interpolator g takes indices t from g·G to (g + 1)·G − 1. Its first vector
uses mask gray(g·G) and is interpolated forward over all N points, point by
point in index order. Each following index t flips mask bit tz(t), so the
point with rank tz(t) changes from y_hard to y_second or back. The flip
sequence is the same in all interpolators. An interpolator with g ≥ 2^η_job
stays idle.

Timing
~~~~~~

With d = ⌈(N + 2)/2⌉ + 4 and G as above, a job occupies the interpolators for
at most

   I = ⌊(N + 2)²/4⌋ + 4·N + 31 + (G − 1)·max(d, ⌈n/18⌉)

cycles, 4,531 at (458, 410) with ρ = 0, η = 10 and P = 8. The first three
terms cover the start of the job and the first vector's forward iterations,
which stop at the current degree. The last root count and the decision follow
within ⌈n/18⌉ + 16 cycles, and the interpolators take the next job within 25
cycles of the last iteration, so jobs enter at most I + 25 cycles apart.
