Boracite-RS architecture
========================

Boracite-RS sits between 32 track detectors and the outer-code stage of a
tape read channel. Every codeword goes through a hard-decision decoder at line
rate with constant latency. A word that the hard decoder fails can join a
four-deep queue in front of the low-complexity Chase (LCC) soft-decision
engines, two in the default build. No word waits on an engine beyond its
deadline. A job that cannot be admitted, or that runs out of time, leaves at
once as uncorrectable with its erasure flags. You can find the ports, the code
format and the registers in the interface specification.

Block diagram
-------------

::

   s_dec (200 b) --> brc_ingest --> brc_hdd --+--> brc_obuf (store) --> m_dec (40 b)
                        ^              |      |        ^
                        |              |      |        +-----------------------------------+
                        |              |      |                               commit ports |
                        |              |      +--> brc_sel --> queue (4) --+--> engine 0 --+
                   brc_combine <-------+----------(LLRs)                   +--> engine 1 --+
                                       v
                                   brc_sched <---- start / abort / done, per engine
                                   (jobs, binding, deadlines, release)

   engine e (brc_soft_engine):  brc_reenc --> brc_interp (P) --> brc_psel --> brc_corr

   s_enc (40 b) --> brc_enc --> m_enc (40 b)

   APB --> brc_csr (profiles, counters, records, irq)

Units
-----

===============  ==============================================================
Unit             Function
===============  ==============================================================
brc_ingest       Accepts decoder beats, takes the profile snapshot and a store
                 slot, forms the symbol metrics and front-fills short codes
brc_hdd          Syndromes, errors-and-erasures Berlekamp-Massey, an 8-parallel
                 verdict pass and a 4-parallel output pass that writes each
                 symbol with its output reliability
brc_sched        Job table, soft admission, deadlines and expiry, per-stream
                 release and completion records
brc_obuf         Codeword store (symbol, erasure flag and reliability) and
                 output packing with the sideband
brc_sel          Picks the n − k least reliable positions and the η test
                 positions among them, four candidates a cycle
brc_reenc        Re-encoding by erasure decoding and the coordinate transform
brc_interp       P backward-forward interpolators, each walking a separate
                 range of test vectors
brc_psel         One 18-lane root counter per interpolator, keeping the lowest
                 passing test vector
brc_corr         Error values, erasure decoding of the unreliable positions,
                 checks, and the commit into the store with the soft
                 reliabilities
brc_soft_engine  One soft engine: a brc_reenc, a brc_interp, a brc_psel and a
                 brc_corr. The top instantiates it SOFT_ENGINES times
brc_combine      Four retained LLR slots added into a re-read of the same block
brc_enc          Systematic encoder, four symbols a cycle
brc_adapt        One erasure-threshold controller per profile, driven by the
                 hard verdicts
brc_csr          APB registers, profiles, counters, records and interrupts
===============  ==============================================================

Rates and budgets
-----------------

The figures are for (458, 410), η = 10 and P = 8 at 333 MHz. Cycle counts run
from the last input beat of the word unless noted.

============================================  ================  ==============
Item                                          Budget            Target
============================================  ================  ==============
Input word time                               115 cycles        no stall
Hard path, last input to last output beat     229 [#m]_         ≤ 256
Selection done                                245
Re-encoding                                   ≤ 1,000 (604)
Interpolation and selection                   ≤ 4,573 (4,557)
Correction and commit                         ≤ 1,135 (1,123)
Soft path, last input to last output beat     ≤ 7,064 (6,596)   ≤ 8,500
Interval between jobs of one engine           ≤ 4,556 (4,527)   ≤ 5,100
Jobs started with a saturated queue           2 per 4,556       2 per 5,100
Failure rate the two engines cover            about 1 in 22
============================================  ================  ==============

.. [#m] Measured by ``make test`` (top_hard_b2b). The builds without the soft
   path give 223. Figures in parentheses are the worst seen by ``make test``
   (reenc_basic, interp_worst, corr_worst_458, top_soft_latency and
   top_soft_interval). The others are design figures. The correction figure
   was planned at 1,200 cycles. The worst words have 17 or more corrections
   in the top positions, and a second bank of corrections then folds after
   the search. They take 1,123 cycles, within the plan, because the solve
   core of brc_corr takes V(x) from the record read and starts its evaluator
   as soon as its last fold ends.

The interpolation figure holds for any input. Each backward-forward
iteration covers the N + 2 coefficients that the partner polynomial can reach
and takes ⌈(N + 2)/2⌉ + 4 cycles (29 at N = 48), and the forward iterations of
the first vector stop at the current degree. The interpolators of an engine
are therefore busy at most 4,531 cycles a job at (458, 410), below the 5,075
cycles of Hardware Complexities of Algebraic Soft-decision Reed-Solomon
Decoders and Comparisons, Section IV.B, and take a new job at most 4,556
cycles after the last. The units and their handshakes are described in the
Soft-decision path design.

Soft engines
------------

A soft engine is one brc_reenc, one brc_interp with its P interpolators, one
brc_psel and one brc_corr, placed in brc_soft_engine. The top instantiates it
SOFT_ENGINES times (1 or 2, default 2), and the hard-only builds have none.
The second engine is an exact copy and shares none of these units. brc_sel
with its record store, the four-deep soft queue, brc_sched and the codeword
store are shared. Throughout the documents, an engine is always a whole soft
engine, and the P units inside brc_interp are its interpolators.

Each engine keeps every soft-path figure of the table above, so a job's
interpolation time, correction time and soft latency do not depend on the
number of engines. With a saturated queue each engine starts a job at most
5,100 cycles after its previous one, which gives two jobs every 5,100 cycles.
The two engines therefore cover a hard-path failure rate of about one in 22 at
(458, 410), against one in 44 for one engine.

A job is bound to one engine when it is admitted and never moves. brc_sched
estimates the job's finish on each engine from the jobs already bound to that
engine and picks the earlier one. Binding later, to whichever re-encoder or
interpolators free first, would ignore the jobs that wait for that engine's
corrector, and a job sent to an engine whose corrector is two jobs deep can
finish well after its estimate and expire. The price is that a
job stays where it is when the other engine frees early. The rules are given
in the interface specification, under Admission test.

=======================================  ==========  ===========
Item                                     One engine  Two engines
=======================================  ==========  ===========
Job-table and record-store entries       8           12
Record-store read ports                  2           4
Codeword-store commit ports              1           2
Pending soft jobs, at most               7           10
=======================================  ==========  ===========

An entry is needed for each of the four waiting jobs and, in each engine, for
two jobs in INTERP, one in CORR or COMMIT and one that has ended and waits to
be retired, which gives 4 + 4·SOFT_ENGINES. Read port 2e of the record
store serves the re-encoder of engine e and port 2e + 1 its corrector, and
every port reads without waiting. Engine e commits through port e of the
codeword store. The two commits never address the same slot, because a slot
holds one word and a word has at most one job.

Output reliability
------------------

Each symbol's output reliability is fixed when the word's outcome is known and
is written into the codeword store beside the symbol, in a 60-bit row of four
symbols, four erasure flags and four reliabilities. Pass 2 of brc_hdd writes
every row from the verdict, the margin M and the error pattern, which are all
known before its first row, and from r_i, which it recomputes from the LLRs in
its word buffer or, in the build without LLRs, keeps beside the hard decisions.
A soft commit rewrites the reliabilities of every row it writes. The output
only reads the stored value and zeroes the lanes that it marks erased or
invalid, so neither the hard-path latency nor the output rate changes. The
table that maps a word's outcome to these values travels with the word's
profile snapshot.

Threshold adaptation
--------------------

brc_adapt holds the active erase threshold of each profile. Its controllers
count the hard verdicts, which come at a fixed latency after a word's last
input beat and in input order, so a window judges exactly the words decoded
under its own threshold. Final outcomes are not used, because a soft job ends
thousands of cycles after its verdict. A controller holds its threshold for a
number of windows, probes one step and keeps it only when the failures fell
by more than a margin, which stops it from walking onto a cliff of the failure
curve. brc_csr copies a profile's programmed threshold over the adapted one
only when firmware wrote that profile's threshold or adaptation fields, so
adding a profile leaves the others' search alone.

Builds
------

==========================  =========  ============  ============
Build                       SOFT_EN    COMBINE_EN    SOFT_ENGINES
==========================  =========  ============  ============
Full (default)              1          1             2
One soft engine             1          1             1
Hard-only                   0          1             none
Hard-only, no combining     0          0             none
==========================  =========  ============  ============

P can be 1, 2, 4 or 8, and OBUF_SLOTS sets the number of words in flight (64
by default). Lint, elaboration and the tests cover all four builds. The layout
run uses the full build with P = 2 and OBUF_SLOTS = 8, which keeps both
engines.
