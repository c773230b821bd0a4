Boracite-RS interface specification
===================================

Boracite-RS decodes and encodes shortened Reed-Solomon codes over GF(2^10)
with up to 512 symbols and up to 48 parity symbols. Each codeword you send to
the decoder input passes a hard-decision decoder with constant latency. A word
that the hard decoder cannot correct may be decoded again by one of the
block's low-complexity Chase (LCC) soft-decision engines, within a deadline
that you set per profile.
Each word leaves the decoder output exactly once, in the order of its stream,
either corrected or marked uncorrectable with erasure flags. A separate
encoder input produces systematic codewords of the same codes.

The block has one clock (333 MHz) and one active-low asynchronous reset. Times
below are in cycles of that clock unless a unit is given.

Parameters
----------

================  =======  =============================================
Parameter         Default  Meaning
================  =======  =============================================
``P``             8        Interpolators in each soft engine: 1, 2, 4 or 8
``SOFT_ENGINES``  2        Soft engines: 1 or 2. Unused without ``SOFT_EN``
``OBUF_SLOTS``    64       Codeword store slots (words in flight), up to 64
``SOFT_EN``       1        Build the soft-decision path
``COMBINE_EN``    1        Build LLR retention and combining
================  =======  =============================================

Four builds are supported: full (``SOFT_EN`` = 1, ``COMBINE_EN`` = 1,
``SOFT_ENGINES`` = 2), one engine (1, 1, 1), hard-only (0, 1) and hard-only
without combining (0, 0). The hard-only builds have no soft engine.

Ports
-----

Widths come from ``brc_pkg``. All inputs are sampled and all outputs change
on the rising edge of ``clk_i``.

=====================  ===  =====  ====================================================
Port                   Dir  Width  Description
=====================  ===  =====  ====================================================
``clk_i``              in   1      Clock
``rst_ni``             in   1      Asynchronous reset, active low
``s_dec_tvalid_i``     in   1      Decoder input, AXI4-Stream
``s_dec_tready_o``     out  1
``s_dec_tdata_i``      in   200    Four symbols of ten 5-bit LLRs
``s_dec_tuser_i``      in   23     ``brc_dec_tuser_t``, sampled on the first beat
``s_dec_tlast_i``      in   1      Last beat of a word
``m_dec_tvalid_o``     out  1      Decoder output, AXI4-Stream
``m_dec_tready_i``     in   1
``m_dec_tdata_o``      out  40     Four 10-bit symbols
``m_dec_tuser_o``      out  65     ``brc_dec_out_tuser_t``
``m_dec_tlast_o``      out  1      Last beat of a word
``s_enc_tvalid_i``     in   1      Encoder input, AXI4-Stream
``s_enc_tready_o``     out  1
``s_enc_tdata_i``      in   40     Four message symbols
``s_enc_tuser_i``      in   2      Profile, sampled on the first beat
``s_enc_tlast_i``      in   1      Last beat of a message
``m_enc_tvalid_o``     out  1      Encoder output, AXI4-Stream
``m_enc_tready_i``     in   1
``m_enc_tdata_o``      out  40     Four codeword symbols
``m_enc_tuser_o``      out  4      Lane valid flags
``m_enc_tlast_o``      out  1      Last beat of a codeword
``psel_i``             in   1      APB4 completer
``penable_i``          in   1
``pwrite_i``           in   1
``paddr_i``            in   12     Byte address
``pwdata_i``           in   32
``pstrb_i``            in   4
``pprot_i``            in   3      Ignored
``prdata_o``           out  32
``pready_o``           out  1
``pslverr_o``          out  1
``irq_o``              out  1      Level interrupt, active high
=====================  ===  =====  ====================================================

The streams follow AXI4-Stream. A beat is transferred in a cycle in which
tvalid and tready are both high, and a source that raises tvalid holds tvalid,
tdata, tuser and tlast until the beat is transferred.

Port timing
~~~~~~~~~~~

Every port except ``clk_i`` and ``rst_ni`` is timed from the rising edge of
``clk_i`` as it arrives at the block's registers, after the block's own clock
tree. The block leaves the budgets below to the logic outside. An input may
change from the minimum input delay after that edge and must be stable from
the maximum input delay after it. An output is stable from the maximum output
delay before the next edge until the minimum output delay after it. The clock
has 50 ps of uncertainty on top of these figures. ``rst_ni`` is asserted
asynchronously and its release is synchronized inside the block, so it has no
budget.

=======  ==============  ==============
Ports    Max delay (ps)  Min delay (ps)
=======  ==============  ==============
Inputs   600             50
Outputs  600             0
=======  ==============  ==============

The budgets hold at the top level only if the registers that drive and sample
the ports see the clock at the same time as the block's registers. Because the
block's tree delay differs between corners, you must balance your clock tree
to it at each corner, or take the difference out of the budgets. The delays
are measured from the clock pin of the reset synchronizer's output flop
(``u_rst_sync``). The table gives the clock arrival there and the earliest and
latest arrival over all registers and macros, in the reduced build that
``make pnr`` lays out.

===================  ==============  =============  ===========
Corner               Reference (ps)  Earliest (ps)  Latest (ps)
===================  ==============  =============  ===========
Slow (SS RVT cells)  569.1           520.8          595.5
Fast (FF RVT cells)  325.1           299.5          350.6
===================  ==============  =============  ===========

Code format
-----------

Field and code
~~~~~~~~~~~~~~

=====================  ==========================================================
Item                   Value
=====================  ==========================================================
Field                  GF(2^10), primitive polynomial x^10 + x^3 + 1, α a root
Symbol bits            Bit b of a symbol is the coefficient of α^b
Generator              g(x) = (x − α^1)(x − α^2) … (x − α^(n−k)), first root α^1
Parent code            Cyclic RS code of length 1023
Shortening             The 1023 − n highest positions are zero and never sent
Positions              c(x) = Σ c_i·x^i, 0 ≤ i < n
Message                Positions n − 1 down to n − k
Parity                 Positions n − k − 1 down to 0
Encoding               Systematic: c(x) = m(x)·x^(n−k) + (m(x)·x^(n−k) mod g(x))
Profile limits         n ≤ 512, 2 ≤ n − k ≤ 48, k ≥ n − k, 1 ≤ η ≤ 10, η ≤ n − k
=====================  ==========================================================

Here m(x) = Σ c_(n−k+j)·x^j holds the k message symbols.

Wire order and front fill
~~~~~~~~~~~~~~~~~~~~~~~~~

Symbols are sent highest position first, with c_(n−1) in lane 0 of the first
beat, c_(n−2) in lane 1, and so on, four symbols a beat. Lane l of a beat is
``tdata[10·l+9 : 10·l]`` on the 40-bit buses. Every beat but the last carries
four symbols. The last beat carries n mod 4 symbols in lanes 0 upward (four if
n mod 4 is zero), and its remaining lanes are ignored on input and zero on
output.

Inside the block a word is front-filled with (4 − n mod 4) mod 4 zero symbols at
virtual positions n, n + 1, and so on, so that every unit sees whole beats and
position 0 is lane 3 of the last beat. Fill symbols are hard zero, fully
reliable and not erased. They do not appear at a port, and a root of a locator
at a fill position is a decoding failure.

LLRs
~~~~

Each decoder input symbol is ten 5-bit two's-complement LLRs. A positive LLR
favours bit value 0. LLR field f = 10·l + b holds bit b of lane l and sits at
``s_dec_tdata_i[5·f+4 : 5·f]``. The magnitude of an LLR is its absolute value,
with −16 taken as 15, so magnitudes run from 0 to 15.

Evaluation view
~~~~~~~~~~~~~~~

Position i is the evaluation point α^i. The parent code is
{(f(α^i)) : deg f < 1023 − (n − k)}, and the shortened code is a generalized RS
code whose column multipliers Z(α^i) come from Z(x) = Π_(j=n…1022) (x − α^j).
The column multipliers cancel in every formula of the soft path, because
Z(α^i)·W'(α^i) = α^(−i) with W(x) = Π_(j<n) (x − α^j). The soft path therefore
does not form a product over the reliable positions.

Symbol metrics and erasures
---------------------------

The block computes the following for each received symbol. Let L_b be the LLR
of bit b and m_b its magnitude.

==========================  ========================================================
Metric                      Definition
==========================  ========================================================
Hard decision h             Bit b of h is 1 when L_b < 0
Reliability                 min over b of m_b (0 to 15)
Least reliable bit w        Lowest b with m_b equal to the reliability
Second-likeliest symbol     h with bit w inverted
Erasure flag                Two or more bits have m_b < the profile's erase threshold
==========================  ========================================================

A threshold of 0 disables erasures. The same flags are used by the hard
decoder and by the soft path. The count of erasure flags in a word is written ρ.

Decoder input
-------------

A word is a run of beats ending with tlast. ``s_dec_tuser_i`` is sampled on a
word's first beat and ignored on its other beats. Its fields are those of
``brc_dec_tuser_t``:

======  =======  ========================================================
Bits    Field    Meaning
======  =======  ========================================================
4:0     stream   Stream ID, 0 to 31
6:5     profile  Profile, 0 to 3
22:7    tag      Job tag, returned on the output and in records
======  =======  ========================================================

A word uses the active profile of the cycle in which its first beat is
accepted at the port (its snapshot). It keeps that snapshot through all units.
An APPLY that takes effect in that cycle or later does not change it, even
while the beat still waits inside the block for a store slot or for the hard
decoder.

``s_dec_tready_o`` can be low between words and inside a word. The stall that
spaces a word can come before its first beat or after some of its beats. It is
low while
the block waits for a free store slot, while it spaces a word behind a longer
one so that the stages of the hard decoder do not overlap, and while the output is
stalled and the store is full. With ``m_dec_tready_i`` held high and enough
free store slots, back-to-back (458, 410) words are accepted with no stall.

A word whose tlast comes before its n-th symbol is completed with zero symbols
whose erasure flags are set. Every beat of such a word counts as four symbols.
A word that reaches n symbols without tlast ends there, and its further beats up
to and including tlast are dropped. Both words are uncorrectable with reason
length.

Decoder output
--------------

Content
~~~~~~~

By default a word leaves as its k message symbols c_(n−1) … c_(n−k), in
⌈k/4⌉ beats, in the wire order above. The last beat has k mod 4 valid lanes
(four if zero). When the word's profile sets OUT_PARITY, all n symbols leave in
⌈n/4⌉ beats, with n mod 4 valid lanes in the last beat. Invalid lanes carry
zero data and a zero erasure flag. ``m_dec_tlast_o`` is high on the last beat.

For a corrected word the symbols are the decoded codeword. For a clean word they
equal the hard decisions. For an uncorrectable word they are the hard decisions
of the received word, except with reason integrity, where they are the word as
the commit wrote it. Missing symbols of a short word are zero, and in a short
combined word they are the hard decisions of the retained LLRs.

Output tuser
~~~~~~~~~~~~

``m_dec_tuser_o`` is ``brc_dec_out_tuser_t``. The per-word fields are valid
on every beat of a word and constant over its beats.

=======  ==============  ====================================================
Bits     Field           Meaning
=======  ==============  ====================================================
3:0      lane_erased     Erasure flag of lane 0 to 3, this beat
7:4      lane_valid      Lane 0 to 3 holds a symbol, this beat
12:8     stream          Input stream
28:13    tag             Input tag
30:29    outcome         ``brc_outcome_e``
33:31    reason          ``brc_reason_e``, zero unless uncorrectable
34       path.soft_dec   The word was admitted to the soft path
35       path.combined   The word's LLRs were combined with a retained slot
42:36    err_count       Symbols changed, zero unless corrected
48:43    margin          M of a word that passed the hard verdict, otherwise
                         zero (see `Output reliability`_)
64:49    lane_rel        Reliability of lane l in bits 49+4l+3 : 49+4l, this
                         beat
=======  ==============  ====================================================

The erasure flags on the output depend on the outcome:

================================================  =====================================
Outcome                                           lane_erased
================================================  =====================================
Clean or corrected                                All zero
Uncorrectable, reason profile or integrity        All set
Uncorrectable, reason length                      Received flags, and set for missing symbols
Uncorrectable, other reasons                      Received flags
================================================  =====================================

Output reliability
~~~~~~~~~~~~~~~~~~

Every output symbol carries a 4-bit reliability in ``lane_rel`` so that the
outer code can rank the symbols of a word, for example to choose erasures. A
larger value means a more trustworthy symbol. The value depends on the
symbol's channel reliability r_i, on whether the decoder changed the symbol and
on how the word was decoded, through a table of the word's profile.

r_i is the symbol's reliability as defined under `Symbol metrics and erasures`_, taken
after combining in a combined word. A symbol is changed when its output value
differs from its hard decision. An erased symbol whose decoded value equals its
hard decision is unchanged, as for ``err_count``.

For a word that passes the hard verdict, e is the number of corrected
positions outside the erasures (deg Λ − ρ), and

* M = (n − k − ρ) − 2e, the margin that errors-and-erasures decoding left
  unused, from 0 to 48,
* c = min(⌊M/2⌋, 3), the further symbol errors that the word could have
  absorbed, capped at three.

A word that passes the hard verdict with ρ = n − k and e = 0 is unchecked,
because every received word decodes in that case. Its outcome stays clean or
corrected, but its lanes take the uncorrectable rule.

================================================  ===========  ===================
Word                                              Symbol       lane_rel
================================================  ===========  ===================
Clean or corrected on the hard path, not          Unchanged    REL_KEEP[c]
unchecked
Clean or corrected on the hard path, not          Changed      REL_FIX[c]
unchecked
Corrected on the soft path                        Unchanged    REL_SOFT_KEEP
Corrected on the soft path                        Changed      REL_SOFT_FIX
Uncorrectable with any reason, or unchecked       Any          min(r_i, UNC_CAP)
Any                                               Lane erased  0
                                                  on the
                                                  output, or
                                                  not valid
================================================  ===========  ===================

The last row takes precedence over the others. A word with reason soft failed,
expired or not admitted therefore shows min(r_i, UNC_CAP) on each lane whose
received erasure flag is clear, and a word with reason profile or integrity
shows 0 on every lane.

The ``margin`` field of the sideband and of the completion record is M for a
word that passed the hard verdict, including an unchecked word (M = 0), and
zero for every other word. A soft result always lies at the full radius of its
chosen test vector, so its margin carries no information and its lanes use
the soft entries of the table instead.

The table is part of the profile (REL_KEEP, REL_FIX, REL_SOFT_KEEP,
REL_SOFT_FIX and UNC_CAP, see `Register map`_). A word uses the table of its
snapshot, also when the profile is rewritten and applied while the word is in
the block. The reset table ranks every symbol of a decoded word above every
symbol of an uncorrectable one.

Outcomes, reasons and paths
---------------------------

=================  =====  ==========================================================
Outcome            Value  Meaning
=================  =====  ==========================================================
CLEAN              0      Decoded, and no symbol differs from the hard decisions
CORRECTED          1      Decoded, and at least one symbol was changed
UNCORRECTABLE      2      Not decoded, and the reason field says why
=================  =====  ==========================================================

A clean outcome arises only on the hard path. A word that reaches the soft path
has failed the hard verdict, and a result equal to its hard decisions would have
passed it. An erased symbol whose decoded value equals its hard decision counts
as unchanged. ``err_count`` is the number of positions whose output symbol
differs from the hard decision, at most n − k + ⌊(n − k − ρ)/2⌋.

================  =====  ===============================================  ========
Reason            Value  Cause                                            Path
================  =====  ===============================================  ========
NONE              0      Clean or corrected                               any
LENGTH            1      tlast before or after n symbols                  hard
PROFILE           2      The snapshot has ENABLE clear                    hard
ERASURES          3      ρ > n − k                                        hard
NOT_ADMITTED      4      Hard verdict failed, word not admitted           hard
SOFT_FAILED       5      No test vector passed, or the result failed      soft
                         its checks before commit
INTEGRITY         6      Read-back syndromes nonzero during the commit    soft
EXPIRED           7      The soft job expired before it finished          soft
================  =====  ===============================================  ========

Errors and limits
~~~~~~~~~~~~~~~~~

=================================================  ======================================================
Case                                               Result
=================================================  ======================================================
tlast before n symbols                             Missing symbols erased, and zero or, in a combined
                                                   word, the retained LLRs, reason length, counter
                                                   and interrupt
No tlast after n symbols                           Word ends at n symbols, beats up to tlast dropped,
                                                   reason length, counter and interrupt
Profile not enabled                                Not decoded, reason profile, every symbol erased
ρ > n − k                                          Verdict fails at once, no admission, reason erasures
Soft queue full, soft disabled or no soft build    Reason not admitted
No test vector passes, or a check fails            Reason soft failed, nothing written
Read-back syndromes nonzero during the commit      Reason integrity, every symbol erased, interrupt
Deadline, budget or slot-reserve pressure          Reason expired, interrupt
Armed slot meets a word of another length          No combine, counter and interrupt
Record FIFO full                                   Record dropped and counted, interrupt
``m_dec_tready_i`` low                             Data is kept. The store fills and then the input
                                                   stalls. Deadlines hold only with tready high
APB access to an unmapped address                  ``pslverr_o`` high, read data 0
=================================================  ======================================================

A word is not admitted when its profile has SOFT_EN clear, when the build has no
soft path, when ρ > n − k − 2, when four jobs are already waiting (whatever
their engines), or when the admission test under `Deadlines and expiry`_
fails. A word with reason length
or profile is not decoded at all, and its output symbols are the hard decisions.
A word of a disabled profile has reason profile, also when its length is wrong.

Hard path
---------

The hard decoder computes the n − k syndromes S_j = r(α^j), j = 1 … n − k,
runs errors-and-erasures decoding with the erasure flags, and finds the roots,
the error values and the syndromes of its error pattern before it writes any
symbol. The verdict passes when all of the following hold:

* ρ ≤ n − k,
* the number of roots of the locator Λ among positions 0 … n − 1 equals deg Λ,
  and no root lies at a fill position,
* the syndromes of the error pattern equal the word's syndromes,
* 2·(deg Λ − ρ) + ρ ≤ n − k.

The last rule keeps the decoder inside its radius. Without it, 47 erasures and
one error in a code with n − k = 48 can produce a locator of degree 48 whose 48
roots and values match the syndromes, and a wrong word would be marked
corrected. A passing word leaves as clean or corrected. A failing word leaves
with its received symbols unless the soft path corrects it.

For a given profile and words of 17 symbols or more the hard-path latency, from
the cycle of a word's last input beat to the cycle of its last output beat, is
constant whatever the number of errors. A word of 16 symbols or fewer can be
accepted whole while it waits for the hard decoder, and its latency grows by
that wait. The latency holds with ``m_dec_tready_i`` high and no released words of any
stream waiting for the output ahead of the word, which is the case for
back-to-back hard-path traffic. At (458, 410) it is at most 256 cycles, in both
output modes. Note that a word leaving the soft path, corrected or expired, is
such a released word, and so is each word that waits behind it.

Hard decoder timing
~~~~~~~~~~~~~~~~~~~

The hard decoder's stages run at fixed offsets from the cycle in which a word's
last row enters it (its eop row, a few cycles after the port accepts the
word's last beat). With P = n − k, R = ⌈n/4⌉ and
C = ⌈R/2⌉:

==========================  ===================================================
Stage                       Timing from the eop row
==========================  ===================================================
Syndromes                   Complete at +1
Berlekamp-Massey            Loads at +1 and holds the stage for P cycles
Chien search and Forney     Loads at +P+1, holds the stage for max(C, 4) cycles
Verdict                     +L, with L = P + C + 6
Pass 2                      Writes store row r at +L+1+r, the last at +L+R
==========================  ===================================================

A word's first beat waits inside the block only where one of its stages, its rows
in the 512-row word buffer or its pass 2 would overlap those of the word before
it. Back-to-back words of one code therefore end every max(⌈n/4⌉, n − k, 4)
cycles and flow without a stall when ⌈n/4⌉ ≥ n − k and n > 12. A shorter
code that follows a longer one waits until its pass 2 can start after the
longer word's pass 2 ends.

Soft path
---------

Admission
~~~~~~~~~

A word that fails the hard verdict is admitted to the soft queue when it meets
none of the conditions listed under reason NOT_ADMITTED, and it is then bound
to one soft engine as described under `Admission test`_. The unreliable set R̄
and the test vectors of a job are defined below, and the reference model must
follow their order exactly.

Unreliable set and ranks
~~~~~~~~~~~~~~~~~~~~~~~~

The n real positions (fill excluded) are sorted by the key (erased first, then
reliability ascending, then position ascending). R̄ is the first n − k
positions in this order and R the other k. The non-erased positions of R̄, in the
same order, have ranks 0, 1, 2, and so on, rank 0 being the least reliable.

The job's test-vector exponent is η_job = min(η, n − k − ρ), where η is the
profile's value. Test vector index t runs from 0 to 2^η_job − 1 and uses mask
gray(t) = t XOR (t >> 1). Mask bit j set means that the symbol at rank j is
replaced by its second-likeliest symbol. All other positions keep their hard
decisions, and erased positions take no part in interpolation. Index 0 is the
hard-decision vector.

Interpolator g of the P in the job's engine takes the contiguous index range
[g·G, (g + 1)·G) with G = 2^η_job / P, or the single index g when 2^η_job < P
(interpolators with g ≥ 2^η_job stay idle). Each interpolator interpolates its
first index from scratch and then moves to the next index of its range with
one backward-forward iteration, which changes one point (mask bit tz(t), the
trailing zero count of t). The chosen vector is the lowest index that passes,
over all interpolators. It depends neither on P nor on the engine, and the
model may test indices one by one in ascending order.

Re-encoding and interpolation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let y be the hard-decision word and φ the codeword that equals y on R, found by
erasure decoding with R̄ erased. Let r' = v − φ for test vector v, which is
zero on R. With V(x) = Π_(l∈R̄) (x − α^l), the interpolation point of a
non-erased position i ∈ R̄ is

   (α^i, r'_i · α^i · V'(α^i)).

Interpolation finds Q(x, y) = q0(x) + y·q1(x) of minimal (1, −1) weighted degree
through the n − k − ρ points, starting from Q^(0) = 1 and Q^(1) = y (Kötter's
algorithm, as in Hardware Complexities of Algebraic Soft-decision Reed-Solomon
Decoders and Comparisons, Sections II and IV.B). q1 is the error locator over R.

Each step updates the polynomial of lower weighted degree among those with a
nonzero discrepancy, and Q^(1) wins a tie, both as the pivot and as the final
result. This tie rule matters. With Q^(0) winning, an odd number of points
often leaves q1 constant, and a vector that cannot decode then passes selection
and the job fails its final checks. The reference model and the interpolators must use
the same rule, because it decides which test vector is chosen.

Acceptance
~~~~~~~~~~

A test vector passes polynomial selection when deg q1 ≤ ⌊(n − k − ρ)/2⌋ and the
number of roots of q1 among α^0 … α^(n−1) equals deg q1. For the chosen vector
the error value at each root α^j with j ∈ R is

   e_j = α^(−j) · q0(α^j) / (q1'(α^j) · V(α^j)),

and the positions of R̄ are then found by erasure decoding from the corrected
R. The result is accepted only if it differs from the chosen test vector in at
most ⌊(n − k − ρ)/2⌋ non-erased positions and all its syndromes are zero. Both
checks are made before the store is written. An accepted result is written in
one commit pass that also recomputes the syndromes of what it wrote. A nonzero
read-back syndrome gives reason integrity.

Soft latency
~~~~~~~~~~~~

With N = n − k − ρ, G as above and the engine that the job is bound to idle
when the word's hard verdict is known, the soft path takes at most T_soft
cycles from the last input beat to the last output beat, with
``m_dec_tready_i`` high and no other released words ahead. T_soft is a bound
per job and does not depend on the number of engines. Let d = ⌈(N + 2)/2⌉ + 4
be the length of one backward-forward iteration.

========  ==================================================================  ==========
Term      Bound                                                               (458, 410)
========  ==================================================================  ==========
T_sel     (n − k) + ⌈n/8⌉ + ⌈n/4⌉ + 24                                        245
T_reenc   1,000                                                               1,000
F         ⌊(N + 2)²/4⌋ + 4·N + 31                                             848
I         F + (G − 1)·max(d, ⌈n/18⌉)                                          4,531
T_int     I + ⌈n/18⌉ + 16                                                     4,573
T_corr    Corrector bound, below (includes the commit)                        1,135
T_out     ⌈k/4⌉ + 8, or ⌈n/4⌉ + 8 with OUT_PARITY                             111
T_soft    T_sel + T_reenc + T_int + T_corr + T_out                            7,064
========  ==================================================================  ==========

The (458, 410) column uses ρ = 0, η = 10 and P = 8. The worst case is ρ = 0.
F covers the start of the job and the N forward iterations of the first
vector, iteration t taking ⌈(t + 1)/2⌉ + 4 cycles because it stops at the
current degree. I adds G − 1 backward-forward iterations, each at d cycles or
at the root counter's pace of ⌈n/18⌉ cycles, whichever is slower. It holds for
every input, because a backward-forward iteration always covers the N + 2
coefficients that the two polynomials can reach. N·d + (G − 1)·max(d, ⌈n/18⌉),
the bound of Hardware Complexities of Algebraic Soft-decision Reed-Solomon
Decoders and Comparisons, Section IV.B for iterations of fixed length, is 5,075
at (458, 410) and is never exceeded either. T_int adds the last root count and
the decision. brc_interp takes the next job at most 25 cycles after its last
iteration, while the last root count is still running, so jobs enter at most
I + 25 cycles apart: 4,556 at (458, 410). A job that waits behind others of its
engine also waits for each of them to leave the interpolators.

T_corr counts from the cycle in which brc_corr accepts the job to the cycle
after the end of its commit, with the commit granted in the cycle after the
result. It follows the corrector's schedule. The record rows are read and V(x)
is built, the serial Chien search visits the n positions, and the solve core
folds the corrections into the syndromes, takes V(x) as its locator, finds the
evaluator and gives the values of R̄ in Forney rounds of 16 lanes. The check
core then folds the last bank of solved values, and the commit pass writes the
⌈n/4⌉ rows. With m = n − k, G = ⌈m/16⌉, q = ⌊m/16⌋ and r = m − 16q, the bound
is

   T_corr = max(n + m + 10, G·m + 18) + B·m + V + F + m + 6 + ⌈n/4⌉ + 16.

=====================  ====================================================  =========================
Term                   Value                                                 Step
=====================  ====================================================  =========================
max                    n + m + 10, or G·m + 18 when that is larger           Record rows and search, or
                                                                             the folds of the G groups
                                                                             of loaded rows
B·m                    B = 2 when m − ρ ≥ 34, otherwise 1                    Folds of the correction
                                                                             banks
V                      m + 1 + 17(G − 1) + 8(G − 1)(G − 2)                   Evaluator
F                      G·(m + ⌊(m − 1)/2⌋ + 3) + ((m − 1) mod 16) + 2        Forney rounds
m + 6                                                                        Last check fold and result
⌈n/4⌉ + 16                                                                   Grant and commit
=====================  ====================================================  =========================

The search ends n + m + 7 cycles after the start, and a correction that it
finds at position n − 1 reaches the solve core's last bank three cycles later.
The loaded rows fold in groups of 16, m cycles a group, from cycle 18, which is
later than the search only when G = 3 and n < 2m + 8. A job has at most
⌊(m − ρ)/2⌋ corrections in R, and the solve core folds them in banks of 16,
m cycles a bank. A bank folds as soon as it fills, but with 17 or more
corrections the first bank can fill at the end of the search, so two banks
remain. V(x) is built one factor a cycle while the record rows are read, long
before the folds end, so the solve core starts on the evaluator as soon as its
last fold ends. The evaluator takes one chunk of Ω(x) at a time, and each
Forney round takes m + ⌊(m − 1)/2⌋ + 3 cycles, after which the lanes finish
one a cycle. The check core folds its earlier banks while the solve core runs,
because a fold takes m cycles and a Forney round longer, so only its last bank
remains. The commit pass takes ⌈n/4⌉ + 6 cycles with its grant, and the bound
keeps the ⌈n/4⌉ + 16 that EXPIRE_GUARD covers. No term depends on the data
beyond the count of corrections, so the bound holds for every input. brc_corr
checks it on every job.

==========  ======  ===  ===  ===  =====  ======  ======
Code        max     B·m  V    F    m + 6  Commit  T_corr
==========  ======  ===  ===  ===  =====  ======  ======
(458, 410)  516     96   99   239  54     131     1,135
(512, 504)  530     8    9    23   14     144     728
(255, 223)  297     32   50   117  38     80      614
(204, 172)  246     32   50   117  38     67      550
==========  ======  ===  ===  ===  =====  ======  ======

The table uses ρ = 0, which is the worst case.

Admission and expiry charge each job the larger of its SOFT_BUDGET and its own
bound D + C (see `Admission test`_), 6,256 at (458, 410). D charges the
first vector's forward pass the larger of F and N·max(d, ⌈n/18⌉), the cost of
N later iterations, so D covers T_int and D + C is larger than T_int + T_corr
for every code. At (458, 410) the second term is the larger, and for short
codes with N ≤ 10 it is F.
SOFT_BUDGET only adds margin. A value at or below D + C charges each job
exactly its own bound, and a larger value keeps that much time for every job
of the profile.

Deadlines and expiry
--------------------

Deadline
~~~~~~~~

A word's deadline timestamp D is the cycle in which the decoder input accepts
the word's last beat, plus the word's window. The last beat is the tlast
beat, or the beat holding the n-th symbol when tlast comes later. Timestamps
use the 24-bit TIME counter and are compared modulo 2^24. The block guarantees
that the word's last output beat leaves no later than D when
``m_dec_tready_i`` is held high, provided that

* the DEADLINE of every enabled profile is at least the hard-path latency plus
  its EXPIRE_GUARD, and
* streams are mixed as described under `Store and slot reserve`_.

This holds for any mix of DEADLINE values and across an APPLY, for the reasons
given under `Expiry`_.

The window of a word of an enabled profile is the profile's DEADLINE. The
window of a word whose profile is not enabled is the larger of its DEADLINE and
DL_min, the smallest DEADLINE of the enabled profiles of the active set (the
largest DEADLINE of the four profiles when none is enabled). The window is part
of the profile snapshot of the word's first beat, so an APPLY after that beat
does not change it. ACT_DEADLINE reads the programmed DEADLINE in either case.

Stream urgency
~~~~~~~~~~~~~~

Let out(w) be the number of output beats of word w (⌈k/4⌉ or ⌈n/4⌉). For each
stream s the scheduler keeps A_s, the sum of out(w) over the words that joined
the stream since it was last empty, and L_s, the sum of out(w) over the words
of that run that have left. Each word keeps its key

   K_w = D_w − A_s, with A_s taken when w joins, including out(w),

and the stream's urgency and guarded urgency are

   U_s = L_s + min over the words w still in the stream of K_w,
   Ug_s = L_s + min over the words w still in the stream of (K_w − EXPIRE_GUARD_w).

A word joins its stream a few cycles after its last input beat is accepted,
once the input unit has passed on its last row. Both minima are recomputed
within a few cycles when a word leaves, and A_s and L_s are reset when the
stream holds no word, so a stream that never empties keeps its slack. U_s lets
a word with a short deadline queued behind words with longer deadlines pull its
stream forward.

L_s + K_w is the latest cycle in which the stream's words up to w can start on
the output and still end w by D_w, and U_s is therefore the latest start of the
stream. For a single word, D_w − out(w) is its own latest start.

Backlog ahead of a stream
~~~~~~~~~~~~~~~~~~~~~~~~~

The output serves stream t before stream s when U_t < U_s, or U_t = U_s and
t < s (see `Release and ordering`_). For a stream s, X_s is the number of output
beats still to leave in all streams served before s. The beats of a stream are
those of its words that have joined it and whose release has not started.
X_s counts every such stream, whatever holds its words: a pending soft job, a
released backlog or normal traffic. It therefore also counts words that would
leave before s in any case and words that wait behind a pending job of their
own stream, which only makes admission and expiry earlier.

brc_sched forms X_s for the stream of every pending soft job and of each
admission candidate, from the output order and the beats of every stream. The
expiry and admission rules below take X_s off Ug_s, and they read it a fixed
number of cycles late, as stated with each rule.

A second sum bounds the work that a shorter deadline can meet. Y is the number
of output beats still to leave in every stream, the sum over all 32 streams of
the beats that X_s counts per stream. The total backlog test compares Y with a
limit formed from the active profiles:

==========  =================================================================
Term        Value
==========  =================================================================
DL_min      Smallest DEADLINE of the enabled profiles, or the largest
            DEADLINE of the four when none is enabled
out_max     Largest out(w) of the four profiles, enabled or not, because
            words of a disabled profile also join streams
G_max       Largest EXPIRE_GUARD of the enabled profiles, 0 when none is
            enabled
M           Margin of 20 beats (below)
limit       DL_min − out_max − G_max − M, at least 0 and at most 16,383
==========  =================================================================

A word is long while it is in the block and its window is longer than the
present DL_min. The test is on while a long word is in the block, from the
third cycle after the input unit takes the word's store slot with its first
beat until the slot is freed after the word's last output beat, and while an
APPLY that lowers DL_min waits (see `APPLY and the total backlog`_). With one
DEADLINE for every profile no word is long and no APPLY waits, so the test is
off and the expiry and admission rules are those of release 1.3.

brc_csr forms DL_min and the limit, and brc_sched forms Y, the long flags and
the test. The scheduler's cycle counts are the following:

* A word is counted in Y from the fifth cycle after it leaves the input unit,
  and its beats leave Y in the cycle after its release starts. With the input
  pipeline not held, a word leaves the input unit three cycles after its last
  beat is accepted.
* The test reads Y two cycles after it changes, so a change of Y takes effect
  on expiry and admission four cycles later.
* A change of ``backlog_limit`` takes effect two cycles later, a change of
  DL_min two cycles later (the long flags are compared with it in every cycle,
  so a lower DL_min also marks the words already in the block), and the start
  of an APPLY wait one cycle later.
* The scheduler reports Y ≤ limit to brc_csr (``backlog_fits``) three cycles
  after a change of Y and one cycle after a change of ``backlog_limit``.

M covers these lags. At most 13 beats arrive between a word's last input beat
and the cycle after the test first counts it, the long flags and the limit
each follow a change by two cycles, and 3 beats are spare.

APPLY and the total backlog
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An APPLY whose new active set has a smaller DL_min than the present one stays
pending until Y ≤ limit', the limit formed from the DL_min, out_max and G_max
of the new set (see `Profiles and APPLY`_). While it waits, the test is on and
compares Y with limit', so pending soft jobs expire and failed words are
refused exactly while Y > limit'.

Every pending job ends within 12 cycles of the start of the wait, and from
then on the output sends without a gap while any word waits, so Y falls by
the beats sent less the output beats of the words that arrive. With
``m_dec_tready_i`` held high, the wait is therefore at most

   16 + (Y − limit') / (1 − a) cycles,

with Y taken at the start of the wait and a the output beats per cycle that
the input brings (out(w) / ⌈n/4⌉ at full input rate). In data-only output of
(458, 410) words at full input rate, a = 103/115, so Y falls by about 10% of
the output rate, and 1,000 beats above limit' take about 9,600 cycles. With
OUT_PARITY at full input rate a = 1, and the APPLY waits until the input
leaves gaps.

The builds without soft decoding hold no word behind a job, so they have no
total backlog test, and ``backlog_fits`` is always high there.

Expiry
~~~~~~

A pending soft job j of stream s (states QUEUED, REENC, READY, INTERP and
CORR), bound to engine e, expires when any of the following holds:

* TIME reaches Ug_s − 3 − X_s, so a word of the stream would otherwise miss
  its deadline, whether it is j or a final word held behind j,
* j is waiting (QUEUED, REENC or READY), the brc_interp of engine e is free,
  and TIME + S_j > Ug_s − 3 − X_s or K_e + C_j > Ug_s − 3 − X_s, so the job
  could not finish before the first rule expires it (S_j, K_e and C_j as
  defined below),
* the free store slots fall to the reserve of four and j is the oldest
  pending soft job of any engine (oldest last input beat). The rule fires
  again only after the word that it expired has left or more than four slots
  are free.
* the total backlog test is on and Y > limit (see `Backlog ahead of a
  stream`_), in which case every pending soft job of both engines expires. A
  job in the cycle after its admission expires one cycle later.

A rule fires in the cycle in which its condition holds, and TIME is that
cycle's value. brc_sched reads Ug_s two cycles late for the first rule and
three cycles late for the second, and K_e one cycle late. It reads X_s as
formed from the output order and the beats of the streams three cycles
earlier for the first rule and four cycles earlier for the second. The three cycles below Ug_s
make up for the late reading when Ug_s falls. While Ug_s and X_s hold, a job
therefore expires in the cycle in which TIME equals Ug_s − 3 − X_s. The fourth rule
reads Y, the limit, DL_min and the APPLY wait with the lags given under
`Backlog ahead of a stream`_. A result
that reaches brc_sched in that cycle is not committed, and one that arrives a
cycle earlier is.

An expired job is removed from the queue or its stage is aborted, and the word
becomes final as uncorrectable with reason expired. Let cycle t be the last
cycle in which the job is pending, the cycle in which its expiry test fires.
The end of the job, with the abort of the unit that holds it, comes no later
than cycle t + 11, and the word is final from the next cycle, so at most 12
cycles after t. With one engine these are t + 8 and nine cycles. The bound
holds at every OBUF_SLOTS. Up to ten pending jobs can expire in the same cycle
(four waiting, and in each engine two in INTERP and one in CORR), seven with
one engine. Jobs end one a cycle, the oldest first, so the tenth ends in cycle
t + 11 and the seventh of one engine in t + 8. A stage that is aborted takes
the next job at once, also in the middle of a backward-forward iteration. A
job in COMMIT is never aborted. The commit is granted only in a cycle in which
the job has not reached its expiry, and EXPIRE_GUARD includes the time of the
commit.

EXPIRE_GUARD must cover the following:

* the commit (⌈n/4⌉ + 16),
* one word of another stream on the output port (at most 136 cycles),
* the cycles from an expiry to the final word (12, or 9 with one engine),
* the eight cycles that the output adds to the beats of a released word (see
  T_out).

You should use at least ⌈n/4⌉ + 172 with two engines and ⌈n/4⌉ + 169 with one.

When the brc_interp of an engine becomes free, it takes the ready job bound to
that engine if the job can still finish (second rule above), and otherwise the
job expires.

The first rule keeps the deadline of every word of s, for the following
reasons. Take the latest case, in which the rule fires in cycle t with
TIME = Ug_s − 3 − X_s. The word of j is final by t + 12, or a result granted
before t ends its commit within ⌈n/4⌉ + 16 cycles. The output then finishes at
most the one word that it has started, which the guard covers. After that it
serves before s only streams that were ahead of s when X_s was formed, and
only their words that had joined by then, whose beats X_s counts. With
``m_dec_tready_i`` high the output sends released words back to back, so s
starts no later than the guard allows. This holds because no other word can
go before s:

* While the total backlog test is off, no word in the block has a window
  longer than DL_min, and every later word has a window of at least DL_min,
  because a word of a disabled profile takes at least DL_min and an APPLY
  that lowers DL_min turns the test on until its earlier words have left or
  become long. A word takes at least as many input cycles as output beats, so
  the latest start of a word is then never earlier than the deadline of any
  word accepted before it. The urgency of a stream is then the latest start
  of its first word, and it only grows when that word leaves, so a stream
  behind s stays behind s.
* A word that joins after X_s was formed was accepted after the first waiting
  word of s, because that word was accepted before the job of s was admitted,
  longer ago than the lag. Its latest start is therefore later than U_s. It
  cannot put its stream ahead of s, and a stream ahead of s whose earlier
  words have left falls behind s when this word becomes its first word.

The lag of X_s cannot hide a stream that moves ahead of s, because a stream
moves ahead of s only by the join of a word whose latest start is earlier
than U_s, which the windows exclude. Beats that leave during the lag only
make X_s larger.

While the test is on, a word with a shorter window can put its stream ahead
of s, and it can pull along the beats that its stream already holds, which
X_s does not count. The fourth rule covers this case. It expires the job of s
as soon as Y exceeds the limit, so in the cycle t in which the job of s ends
or expires, the beats waiting in all streams, with the words accepted but not
yet counted that M covers, are at most DL_min − out_max − G_max. Every word
accepted after t has a window of at least DL_min, so a word accepted after t
can go before a word w only if it was accepted by D_w − DL_min. The input
brings no more output beats than the cycles it takes, so these words hold at
most D_w − DL_min − t + out_max beats, out_max allowing for a word whose first
beats came before t. At most D_w − t − G_max beats can therefore go before w
from cycle t, and with ``m_dec_tready_i`` high w leaves by D_w, because
EXPIRE_GUARD covers the word in progress, the end of the job and the cycles
that the output adds. This holds for every word that waits at t, whichever
stream it belongs to. An APPLY that lowers DL_min takes effect only once
Y ≤ limit', so the same bound holds for the words that were released before
it, whose windows were set against the old DL_min.

The same reasons hold for the second rule and for the
admission test, which compare with the same limit.

Admission test
~~~~~~~~~~~~~~

A failed word j of stream s is bound to one soft engine and admitted only if
its estimated finish on that engine is not later than Ug_s − 3 − X_s, the
point at which the first expiry rule fires, so that an admitted job is not
expired before its estimate while Ug_s and X_s hold. The admission is decided
in the fifth cycle after the hard verdict. The estimate uses TIME of that
cycle, Ug_s of the cycle before it, and X_s as formed from the output order
and the beats of the streams three cycles before it.
In a cycle in which the fourth expiry rule holds, every failed word is refused
whatever its estimate.

For each engine e the estimated finish E_e is the latest of four bounds:

   E_prep = TIME + R + (n − k) + 1,024 + S_j,
   E_queue,e = max(B_e + W_e + S_j, H_e + W_e + D_j + C_j),
   E_corr,e = K_e + W_e + C_j,
   E_chain,e = H_e + W_e + Dmax_e + C_j,

with R = ⌈n/4⌉ and N, d and G as under `Soft latency`_. S_j = max(SOFT_BUDGET_j,
D_j + C_j) is the run time that the job is charged from its start in
brc_interp. brc_sched binds j to the engine with the smaller E_e, engine 0
when both are equal, and admits it when that E_e ≤ Ug_s − 3 − X_s. The job
table records the engine, and the job never moves to the other engine. With
one engine the estimate is E_0 and the rule is the single-engine rule.

B_e, W_e, Dmax_e, K_e, Cmax_e and Qmin_e describe the jobs bound to engine e as
they stood two cycles before the decision, and the hold term of H_e as they
stood three cycles before it. Because decisions are at least three cycles
apart, they include every job admitted before j, on the engine it was bound
to. The terms are the following, each for the code, ρ and η of its own job.

===========  ===================================================================
Term         Value
===========  ===================================================================
J            Interval bound max(N·s, F) + (G − 1)·s + 25 with
             s = max(d, ⌈n/18⌉) (5,100 at
             (458, 410) with η = 10, 460 at (512, 504) with η = 6, 83 at
             (512, 464) with ρ = 46)
D            Decision bound J − 9 + ⌈n/18⌉, from the start in brc_interp
C            T_corr + 4, the correction and commit and the cycles before
             brc_corr takes the next decision (1,139 at (458, 410), 732 at
             (512, 504))
S            max(SOFT_BUDGET, D + C), also kept as the job's budget for the
             expiry rule
Q            max(J, C + 4, R + (n − k) + 1,024) (5,100 and 1,160 at
             (458, 410) and (512, 504))
Cmax_e       Largest C of the jobs bound to engine e that are waiting, in
             INTERP, in CORR or in COMMIT, 0 when there are none
Qmin_e       Smallest Q* of the waiting jobs bound to engine e
Q*           Charge max(Q, Cmax_e) + max(0, R + (n − k) + 1,024 − Qmin_e),
             the second term 0 when no job of e waits, with the Cmax_e and
             Qmin_e of the engine that the job is bound to. It is fixed at
             the job's admission.
W_e          Sum of Q* over the waiting jobs (QUEUED, REENC and READY) bound
             to engine e
Dmax_e       Largest D of the waiting jobs bound to engine e, 0 when none
             waits
B_e          Latest of TIME, the start of e's job in its interpolators plus
             its Q* while they run it, and, while the oldest waiting job
             bound to e is QUEUED or REENC, the end of its selection and
             re-encoding (TIME of its decision + R + (n − k) + 1,024) and the
             last start in e's interpolators plus 1,024
H_e          Later of B_e and, while two jobs of e are in INTERP, the last
             start in e's interpolators plus the larger of 45 and the C of
             e's job in CORR or COMMIT (0 when there is none)
K_e          Corrector bound of engine e, below
===========  ===================================================================

J charges the first vector's forward pass the larger of F and N forward
iterations at s, the cost of a later iteration, so that J is at least I + 25
for every code. The 45 of H_e is ⌈N_MAX/18⌉ + 16, the last root count and the
decision of a job after the interpolators have taken the next job.

K_e is TIME while engine e holds no job in INTERP, CORR or COMMIT. When a job
starts in e's brc_interp at cycle τ, K_e becomes max(K_e, τ + D) + C of that
job. When a job enters e's brc_corr at cycle τ, at least five cycles after the
last start in e's brc_interp, K_e is lowered to τ + C of that job if no other
job of e is in INTERP, and otherwise to max(τ_b + D_b + C_b, τ + C + C_b),
where b is the job behind it on e, started at τ_b. K_e never rises at a
corrector start.

E_e bounds the finish on engine e because every job stays on the engine that
its estimate assumed. B_e, W_e, Dmax_e, H_e, K_e, Cmax_e and Qmin_e count only
the jobs bound to e, jobs admitted later and bound to e start after j, and
jobs of the other engine never use e's units. The single-engine argument below
therefore holds for each engine on its own. The price of binding at admission
is that a job does not move to the other engine when that engine frees early.

On one engine, jobs pass brc_interp, brc_psel and brc_corr in admission order,
and the starts, corrector entries and commits follow a max-plus recursion. Let
w_1 … w_m be the waiting jobs in admission order, and s_i and p_i the start in
brc_interp and the end of preparation of w_i. A job starts once the
interpolators have left the job ahead (at most J after its start), its points
are loaded, and at most one other job of e is in INTERP, because brc_psel
decides the oldest job first and holds two decisions. Its re-encoding starts once the job ahead has left READY, at that
job's start, and its record is written, so p_i ≤ max(P_i, s_(i−1) + 1,024),
with P_i the end of its preparation from its decision. A job enters brc_corr
at the later of its decision and the end of the commit ahead plus 4, and it
finishes by that entry plus C − 4.

The job two places ahead of w_i entered brc_corr by s_(i−1), because w_(i−1)
started while at most one other job was in INTERP, so brc_corr is free for the
next decision by s_(i−1) plus the C of that job. The decision of the job just
ahead of w_i comes at most 45 cycles after s_(i−1). For 2 ≤ i ≤ m, w_(i−1)
still waited when j was decided, so s_(i−1) is later than the decision of w_i
and P_i ≤ s_(i−1) + Q*_(i−1) + g_i, where g_i is the second term of Q*_i and
Q*_(i−1) is at least the Qmin_e of the admission of w_i. Q*_(i−1) also covers
J_(i−1), 1,024 and, through Cmax_e, the C of the job two places ahead, which
was admitted earlier. Hence

   s_i ≤ s_(i−1) + Q*_(i−1) + g_i,

and for j the same holds with P_j ≤ E_prep − S_j. The oldest waiting job
starts by H_e, because its points are loaded by B_e and, while two jobs of e
are in INTERP, the older one enters brc_corr by the hold term. Unrolled, j
starts no later than max(H_e + W_e, E_prep − S_j). It reaches brc_corr no
later than the latest of its own decision, K_e + W_e, and the decision of each
waiting job i plus the C of every job from i to the one ahead of j. Because
C_i + g_i ≤ Q*_i, each of these terms is at most H_e + W_e + D_i, so j
finishes by E_e. E_queue,e also keeps B_e + W_e + S_j, so that SOFT_BUDGET
keeps its margin. With SOFT_BUDGET_j alone in place of S_j, a SOFT_BUDGET
below D_j + C_j would give an estimate earlier than the finish, so a job could
be admitted and then expire. When brc_interp is the slower stage, as at
(458, 410), the charges are the job intervals and E_corr,e never decides. Jobs
ahead that expire only make the others earlier.

With every job of one code, η and ρ, the estimate is that of a single
profile. Every C is C_j ≤ Q − 4 and Q ≥ R + (n − k) + 1,024, so Q* = Q, and
Dmax_e = D_j, so E_chain,e ≤ B_e + W_e + S_j whenever H_e = B_e. While two
jobs are in INTERP, K_e ≥ τ_b + D_b + C_b, set at the last start τ_b and never
lowered below it, so the hold term of H_e plus W_e + D_j + C_j is at most
E_corr,e. The hold term therefore never decides with one profile. The 1,024
after the last start exceeds the other terms of B_e only once the
interpolators have left the last job within 1,024 cycles of its start, which
happens for codes with a short interpolation, such as (16, 8), or (458, 410)
with η ≤ 5. There a READY job holds the re-encoder of the job behind it past
its interpolation, and without this term the finish can be later than E_e with
one profile too.

Release and ordering
~~~~~~~~~~~~~~~~~~~~

A word is released when it is final and every earlier word of its stream has
left. When the output starts a word, it takes among the released words the one
whose stream has the smallest U_s, and the lowest stream number on a tie. The
choice is made again in every cycle until the word starts, so a stream that
becomes more urgent while the output is busy goes next. A word that starts on
the output is sent to the end before the next word starts.

Words of one stream leave in the order in which their first beats were accepted,
also when their soft jobs finish out of order on different engines. The order
between words of different streams is free, and a testbench must not check it.
It must check the deadline of each word and its place in its stream.

Store and slot reserve
~~~~~~~~~~~~~~~~~~~~~~

Each accepted word holds one store slot from its first beat until its last
output beat. A slot freed in a cycle is not reallocated in that cycle. The scheduler
keeps four slots in reserve and expires the oldest pending soft job when the
free count falls to four, so that a first beat finds a free slot unless the
output itself is stalled.

The store holds the words behind the pending soft jobs without reaching the
reserve when traffic is spread over enough streams. With 64 slots, 60 are left
above the reserve. Each pending job holds its own word and the words of its
stream that arrive until it ends, and up to seven jobs are pending with one
engine and ten with two. A job ends no later than about its deadline less
EXPIRE_GUARD, so it holds its stream for at most H = DEADLINE − EXPIRE_GUARD
cycles. With S streams evenly interleaved and one word every word time T_w, a
stream brings a word every S·T_w cycles, and the store is enough when

   jobs · (1 + H / (S·T_w)) ≤ 60.

The table uses (458, 410) words back to back (T_w = 115 cycles). The first
count is for a DEADLINE that lets a failed word wait for two jobs ahead of it
on its engine, H = T_soft + 2·(I + 25) = 16,176 cycles (140.7 word times). The
second is for the reset profile, H = 11,400 cycles (99.1 word times).

============  ============  ========================  ========================
Engines       Pending jobs  Streams, H = 140.7 T_w    Streams, H = 99.1 T_w
============  ============  ========================  ========================
1             7             19                        14
2             10            29                        20
============  ============  ========================  ========================

With fewer streams, the reserve rule expires soft jobs early instead of
stalling the input.

The layout is made of the full build at a reduced size, with P = 2,
``OBUF_SLOTS`` = 8 and two engines. Back-to-back (458, 410) words start every
115 cycles and leave within 256 cycles of their last beat. They hold three or
four slots, and eight slots therefore keep the hard-path figures. A soft job
holds one more slot, which takes the free count to the reserve of four or
below. At this size, therefore, each soft job under back-to-back traffic
expires soon after its admission.

Output after a soft job
~~~~~~~~~~~~~~~~~~~~~~~

When a soft result is released, the words of its stream held behind it leave
with it, and the output drains this backlog in the cycles that data-only
output leaves free (about 10% at (458, 410)). Words of other streams then wait
behind the backlog, within their deadlines but beyond the hard-path latency.
Because OUT_PARITY leaves no free cycles at full input rate, it is a diagnostic
mode. Its latency and deadline figures need at least 10% idle input cycles.

Completion records
------------------

A record is pushed into a 16-deep FIFO for each word that does not leave with
a passing hard verdict, that is, each word that is soft corrected or
uncorrectable. It is pushed two cycles after the store slot of the word is
freed. The slot is freed in the cycle after its last output beat or, in
data-only mode, after pass 2 has written the last parity row of the word if
that comes later. If the FIFO is full at the start of the cycle, the record is
dropped, REC_STATUS counts the loss and IRQ_REC_DROP is set. The datapath never waits for the FIFO.

The output frees at most one slot a cycle, so records are pushed, and words
counted, one a cycle whatever the number of engines.

The record is ``brc_record_t``, 81 bits, packed LSB first across REC_DATA0,
REC_DATA1 and REC_DATA2:

==========  =============  ===================================================
Bits        Field          Meaning
==========  =============  ===================================================
4:0         stream         Input stream
20:5        tag            Input tag
22:21       outcome        ``brc_outcome_e``
25:23       reason         ``brc_reason_e``
26          path.soft_dec  Admitted to the soft path
27          path.combined  Combined with a retained slot
34:28       err_count      Symbols changed
44:35       erasures       ρ, including missing symbols of a short word,
                           and n for reason profile
54:45       tv_index       Chosen test-vector index, zero unless soft corrected
56:55       retain_slot    Retained slot, valid when retained is set
57          retained       The LLRs of the word stay in a slot. Clear when
                           the soft path corrected the word and freed the slot
73:58       latency        Cycles from the last input beat, as for D, to the
                           slot free, saturating at 65,535
79:74       margin         M as on the output sideband, zero unless the word
                           passed the hard verdict
80          soft_engine    Engine that the job was bound to when path.soft_dec
                           is set, otherwise 0
==========  =============  ===================================================

Record bit 32·w + b is bit b of REC_DATAw, so soft_engine is bit 16 of
REC_DATA2. Bits 31:17 of REC_DATA2 read 0.
Because a record is written only for a word without a passing hard verdict,
its margin field reads 0 in every record.

Combining
---------

In a build with ``COMBINE_EN`` = 1, four retained slots hold the LLRs of failed
words so that a re-read of the same block can be added in. A slot is in one of
four states:

=========  =====  ==============================================================
State      Value  Meaning
=========  =====  ==============================================================
FREE       0      Holds nothing
BUSY       1      Holds the LLRs of a word whose outcome is final
PENDING    2      Holds the LLRs of a word whose soft outcome is not known yet,
                  or is being read by a combine
ARMED      3      Holds LLRs and waits for the re-read named by firmware
=========  =====  ==============================================================

A word that fails the hard verdict, whose profile sets RETAIN and whose reason
is not length or profile, takes the lowest free slot in the cycle of its hard
verdict. No slot is taken if none is free, and a slot freed in the same
cycle is not taken. The slot is PENDING from the verdict until its last pass-2
row is written and the admission decision is known. It then stays PENDING if
the word is admitted to the soft path and becomes BUSY otherwise. A soft
outcome that arrives during the fill is applied when the fill ends. When the
soft path corrects the word, the slot is freed automatically, but only if the job tag stored in the
slot (job ID and generation) matches the completing job. Otherwise the slot
becomes BUSY and its number goes into the completion record.

You arm a BUSY slot with a stream and tag. The first later word with that
stream and tag is added to the LLRs of the slot bit by bit, saturating to the
range −16 to 15, before its symbol metrics are formed. A word counts as later
when its first beat leaves the two-beat input buffer after the arming write. A
beat that was already waiting in the buffer can therefore match. The slot is PENDING while the
combine reads it and FREE once its last row has been summed, which can be
before that row leaves the input unit.
The combined word carries path.combined and is counted in COMBINED. Because
the sums, not the received LLRs, go on to the hard decoder, a combined word
that fails again is retained with its sums, in any free slot. Missing symbols of a short
combined word take the retained LLRs and stay erased, and fill symbols stay at
+15.

An armed slot whose retained word has a different n from the matching word's
snapshot does no combine. The word is decoded alone and the slot returns to
BUSY. If the word's first beat leaves the input buffer in cycle T, SLOT_STATE
reads BUSY from T+1, COMBINE_MISMATCH counts and IRQ_STATUS bit 4 is set in
T+2, and ``irq_o`` follows in T+3 when the source is enabled. If two armed
slots name the same stream and tag, the lowest slot is used.

You can free a BUSY or ARMED slot and arm a BUSY or ARMED slot. Both
commands are refused while the slot is PENDING, and ARM is refused on a FREE
slot. A refused command changes nothing and sets the slot's REFUSED bit, which
the next accepted command clears. Commands see the state at the start of the
cycle, so a command in the cycle a slot leaves PENDING is refused. FREE on a
FREE slot is accepted and has no effect. While a slot is FREE, the profile,
stream and tag fields of SLOT_STATE and SLOT_TAG read 0. While it is ARMED they
show the armed stream and tag, and otherwise the retained word's.

Threshold adaptation
--------------------

Each profile can let the block adjust its erasure threshold from the hard
verdicts of its own words. A controller per profile, enabled by the profile's
ADAPT_EN, holds the threshold for a number of windows, then probes one step up
or down and keeps the step only when the failures fell clearly. The
controller's threshold is the profile's active threshold, the value that ACT_SOFT
bits 11:8 read and that the snapshot of every new word takes.

Events
~~~~~~

The controller of profile p sees one event for each word whose snapshot is
profile p, in the cycle of the word's hard verdict. The verdict of a word of
17 or more symbols is taken V = L + 3 cycles after the cycle in which the port
accepts its last beat, with L as given under `Hard decoder timing`_, so a
testbench can place each verdict from its own port timing. A word of 16
symbols or fewer can be accepted whole while its first row still waits for
the hard decoder, and its verdict then comes later than L + 3. Verdicts come
in input order and at least four cycles apart.

The event counts when ADAPT_EN is set in the active profile and the word's
snapshot threshold equals the controller's threshold in that cycle. Words
decoded with an older threshold, such as words still in the block when a step
or an APPLY lands, are therefore not counted. A counted word is a failure
when its hard verdict fails with reason none or erasures, that is when ρ >
n − k or errors-and-erasures decoding fails. A word with reason length or
profile counts in the window but never as a failure. Soft-path outcomes are
not used.

Controller
~~~~~~~~~~

The controller of a profile holds the following state. A restart sets it to
the values in the last column.

============  =============================================================  ===========================
State         Meaning                                                        After a restart
============  =============================================================  ===========================
τ             Threshold                                                      Shadow threshold
DIR           Direction of the next probe, up or down                        Up, or down when τ = TAU_MAX
COUNT         Words counted in the current window                            0
FAILS         Failures among them                                            0
LAST          Failures of the last completed window                          0
HELD          Failures of the last held window                               0
WINDOWS       Held windows since the last probe or restart                   0
PROBING       The current window judges a probe step                         0
BOUND_SEEN    The bound interrupt has been raised since the restart          0
============  =============================================================  ===========================

A counted event adds one to COUNT and, for a failure, one to FAILS. When COUNT
reaches 2^WIN the window ends with F = FAILS, LAST becomes F, and COUNT and
FAILS return to 0. The window's end then acts as follows, in this order.

1. If PROBING is set, the window judged the last step. When F + HYST < HELD
   the step is kept and HELD becomes F. Otherwise τ steps back by one and DIR
   reverses. In both cases PROBING and WINDOWS return to 0.
2. Otherwise the window is a held window. HELD becomes F and WINDOWS counts
   up. When WINDOWS reaches 2^PROBE it returns to 0, and if F > 0 the
   controller probes: when τ already equals the bound in direction DIR
   (TAU_MAX for up, TAU_MIN for down) DIR reverses and τ stays, and otherwise
   τ moves one step in direction DIR and PROBING is set. A held window with no
   failure never probes.

The bound interrupt (IRQ_STATUS bit 8) is set when τ arrives at TAU_MIN or
TAU_MAX by a step, or DIR reverses at a bound, and BOUND_SEEN is clear.
BOUND_SEEN is then set, so a controller that stays near a bound raises the
interrupt once until its next restart.

The controller takes the event of a verdict in cycle t_v one cycle later, in
cycle t_v + 1, and a window that ends with that event changes τ at the end of
cycle t_v + 1. Verdicts are at least four cycles apart, so the next event
compares with the new τ. A word whose first beat is accepted in cycle t_v + 2
or later takes the new τ into its snapshot, and a word accepted earlier keeps
the threshold it took. A testbench can therefore run its model controller over
the verdicts up to cycle c − 2 to find the threshold of a word whose first
beat is accepted in cycle c.

The controller of each profile reports its state in ADAPT_STATUS and
ADAPT_FAILS. These are separate from the outcome counters, which count every
final word whatever the threshold.

APPLY and restarts
~~~~~~~~~~~~~~~~~~

A write to PROF_SOFT or PROF_ADAPT of a profile marks the profile. An APPLY
copies every field of every shadow profile to the active set as before, except
the erase threshold of an unmarked profile, which keeps the controller's
value. For each marked profile that the APPLY accepts it copies the shadow
threshold, restarts the controller and clears the mark. A write in the very
cycle in which an APPLY takes effect marks the profile for the next APPLY.

A profile is refused at APPLY when it breaks the profile limits, when TAU_MIN
> TAU_MAX or WIN > 10, or when ADAPT_EN is set and the threshold that the
APPLY would make active lies outside [TAU_MIN, TAU_MAX]. A refused profile
keeps its active fields, threshold and controller state, and its ENABLE is
cleared, as under `Profiles and APPLY`_. Its mark stays set, so the APPLY that
later accepts the corrected shadow copies its threshold and restarts its
controller. The adaptation fields of an active profile therefore change only
together with a restart.

When a window ends (cycle t_v + 1) in the cycle in which an APPLY takes effect, the APPLY wins
for a marked profile (the step is discarded and the controller restarts). For
an unmarked profile the step is taken.

A reset restarts every controller with ADAPT_EN clear in every profile, so a
threshold adapts only after firmware enables it.

Encoder
-------

A message is ⌈k/4⌉ beats holding c_(n−1) … c_(n−k) in wire order, with k mod 4
symbols in the last beat (four if zero). ``s_enc_tuser_i`` is the profile,
sampled on the first beat. The encoder sends the codeword c_(n−1) … c_0 in
⌈n/4⌉ beats, with ``m_enc_tuser_o`` giving the valid lanes of each beat.
Parity follows the last message symbol in the same beat when k mod 4 is not
zero. Codewords leave in message order, and with ``m_enc_tready_i`` high the
encoder sustains one codeword every ⌈n/4⌉ cycles.

A message that ends early is padded with zero symbols. Every beat of such a
message counts as four symbols. One that reaches k
symbols without tlast ends there, and its further beats up to tlast are
dropped.
A message for a profile with ENABLE clear is accepted and dropped, and nothing
is sent for it. The encoder builds the generator of each enabled profile after
reset and after any APPLY that changes the n, k or ENABLE of a profile, and
holds ``s_enc_tready_o`` low while it does so, for at most 1,024 cycles. A
message keeps the generator of its profile as it was at its first beat. A
message whose first beat is accepted in the cycle in which an APPLY takes
effect therefore waits for the build before its next beat is accepted.

Registers
---------

Access rules
~~~~~~~~~~~~

The registers are 32 bits wide on APB4 with byte addresses. ``paddr_i[1:0]``
is ignored. Every access completes with zero wait states, except just after a
reset as described under `Reset`_. The following rules apply to all registers.

* An access to an unmapped address completes with ``pslverr_o`` high, read
  data 0, and no effect.
* ``pstrb_i`` is ignored, except that a write with all strobes low has no effect.
* ``pprot_i`` is ignored.
* Writes to RO registers are ignored without error. WO registers read 0.
* Read data is sampled at the end of the setup phase, or of the last wait state
  when there are wait states. A register that changes on its own (TIME,
  counters, records, IRQ_STATUS) is read as it was then.
* A write takes effect at the end of the access phase.

Unused bits read 0.

Register map
~~~~~~~~~~~~

===============  =============  ======  ======================================
Offset           Name           Access  Reset
===============  =============  ======  ======================================
0x000            ID             RO      0x4252_0103
0x004            BUILD          RO      See fields
0x008            CTRL           RW      0
0x00C            STATUS         RO      0
0x010            IRQ_STATUS     W1C     0
0x014            IRQ_ENABLE     RW      0
0x018            TIME           RO      0, then counts
0x020            REC_STATUS     RO      0
0x024            REC_DATA0      RO      0
0x028            REC_DATA1      RO      0
0x02C            REC_DATA2      RO      0
0x030            REC_POP        WO      n/a
0x040 + 0x8·p    ADAPT_STATUS   RO      See fields
0x044 + 0x8·p    ADAPT_FAILS    RO      0
0x100 + 0x20·p   PROF_CODE      RW      Profile p shadow, see below
0x104 + 0x20·p   PROF_SOFT      RW
0x108 + 0x20·p   PROF_DEADLINE  RW
0x10C + 0x20·p   PROF_GUARD     RW
0x110 + 0x20·p   PROF_BUDGET    RW
0x114 + 0x20·p   PROF_FLAGS     RW
0x118 + 0x20·p   PROF_REL       RW
0x11C + 0x20·p   PROF_ADAPT     RW
0x180 + 0x20·p   ACT_CODE …     RO      Profile p active, same layout
0x200 + 4·i      CNT_i          RO/C    0
0x300 + 0x10·s   SLOT_STATE     RO      0 (``COMBINE_EN`` builds only)
0x304 + 0x10·s   SLOT_TAG       RO      0
0x308 + 0x10·s   SLOT_ARM       WO      n/a
0x30C + 0x10·s   SLOT_FREE      WO      n/a
===============  =============  ======  ======================================

p runs from 0 to 3, s from 0 to 3 and i from 0 to 11. 0x01C is unmapped. The slot block is
unmapped when ``COMBINE_EN`` = 0.

Fields
~~~~~~

===============  ============  =================================================================
Register         Bits          Field
===============  ============  =================================================================
ID               31:16         Block code 0x4252
ID               15:8          Major release, 1
ID               7:0           Minor release, 3
BUILD            3:0           P
BUILD            10:4          OBUF_SLOTS
BUILD            16            SOFT_EN
BUILD            17            COMBINE_EN
BUILD            19:18         SOFT_ENGINES, 0 in the builds without the soft path
CTRL             0             APPLY. Write 1 to request it. Reads 1 while pending
STATUS           0             APPLY pending
STATUS           1             The last APPLY refused a profile
STATUS           3:2           Bit 2 + e: engine e holds a job in REENC, READY,
                               INTERP, CORR or COMMIT, one cycle after the job
                               states. Bits of absent engines read 0
STATUS           4             APPLY waits for the output backlog
IRQ_STATUS       8:0           Sources, bit positions ``IRQ_*`` of ``brc_pkg`` (table below)
IRQ_ENABLE       8:0           Enable per source
TIME             23:0          Free-running cycle count that wraps, the time base of D
REC_STATUS       7:0           Records in the FIFO, 0 to 16
REC_STATUS       31:16         Records dropped since reset, saturating at 65,535
REC_DATA0..2     31:0          Head record, zero when the FIFO is empty
REC_POP          any           Any write pops the head, with no effect when empty
ADAPT_STATUS     3:0           τ, the controller's threshold (equal to ACT_SOFT 11:8)
ADAPT_STATUS     4             DIR, 1 for up
ADAPT_STATUS     5             τ equals TAU_MIN or TAU_MAX
ADAPT_STATUS     6             PROBING
ADAPT_STATUS     7             BOUND_SEEN
ADAPT_STATUS     26:16         COUNT, words counted in the current window
ADAPT_FAILS      10:0          FAILS, failures in the current window
ADAPT_FAILS      26:16         LAST, failures of the last completed window
PROF_CODE        9:0           n
PROF_CODE        25:16         k
PROF_SOFT        3:0           η
PROF_SOFT        11:8          Erase threshold
PROF_SOFT        15:12         REL_SOFT_KEEP
PROF_SOFT        19:16         REL_SOFT_FIX
PROF_SOFT        23:20         UNC_CAP
PROF_DEADLINE    19:0          DEADLINE
PROF_GUARD       15:0          EXPIRE_GUARD
PROF_BUDGET      15:0          SOFT_BUDGET
PROF_FLAGS       0             ENABLE
PROF_FLAGS       1             SOFT_EN
PROF_FLAGS       2             RETAIN
PROF_FLAGS       3             OUT_PARITY
PROF_REL         4c+3:4c       REL_KEEP[c], c = 0 … 3
PROF_REL         4c+19:4c+16   REL_FIX[c], c = 0 … 3
PROF_ADAPT       0             ADAPT_EN
PROF_ADAPT       7:4           WIN, a window is 2^WIN counted words (0 to 10)
PROF_ADAPT       10:8          PROBE, a probe every 2^PROBE held windows
PROF_ADAPT       19:16         TAU_MIN
PROF_ADAPT       23:20         TAU_MAX
PROF_ADAPT       31:24         HYST
CNT_i            31:0          Count, saturating at 2^32 − 1. Any write clears it
SLOT_STATE       1:0           State: FREE, BUSY, PENDING, ARMED
SLOT_STATE       3:2           Profile of the retained word
SLOT_STATE       8:4           Stream (retained word, or armed stream)
SLOT_STATE       31            REFUSED, set when the last command was refused
SLOT_TAG         15:0          Tag (retained word, or armed tag)
SLOT_ARM         15:0          Tag to arm with
SLOT_ARM         20:16         Stream to arm with. The write arms the slot
SLOT_FREE        any           Any write frees the slot
===============  ============  =================================================================

With the default parameters BUILD reads 0x000B_0408, and with one engine
0x0007_0408.

Profile reset values
~~~~~~~~~~~~~~~~~~~~

Profile 0 resets to ``PROFILE_RESET0`` and profiles 1 to 3 to
``PROFILE_RESET_OFF``, in both the shadow and the active copy:

==============  ============  ============
Register        Profile 0     Profiles 1-3
==============  ============  ============
PROF_CODE       0x019A_01CA   0x019A_01CA
PROF_SOFT       0x0078_B20A   0x0078_B20A
PROF_DEADLINE   0x0000_2EE0   0x0000_2EE0
PROF_GUARD      0x0000_0258   0x0000_0258
PROF_BUDGET     0x0000_1B58   0x0000_1B58
PROF_FLAGS      0x0000_0003   0x0000_0000
PROF_REL        0xBA98_FEDC   0xBA98_FEDC
PROF_ADAPT      0x02F0_0260   0x02F0_0260
==============  ============  ============

That is (458, 410), η = 10, threshold 2, DEADLINE 12,000, EXPIRE_GUARD 600 and
SOFT_BUDGET 7,000, with profile 0 enabled for soft decoding. The reliability
table resets to REL_KEEP 12, 13, 14 and 15 for c = 0 to 3, REL_FIX 8, 9, 10
and 11, REL_SOFT_KEEP 11, REL_SOFT_FIX 8 and UNC_CAP 7. Adaptation resets to ADAPT_EN
clear, WIN 6, PROBE 2, TAU_MIN 0, TAU_MAX 15 and HYST 2. ADAPT_STATUS of a
profile resets to its threshold with DIR up, which reads 0x0000_0012 for the
reset threshold 2. In a build without
the soft path, the active SOFT_EN bit reads 0, and without combining the
active RETAIN bit reads 0. The shadow bits keep what was written.

Profiles and APPLY
~~~~~~~~~~~~~~~~~~

You program a profile by writing its shadow registers and then writing CTRL
with bit 0 set. The APPLY stays pending until the first cycle in which the
decoder input and the encoder input are both between words, and in that cycle
all four shadows are copied to the active set, with the exception for the
erase threshold given under `APPLY and restarts`_. An input is between words when
the last beat it accepted had tlast, or when it has accepted no beat since
reset. Beats waiting inside the block do not count, because each word carries
its snapshot.

The new set is seen by the first word whose first beat is accepted in a later
cycle. A first beat accepted in the cycle in which the APPLY takes effect uses
the old set. A word or message that is open when APPLY is written keeps its
profile, and the APPLY waits for its last beat. Because an input is between
words in each cycle that accepts a first beat, back-to-back traffic delays an
APPLY by at most one word. The earliest cycle an APPLY can take effect is the cycle
after its write, or the second cycle after it when the transfer just before
wrote a shadow register (see below).

A shadow profile that breaks the profile limits (``profile_legal`` of
``brc_pkg``) is refused, whether its ENABLE is set or not. Its active copy keeps
the fields it had, its ENABLE is cleared, and STATUS bit 1 is set. Because
the reset values are legal, the active set is always legal. Each APPLY updates
STATUS bit 1. IRQ_APPLIED is set when an APPLY takes effect. Writing 0 to CTRL,
or 1 while an APPLY is pending, has no effect. A 1 written in the very cycle in which a
pending APPLY takes effect makes a new APPLY pending, so shadows written just
before it are copied at the next boundary.

An APPLY whose new set has a smaller DL_min than the active set (DL_min and the
backlog limit are defined under `Deadlines and expiry`_) also waits for the
output backlog. The new set is taken as the APPLY would copy it, so a refused
profile counts with its active fields and ENABLE clear. While such an APPLY is
pending, STATUS bit 4 is set and the block tests the output backlog against the
limit of the new set. The APPLY takes effect at the first cycle in which both
inputs are between words and the backlog fits that limit, and no earlier than
4 cycles after the limit last changed, which is the time the backlog test needs
to settle. The count starts in the cycle after CTRL is written, so with no
backlog, formed figures and both inputs between words such an APPLY takes
effect in the sixth cycle after its write. A shadow write during the wait can
change the limit, and the count then starts again. If the shadows no longer lower DL_min, STATUS bit 4 clears
and the APPLY goes on like any other. The bound on the wait is given under
`Deadlines and expiry`_.

The block forms DL_min and the limit of the new set three cycles after a
shadow write, and an APPLY waits for them. An APPLY written in the APB
transfer right after a shadow write, with no idle cycle between the two, is
therefore held one cycle longer than the boundaries alone would hold it.
After an APPLY takes effect, the next one takes effect no earlier than the
fourth cycle. ACT_DEADLINE reads the programmed DEADLINE, also for a profile that
is not enabled, whose words take at least DL_min.

Counters
~~~~~~~~

Each final word counts once by outcome and reason, and a combined word also
counts in COMBINED. A word is counted in the cycle in which its completion
record is pushed. A counter read right after the last output beat of a word
may therefore not include that word yet.

==  ================  ==================================================
i   Counter           Counts words that are final with
==  ================  ==================================================
0   HARD_CLEAN        outcome clean
1   HARD_CORRECTED    outcome corrected, not soft
2   SOFT_CORRECTED    outcome corrected, soft
3   UNC_LENGTH        reason length
4   UNC_PROFILE       reason profile
5   UNC_ERASURES      reason erasures
6   UNC_NOT_ADMITTED  reason not admitted
7   UNC_SOFT_FAILED   reason soft failed
8   UNC_INTEGRITY     reason integrity
9   UNC_EXPIRED       reason expired
10  COMBINED          path.combined, any outcome
11  COMBINE_MISMATCH  an armed slot met a word of another length
==  ================  ==================================================

Interrupts
~~~~~~~~~~

===  =================  ===========================================================
Bit  Source             Set when
===  =================  ===========================================================
0    REC_AVAIL          Level, high while the record FIFO is not empty. Not cleared by W1C
1    REC_DROP           A record is dropped
2    LENGTH             A word is final with reason length
3    INTEGRITY          A word is final with reason integrity
4    COMBINE            An armed slot met a word of another length
5    UNCORRECTABLE      A word is final as uncorrectable, any reason
6    EXPIRED            A word is final with reason expired
7    APPLIED            An APPLY takes effect
8    ADAPT_BOUND        A threshold controller arrives at a bound for the first time
                        since its restart (see `Threshold adaptation`_)
===  =================  ===========================================================

``irq_o`` is high when (IRQ_STATUS AND IRQ_ENABLE) is nonzero, with bit 0 taken
as the level. It is registered, so it follows a change of either register one
cycle later. Writing 1 to a bit of IRQ_STATUS clears it, and writing 0 leaves
it.

Reset
-----

While ``rst_ni`` is low, ``s_dec_tready_o``, ``s_enc_tready_o``,
``m_dec_tvalid_o``, ``m_enc_tvalid_o``, ``pready_o`` and ``irq_o`` are low.
Reset clears all words, jobs and records in flight without output, and returns
all registers, counters, profiles, combine slots and the TIME counter to their
reset values. A reset in the middle of traffic therefore loses the words in flight, and
the sources must restart with a first beat.

``rst_ni`` is asserted asynchronously and released through a two-flop
synchronizer. The block leaves reset at the second rising edge of ``clk_i``
after ``rst_ni`` rises. No port accepts a transfer before then. Counting that
rising edge of ``rst_ni`` as edge 0, the ports open as follows:

====================  ===========================================================
Port                  First accepts
====================  ===========================================================
APB                   ``pready_o`` is high from edge 3
``s_dec_tready_o``    High from edge 3 at the earliest
``s_enc_tready_o``    After edge 3, once the encoder has built its generators
``m_dec_tvalid_o``    Low until a word has passed through the decoder
====================  ===========================================================

You can start a transfer in the first cycle after ``rst_ni`` rises. An APB
transfer whose setup phase is in that cycle completes at edge 4 with two wait
states, and a read returns the register as it is in the last wait state. A beat
offered on an input stream is held by the source until it is accepted.

An APB transfer that is open when ``rst_ni`` falls does not complete during the
reset, because ``pready_o`` is low. A requester that drops it loses the transfer
without effect. A requester that holds it completes it after the reset like a
transfer started in the first cycle, with the reset values as the old contents.

Requests that meet
------------------

===============================================  ====================================================
Case in one cycle                                Outcome
===============================================  ====================================================
APB write to a shadow and APPLY taking effect    The old shadow value is copied. The written value
                                                 waits for the next APPLY
APPLY written while a word or message is open    Pending until both inputs are between words
APPLY taking effect and a first beat accepted    The word uses the old set
APPLY written as a pending one takes effect      The pending APPLY uses the old shadows, and a new
                                                 APPLY becomes pending
Shadow write while an APPLY waits for the         The wait uses the new shadows from the fourth cycle
backlog                                          after the write, and a changed limit restarts the
                                                 settle count
Record push and REC_POP                          Both happen. A push into a FIFO full at the start
                                                 of the cycle is dropped even if a pop is made
Record push and REC_POP on an empty FIFO         The push lands and the pop has no effect
Counter increment and write to the counter       Counter reads 1 afterwards, and the event is not lost
IRQ source set and W1C of the same bit           Set wins
Store slot freed and a first beat allocating     The freed slot is not given out in that cycle
Combine slot freed and retention allocating      The freed slot is not given out in that cycle
First beat taken matching an armed slot, and a    The combine (or the length mismatch) happens;
firmware command to that slot                    and the command is refused
FREE command and retention taking that slot      The retention wins
Slot leaves PENDING and a firmware command       Command refused
Automatic free and a firmware command to that    Command refused, because the slot is PENDING at
slot                                             the start of the cycle
Expiry and a stage handoff of the same job       Expiry wins, except that COMMIT is not aborted
Handoffs, decisions, results, commit grants and  All taken in that cycle. Each job takes only the
commit ends of both engines                      messages of its own engine
Commits of both engines                          Both written. They never address the same slot
Two soft jobs end (completion or expiry)         One a cycle, the oldest first, within the bound
                                                 under `Expiry`_
Expiry of a job on one engine and a commit on    The abort goes only to the engine that holds the
the other                                        job, and the commit goes on
Equal finish estimates on both engines           The job is bound to engine 0
Two released streams with equal urgency          Lowest stream first
Ready job of an engine when its brc_interp       Started if it can still finish, otherwise
frees                                            expired
Words of different streams on the output         Order free
Window end of a marked profile and APPLY         The APPLY wins, the step is discarded and the
                                                 controller restarts
Window end of an unmarked profile and APPLY      The step is taken, and the other fields are copied
Write to PROF_SOFT or PROF_ADAPT and APPLY       The profile is marked for the next APPLY, and this
taking effect                                    APPLY sees the earlier marks
===============================================  ====================================================

Points settled here
-------------------

The architecture leaves the following points open, and this specification
settles them as listed.

=================================================  ===================================================
Point                                              Decision
=================================================  ===================================================
Rank ties of equal reliability                     Lower position first
Clean outcome on the soft path                     Cannot occur, see `Outcomes, reasons and paths`_
Which records are written                          Every word without a passing hard verdict
Admission test and dispatch                        Formulas under `Deadlines and expiry`_
Engine of a soft job                               Bound at admission to the engine with the
                                                   earlier estimate, engine 0 on a tie
Order of soft jobs on different engines            Free. Each stream still leaves in order
Output beats ahead of a stream                     X_s counts every stream served before s
Stream order with a short deadline behind long     Per-stream urgency U_s drives release and expiry
Soft latency                                       Formula under `Soft latency`_
Erase threshold 0                                  No symbol is erased
Refusal of an illegal profile                      Refused whatever its ENABLE, old fields kept
Encoder generator build                            After APPLY takes effect, with ``s_enc_tready_o``
                                                   low. No shadow values leave the register block
Encoder length errors and disabled profiles        Padded or truncated, and disabled messages dropped
Retention of length and profile words              Not retained
Combine length mismatch                            Slot returns to BUSY, word decoded alone
Read-data timing                                   End of the setup phase or of the last wait state
``paddr_i[1:0]`` and writes to RO registers        Ignored, no error
=================================================  ===================================================
