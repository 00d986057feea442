Decoding performance
====================

The error rate of the fixed-point decoder is measured against a
floating-point layered sum-product decoder. The target is a loss of at most
0.3 dB at a block error rate (BLER) of 10^-2 for BG1 Zc = 384 at rate 1/3
and for BG2 Zc = 52 at rate 1/5, QPSK over AWGN.

Study
-----

The study is ``dv/gen/perf_study.py``, run by ``make perf``
(``mk/perf.mk``). It is not part of the regression. One layered decoder,
vectorized over blocks, runs every setting in the table below with the
layer order of the schedule image ``dv/tests/cases/sched/sched_image.hex``
and the same maximum iteration count. A setting differs from the one above
it in the table by the step named, unless the table says otherwise.

=================== ===========================================================
setting             decoder
=================== ===========================================================
``sum-product``     exact check-node update in double precision, stop when the
                    hard decisions of all columns satisfy every check
``min-sum``         normalized min-sum in double precision, minima multiplied by
                    ``a/16`` from the same α table, bins and thresholds as the
                    fixed-point decoder, same stop as ``sum-product``
``min-sum-core``    ``min-sum`` with the stop rule of the arithmetic chapter
                    (core checks and no sign flip in the iteration)
``channel``         ``min-sum`` on the received values of the fixed-point
                    decoder: scaled, rounded, saturated to 6 bits
``message``         minima limited to 31
``p-limit``         ``Q`` and ``P`` saturated to 127
``nearest``         ``(m * a + 8) >> 4``, rounding to nearest
``chapter``         stop rule of the arithmetic chapter, which makes this
                    the fixed-point decoder as the chapter stood
``floor``           ``chapter`` with ``(m * a) >> 4``, rounding down
``core-columns``    ``floor`` with flips counted on core columns only
``offset``          ``floor`` with ``max(((m * a) >> 4) - 1, 0)`` and the
                    proposed α table
``offset-syndrome`` ``offset`` with the stop of ``sum-product``
``core-early``      ``offset`` with the convergence decision after the core
                    layers (see below)
``proposed``        ``core-early`` with the extension checks and the second
                    decision at the end of the iteration, the rule of the
                    decoder arithmetic chapter
=================== ===========================================================

Information bits are random. Codewords come from py3gpp's encoder (for BG2
as sums of the codewords of the unit vectors, which its encoder gives once
per process), and every batch checks ``H c = 0`` and the systematic bits
of its first block. Rate matching at rv 0 with the full buffer is one
permutation, taken from py3gpp's rate matcher and checked against it on
the first block of every batch. QPSK symbols follow TS 38.211, section
5.1.3, and are checked against py3gpp's modulator. The channel adds
complex Gaussian noise at the given Es/N0, and the exact bit LLR of QPSK is
used. The fixed-point settings get ``round(LLR * 4)`` clamped to int8,
followed by the rate recovery of the rate recovery chapter, which saturates
every received value to 6 bits. The settings in double precision before
``channel`` get ``4 * LLR`` without rounding or saturation, so their
magnitudes are in the same units.

A block is in error when any information bit differs, so a block that
converged with errors counts as an error, and a correct block that did not
converge does not. Each curve is interpolated linearly in log10(BLER)
between the two points that bracket 10^-2, and as a check a straight line
is fitted to log10(BLER) over the points with BLER between 0 and 0.3. The
gap is the difference of the two Es/N0 values. Eb/N0 is
Es/N0 - 10 log10(2 R), with R = K / E, so the gap is the same on both
scales.

========================= =================== ===================
setting                   BG1 Zc = 384        BG2 Zc = 52
========================= =================== ===================
K, E, rate                8448, 25344, 1/3    520, 2600, 1/5
maximum iterations        8                   8
early termination         on                  on
LLR scale                 4 steps per unit    4 steps per unit
========================= =================== ===================

The study's decoder is strictly sequential layered decoding. The
decoder's Python reference ``dv/gen/gen_dec_ref.py``, which the model
check compares with the SystemVerilog model, also takes the residue reads
of the decoder chapter. The ``proposed`` setting is compared with the
reference on the first blocks of every point (two by default,
``--check``), with every residue read of the reference taken as a fresh
read for the comparison. The iteration count, the converged flag and the
information bits must be equal, and the run stops with an error on any
difference. The same blocks are then decoded by the reference with its
residue reads, and the study counts the blocks that agree. Only the
residue reads (13 of the 316 reads of a BG1 iteration, 5 of the 197 of
BG2) may make the two differ. They change the check-node update of the
layer that reads by residue, hide a saturation in the write of the layer
before it, and saturate the write once over three terms, as the
arithmetic chapter describes. Every fixed-point setting counts how often
each limit changed a value: lanes in which the message limit changed a
message (at most one edge at or below the limit), and values of ``Q`` and
``P`` that were saturated. A setting that never changes a value shows
zero there.

A check run of 12 blocks at each of -0.8 and -0.55 dB on BG1 and -3.3,
-2.8 and -2.5 dB on BG2 (``make perf`` with ``PERF_BLOCKS=12
PERF_BATCH=12`` and ``PERF_ARGS="--decoders fixed --check 12 --seed 31
--bg1-esn0=-0.8,-0.55 --bg2-esn0=-3.3,-2.8,-2.5"``) found the study and
the sequential reference equal on all 60 blocks. The run ends with the
bracket error, because its points form no curve. With its residue reads
the reference agreed with the study on 42 of the 60 blocks. It differed
in the information bits of 13 blocks at -0.8 and -3.3 dB, in the iteration
count of 4 BG2 blocks at -2.8 and -2.5 dB, and in the converged flag of
one BG1 block at -0.55 dB. The number of block errors was the same at
every point, but 4 BG1 blocks at -0.8 dB were in error with one decoder
only, two each way.

Sources of the loss
-------------------

The table gives the Es/N0 at BLER 10^-2 of every setting on BG2, all
settings decoding the same 600 blocks at each of eleven points from -3.0 to
-2.0 dB (seed 201, ``make perf`` with ``--ladder``). The iteration count is
the mean at -2.5 dB, and for the decision after the core layers the
iterations processed (in parentheses the iterations started).

================= ============= ========= ========= ===========
setting           BLER 10^-2    gap       gap (fit) iterations
                  Es/N0 dB
================= ============= ========= ========= ===========
``sum-product``   -2.99         \-        \-        4.95
``min-sum``       -2.30         0.69 dB   0.71 dB   6.28
``min-sum-core``  -2.30         0.69 dB   0.71 dB   7.13
``channel``       -2.33         0.65 dB   0.69 dB   6.30
``message``       -2.33         0.65 dB   0.69 dB   6.31
``p-limit``       -2.33         0.65 dB   0.69 dB   6.31
``nearest``       -2.08         0.91 dB   0.95 dB   6.80
``chapter``       -2.08         0.91 dB   0.95 dB   7.50
``floor``         -2.45         0.53 dB   0.53 dB   6.95
``core-columns``  -2.45         0.53 dB   0.53 dB   6.62
floor, decision   -2.45         0.53 dB   0.53 dB   5.85 (6.62)
after core layers
================= ============= ========= ========= ===========

The same table was not run on BG1, because its blocks cost about ten
times as much; the BG1 probe below compares only ``chapter``, ``floor`` and
the offset. The sum-product crossing of this run rests on 7 and 2 errors at
the bracketing points. The larger run of the results below puts it at
-2.92 dB.

The quantization itself costs little. The channel scale and 6-bit
saturation, the message limit of 31 and the P limit of 127 leave the
crossing within the spread of the run, although the limits act often: at
-2.5 dB the message limit changed messages in 1.9 million lanes of the 600
blocks, and 31 658 values of ``Q`` and 33 200 of ``P`` were saturated. An earlier probe found the same
results with a message limit of 63 and suspected that the option did not
reach the decoder. It does: on 300 blocks at -2.6 and -2.3 dB the limit of
63 changed the final values of 294 and 300 blocks and the hard decisions
(parity columns included) of 2 and 3, but the decoded information bits and
iteration counts of none.

The defect is the rounding of the normalization. With ``(m * a + 8) >> 4``
and ``a = 12`` a minimum of 1 gives a message of 1 and a minimum of 2 gives
2, so the smallest and least reliable messages are not attenuated at all.
It costs 0.25 dB against the unrounded product, and rounding down instead
gains 0.12 dB on it, because the rounding then acts as a small offset.

The rest of the gap is normalized min-sum with the α of 0.75. A sweep of
one α code for every class and bin on training blocks (BG2, seeds 5550 and
5551 of 500 blocks each at -2.7 and at -2.55 dB, with the decision after
the core layers) gave these block errors:

=============================================== ===== ===== ===== ===== =====
normalization                                   a=11  a=12  a=13  a=14  a=15
=============================================== ===== ===== ===== ===== =====
``m * a / 16`` unrounded                        \-    186   414   811   \-
``(m * a) >> 4``                                60    67    91    179   230
``max(((m * a) >> 4) - 1, 0)``                  \-    171   73    38    37
``max(((m * a) >> 4) - 2, 0)``                  \-    \-    \-    583   359
=============================================== ===== ===== ===== ===== =====

An offset of one step with a code of 14 or 15 halves the errors of the best
pure normalization. On BG1 (seeds 7770 and 7771, 100 blocks each at -0.6
and -0.5 dB) the ``chapter`` setting failed 99 and 89 blocks, ``floor``
with code 12 failed 18 and 4, and the offset of one step with code 14
failed 3 and 0 (code 15: 5 and 0). The proposed table is therefore code 14
(0.875) in every class and bin, with the thresholds kept at 8, 32 and 96.
Two coordinate searches of single codes per class and bin (``--tune``)
were run on training seeds before the offset was found. They were stopped
for time after the first classes, and their gains on the training blocks
(97 to 73 errors on 200 BG1 and 1600 BG2 blocks, 126 to 117 on 3000 BG2
blocks) were not measured on other seeds, so the table is not refined by
class or bin. A check on other training blocks (BG2, seeds 9000 to 9003 of 500 blocks
each at -2.6 and at -2.5 dB) found the variants within the spread of the
run: code 14 everywhere gave 25 and 9 errors, code 15 everywhere 20 and 8,
code 15 in class 0 25 and 7, code 12 in class 1 23 and 11, and code 12 in
bin 3 20 and 10. With code 14 an LLR scale of 3 gave 119 and 48 errors and
a scale of 5 gave 23 and 15, so the scale stays at 4. The degree classes,
the α resolution and the bins were not changed.

Convergence decision
--------------------

The chapter's rule needs one whole iteration in which no write flips a
sign. Flips of degree-1 columns count as well, although they cannot change
a core check, and the iteration in which the decisions settle is never
accepted by itself. On BG2 at -2.5 dB this raised the mean iteration count
from 6.28 (``min-sum``, zero-syndrome stop) to 7.13 (``min-sum-core``) on
the same blocks, and on BG1 at -0.35 dB, 7 of 20 blocks converged within 8
iterations against 18 of 20 with the zero-syndrome stop.

The decision of ``core-early`` is taken after the core layers, which lead every
iteration. The block converged in iteration ``t`` when no lane of a core
layer failed and no write of a core layer flipped a sign in that
iteration. It then stops without processing the extension layers. The core
checks computed at write time hold for the values at the stop, because no
later write changed a sign, so the information and core parity bits form a
codeword. A block that has not converged by the core layers of the last
iteration finishes it and reports that it did not converge. After the hard decisions settle, the decision costs the core layers' share
of an iteration (76 of 316 edges in BG1, 36 of 197 in BG2) instead of a
whole one. On BG2 at -2.5 dB it lowered the iterations processed from 6.95
to 5.85 on the same blocks (``floor`` against the last row of the table
above). The ``work`` column of the study gives the
iterations processed, counting a stop after the core layers as the core
layers' share of the edges.

The decision of ``core-early`` accepts a core word that no received bit
supports, such as the all-zero word of a block whose received bits hold
extension parity only. The ``proposed`` setting, which the decoder
arithmetic chapter specifies, also needs the extension checks in use, over
the extension layers of the previous iteration or at a second decision at
the end of the iteration. On 200 BG2 blocks at each of -2.6 and -2.5 dB
(``make perf`` with ``PERF_ARGS="--ladder --rows core-early,proposed
--bg1-esn0= --bg2-esn0=-2.6,-2.5" PERF_BLOCKS=200 PERF_WORKERS=1``, seed 1)
both settings gave the same errors (2 and 0), iterations (6.84 and 6.51)
and converged blocks (187 and 197). The iterations processed rose from
6.08 to 6.34 and from 5.71 to 5.93. The results below were measured with
``proposed``.

Results
-------

The fixed-point figures below were measured with the ``proposed``
arithmetic, α code 14 in every class and bin and thresholds 8, 32 and 96.
The floating-point curves were run on separate blocks (``--decoders``), so
that each run could be spent on the points that bracket its own crossing.
They are those of the earlier runs, because the floating-point decoder has
not changed since, and the summary takes their crossings and fits with
``--float-db``.

=========================== ============== ============== =========== ===========
curve                       floating point fixed point    gap         gap (fit)
                            Es/N0 (Eb/N0)  Es/N0 (Eb/N0)
=========================== ============== ============== =========== ===========
BG1 Zc = 384, rate 1/3      -0.83 (0.93)   -0.55 (1.21)   0.28 dB     0.29 dB
BG2 Zc = 52, rate 1/5       -2.92 (1.06)   -2.57 (1.41)   0.35 dB     0.35 dB
=========================== ============== ============== =========== ===========

The target of 0.3 dB is met on BG1, by a margin smaller than the
accuracy of the crossings, and missed on BG2 by 0.05 dB. The BG1 point at
-0.55 dB lies just below BLER 10^-2 (0.995 %), so its crossing rests on
the points at -0.575 and -0.55 dB, while the fit over the three points
from -0.575 to -0.535 dB gives -0.544 dB. With the ``core-early`` rule, on
other blocks, the gaps were 0.29 and 0.38 dB, and before the offset and
the rounding down they were 0.70 and 0.82 dB.

The rule does not explain the shift of the BG2 crossing. On the same
blocks both rules gave the same block errors and converged blocks: 23
errors and 2882 converged of 3000 BG2 blocks at -2.55 dB, and 10 errors
and 587 converged of 1000 BG1 blocks at -0.55 dB (``--probe --rows
core-early,proposed`` with seeds 51 and 55). At -2.55 dB the earlier run
had 73 errors in 6000 blocks (1.22 %), against 73 in 9200 (0.79 %) and
23 in 3000 (0.77 %) now, which is more than the spread of the runs would
give. Its cause was not found. The floating-point decoder was run again
on other blocks as a check (``--decoders float``). Seed 53 gave 26 errors
in 1500 blocks at -0.85 dB on BG1 (1.7 %, 1.6 % before) and 15 in 1500 at
-2.9 dB on BG2 (1.0 %, 0.9 % before). Seed 54 gave 52 and 29 errors in
3000 BG2 blocks at -3.0 and -2.9 dB (1.7 % and 1.0 %, 1.8 % and 0.9 %
before). The mean iterations were within 0.02 of the earlier runs. These
blocks are not counted in the tables.

====== ========== ======== ======= ======== =============== ==========
curve  decoder    Es/N0    blocks  errors   mean iterations right, not
                                            (processed)     converged
====== ========== ======== ======= ======== =============== ==========
BG1    float      -0.90    6000    260      7.66            107
BG1    float      -0.85    6000    97       7.47            35
BG1    float      -0.80    14450   59       7.27            52
BG1    fixed      -0.575   3000    66       7.99 (7.77)     1505
BG1    fixed      -0.55    10650   106      7.99 (7.70)     4385
BG1    fixed      -0.535   12000   108      7.98 (7.66)     4298
BG1    fixed      -0.525   225     0        7.99 (7.65)     75
BG2    float      -3.00    6000    106      5.96            21
BG2    float      -2.90    6000    53       5.69            13
BG2    float      -2.80    6000    22       5.49            4
BG2    fixed      -2.70    6000    164      7.04 (6.55)     467
BG2    fixed      -2.65    6000    113      6.92 (6.43)     396
BG2    fixed      -2.60    6300    86       6.80 (6.29)     284
BG2    fixed      -2.55    9200    73       6.68 (6.15)     330
BG2    fixed      -2.50    9200    49       6.58 (6.04)     249
====== ========== ======== ======= ======== =============== ==========

Every point that brackets BLER 10^-2 has at least 50 block errors of its
decoder. No fixed-point block converged with errors. Near its crossing
the BG1 fixed-point decoder nearly always runs to the maximum iteration
count, and between a third and a half of its correct blocks end without
converging (see below).

The figures were produced by ``make perf`` runs with these ``PERF_ARGS``:

================================================================= ============
``PERF_ARGS``                                                     blocks
================================================================= ============
``--decoders float --seed 1 --bg1-esn0=-0.9,-0.85,-0.8``          6000 a
``--bg2-esn0=-3.0,-2.9,-2.8``                                     point
``--decoders float --seed 9 --bg1-esn0=-0.8 --bg2-esn0=``         8450
``--decoders fixed --seed 21 --bg1-esn0=-0.55 --bg2-esn0=``       150
``--decoders fixed --seed 41 --bg1-esn0=-0.55 --bg2-esn0=``       200, cut
``--decoders fixed --seed 45 --bg1-esn0=-0.55 --bg2-esn0=``       4300
``--decoders fixed --seed 42 --bg1-esn0=-0.525 --bg2-esn0=``      225, cut
``--decoders fixed --seed 44 --bg1-esn0=-0.535 --bg2-esn0=``      12000
``--decoders fixed --seed 49 --bg1-esn0=-0.575 --bg2-esn0=``      3000
``--decoders fixed --seed 43 --bg1-esn0=``                        200 to 300,
``--bg2-esn0=-2.6,-2.55,-2.5``                                    cut
``--decoders fixed --seed 47 --bg1-esn0= --bg2-esn0=-2.55,-2.5``  9000 a point
``--decoders fixed --seed 48 --bg1-esn0=``                        6000 a point
``--bg2-esn0=-2.7,-2.65,-2.6``
================================================================= ============

The fixed-point runs were summarized together by ``make perf`` with
``PERF_ARGS="--summary-only --decoders fixed
--bg1-esn0=-0.575,-0.55,-0.535,-0.525
--bg2-esn0=-2.7,-2.65,-2.6,-2.55,-2.5
--float-db bg1_z384_r13=-0.833/-0.835,bg2_z52_r15=-2.918/-2.924
--merge <batch files>"``. The floating-point values are the crossings and
fits of the floating-point points in the table. Runs that were cut short
are counted with the batches they had written. The run of seed 21
compared no block with ``gen_dec_ref.py``. The other runs compared 28
blocks with the reference read in sequence, and every one was equal. With
its residue reads the reference agreed on 25 of
them, and the other 3 differed in the converged flag only.

Convergence at the BG1 crossing
-------------------------------

The probe (``--probe``) decodes the same blocks with several settings and
records, at the end of every iteration, whether the hard decisions of all
columns satisfy every active check (a codeword), whether the block is in
error, and the terms of the stop rule. The table gives 300 BG1 blocks at
-0.55 dB, seed 50, from ``make perf`` with ``PERF_BLOCKS=300
PERF_BATCH=25 PERF_WORKERS=1`` and ``PERF_ARGS="--probe --rows
sum-product,offset-syndrome,core-early,proposed --seed 50
--bg1-esn0=-0.55 --bg2-esn0="``, and again with ``--rows
offset-syndrome,proposed`` and one of ``--alpha 0xFFFFFFFFFFFFFFFF``,
``--alpha 0xCCCCCCCCCCCCCCCC`` or ``--max-iter 10``.

=================== ====== ======= ====== ========= ========== ===================
setting             α code maximum errors converged mean       first codeword at
                           iter.                    iterations 6, 7, 8, 9, none
=================== ====== ======= ====== ========= ========== ===================
``sum-product``     \-     8       0      300       6.34       198, 102, 0, 0, 0
``offset-syndrome`` 14     8       4      258       7.71       0, 87, 171, \-, 42
``core-early``      14     8       4      160       7.99       \-
``proposed``        14     8       4      160       7.99       0, 87, 171, \-, 42
``offset-syndrome`` 15     8       4      283       7.52       0, 144, 139, \-, 17
``proposed``        15     8       4      175       7.99       0, 144, 139, \-, 17
``offset-syndrome`` 12     8       83     29        8.00       0, 1, 28, \-, 271
``proposed``        12     8       83     23        8.00       0, 1, 28, \-, 271
``offset-syndrome`` 14     10      0      272       7.94       0, 87, 171, 14, 28
``proposed``        14     10      0      300       8.49       0, 87, 171, 14, 28
=================== ====== ======= ====== ========= ========== ===================

The late convergence comes from the arithmetic and the limit of 8
iterations, and the stop rule adds one confirming pass to it. With the
zero-syndrome stop the fixed-point decoder finds its codeword in iteration
7 or 8, about one iteration after sum-product on the same blocks. Of the
42 blocks without a codeword after 8 iterations, 14 find one in iteration
9. The other 28 converge within 10 iterations and end correct, but their
hard decisions never satisfy every check, which only settled lanes whose
extension bits disagree with their rows can cause.

The stop rule needs an iteration in which no write flips a core sign, so
a codeword that first appears during the last iteration cannot be
accepted. Of the 136 correct blocks that end without converging, 113 hold
a codeword at the end of iteration 8 and converge in iteration 9 when 10
are allowed, and the other 23 converge in iteration 9 or 10. ``core-early`` and ``proposed`` converge the same number of
blocks, so the extension checks cost nothing here. With 10 iterations
every block converges, at 8.49 iterations on average, and the 4 block
errors of 8 iterations are gone.

The α code sets the speed. Code 15 finds a codeword by iteration 7 in 144
blocks against 87 with code 14 and converges 175 blocks against 160, with
the same errors, while code 12 leaves 83 blocks in error. On 3000 other
blocks at -0.55 dB (seed 56, ``PERF_BLOCKS=3000 PERF_WORKERS=3`` and
``PERF_ARGS="--probe --rows proposed --seed 56 --bg1-esn0=-0.55
--bg2-esn0="``, once more with ``--alpha 0xFFFFFFFFFFFFFFFF``) code 15
converged 1842 blocks against 1686 and failed 34 against 42. Of these, 24
failed with both codes, 18 with code 14 alone and 10 with code 15 alone,
which is within the spread of so few errors. The α table and the
arithmetic were not changed.

Running the study
-----------------

``make perf`` writes ``batches.jsonl`` (one line per batch), ``perf.txt``
and ``perf.json`` to ``PERF_OUT`` (default ``build/perf``) and fails when a
curve of a decoder in the run does not bracket BLER 10^-2. The variables are:

================ ========== ====================================================
variable         default    meaning
================ ========== ====================================================
``PERF_BLOCKS``  1000       blocks per Es/N0 point
``PERF_BATCH``   50         blocks per batch
``PERF_WORKERS`` 3          parallel processes
``PERF_OUT``     build/perf output folder
``PERF_ARGS``               further options of ``perf_study.py``
================ ========== ====================================================

The options of ``perf_study.py`` are:

====================== =====================================================
option                 meaning
====================== =====================================================
``--fixed``            fixed-point arithmetic, ``chapter``, ``core-early`` or
                       ``proposed``
``--decoders``         ``float``, ``fixed`` or both (default), to spend a run
                       on the points that bracket one curve
``--ladder``           run the settings of the study table on the same blocks
``--rows``             the settings of ``--ladder`` to run, all by default
``--alpha``,           α codes and thresholds for every setting, instead of
``--thresh``           each setting's own
``--bg1-esn0``,        the Es/N0 grids, in dB
``--bg2-esn0``
``--seed``             seed of the run, every batch has its own
``--summary-only``,    summarize the batches already written, adding other
``--merge``            runs' batch files
``--tune``             coordinate search of the α codes and thresholds on the
                       blocks of the grids, fixed-point errors only
``--check``            blocks per point compared with ``gen_dec_ref.py``
``--float-db``         floating-point crossing and fit per curve, as
                       ``curve=crossing/fit``, for a summary without
                       floating-point batches
``--probe``            trace the stop rule of every block for the ``--rows``
                       settings and write ``probe.txt``
====================== =====================================================

Decoder cycles
--------------

The decoder resolves its read conflicts by forwarding and residue update
(see the decoder chapter), so an iteration takes little more than one cycle
per edge. The sequencer's testbench counters give the cycles and the read
classes of every iteration, and the testbenches compare them, iteration by
iteration, with the cycle model of the reference model. The figures below
are for random blocks with four iterations and early termination off,
measured by ``make test ONLY=dec@paths`` (the decoder alone, an edge
presented in every cycle). ``make test ONLY=dec_paths`` runs the full
blocks as jobs through the schedule unit and gave the same counts.

====== ====== ====== ============================= ========== ====== ======= ========= ======= =======
graph  Zc     mode   stream                        cycles per limit  fresh   forwarded residue stalled
                                                   iteration
====== ====== ====== ============================= ========== ====== ======= ========= ======= =======
BG1    384    full   every layer                   350        395    296     7         13      0
BG1    16     full   every layer                   350               296     7         13      0
BG1    16     dual   every layer in both halves    350               296     7         13      0
BG1    16     dual   rows 8 to 45 in one half      350               297     6         13      1
BG2    384    full   every layer                   222        246    181     11        5       0
BG2    16     full   every layer                   222               181     11        5       0
BG2    16     dual   every layer in both halves    222               181     11        5       0
BG2    16     dual   rows 10 to 41 in one half     222               183     9         5       3
====== ====== ====== ============================= ========== ====== ======= ========= ======= =======

The read counts are per iteration and the same in every iteration. The
first iteration takes one cycle less, because it is counted from the first
issue rather than from the last issue of the iteration before. The classes
depend only on the schedule image and the layers of the stream, so the
lifting size changes none of the figures. In a pair whose stream holds
layers of one half only, a read that would take a write of such a layer
from the forward register stalls for one cycle instead.

Both limits are met. The cycles above the edge count (316 for BG1, 197 for
BG2) are spent holding the last edge of a layer for the write-order,
iteration and residue rules, two of them after the core layers.

Encode throughput
-----------------

A BG1 block at ``Zc = 384`` must be encoded and rate-matched in no more
cycles than the decoder takes for one such block at 8 iterations, so that
the downlink never limits the payload. The budget is 8 times 350 cycles,
2,800 cycles.

=================================================== ========== ===================================
figure                                              cycles     make target
=================================================== ========== ===================================
CRC attach of a block, no stalls                    83         ``make test ONLY=crcattach@perf``
CRC attach of a block, memory latency 100           183        ``make test ONLY=crcattach@latency``
encode and rate matching, BG1, E 25,344, Qm 2       1,815      ``make test ONLY=enc_chain@perf``
=================================================== ========== ===================================

The stages overlap across blocks except that the rate matcher takes one
block at a time, so a block costs at most the sum of the three rows, which
is within the budget. No top-level encode throughput has been measured.
The decoder's cycles per iteration with encode jobs running beside it are
given by ``make test ONLY=codec_mixed`` (349.16 against 349.91 alone for BG1
``Zc = 384``).
