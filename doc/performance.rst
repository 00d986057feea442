Decoding performance
====================

The error rate of the fixed-point decoder is measured against a
floating-point layered sum-product decoder. The target is a loss of at most
0.3 dB at a block error rate (BLER) of 10^-2 for BG1 Zc = 384 at rate 1/3
and for BG2 Zc = 52 at rate 1/5, QPSK over AWGN.

Study
-----

The study is ``dv/gen/perf_study.py``, run by ``make perf``
(``mk/perf.mk``). It is not part of the regression. Both decoders take the
layer order of the schedule image ``dv/tests/cases/sched/sched_image.hex``
and stop after at most 8 iterations.

================== ===========================================================
decoder            description
================== ===========================================================
floating point     layered sum-product in double precision on the exact bit
                   LLRs, exact check-node update, stop when the hard
                   decisions of all columns satisfy every check
fixed point        the decoder's Python reference ``dv/gen/gen_dec_ref.py``
                   as the model check compares it with the SystemVerilog
                   model: the arithmetic chapter with its residue reads, its
                   convergence decisions and the α table and thresholds of
                   the registers' reset values
================== ===========================================================

The reference decodes a batch of blocks side by side. Blocks that share
their active layers share one stream, and so one classification of every
read as fresh, forwarded, residue or stalled. A block leaves the batch when
it stops. Every block decoded alone gives the same result. This was
checked once against the earlier per-block code on 210 blocks of both
curves, with several α tables, iteration limits and early termination on
and off, and with extension columns cleared so that the active layers
differed. The per-block decode that writes
``dec_ref.txt`` for the model check is the same code, and the committed
decode cases gave unchanged results.

Information bits are random. Codewords come from py3gpp's encoder (for BG2
as sums of the codewords of the unit vectors, which its encoder gives once
per process), and every batch checks ``H c = 0`` and the systematic bits
of its first block. Rate matching at rv 0 with the full buffer is one
permutation, taken from py3gpp's rate matcher and checked against it on
the first block of every batch. QPSK symbols follow TS 38.211, section
5.1.3, and are checked against py3gpp's modulator. The channel adds
complex Gaussian noise at the given Es/N0, and the exact bit LLR of QPSK is
used. The fixed-point decoder gets ``round(LLR * 4)`` clamped to int8,
followed by the rate recovery of the rate recovery chapter, which
saturates every received value to 6 bits. The batched rate recovery is
checked against the reference's on the first block of every batch.

========================= =================== ===================
setting                   BG1 Zc = 384        BG2 Zc = 52
========================= =================== ===================
K, E, rate                8448, 25344, 1/3    520, 2600, 1/5
maximum iterations        8                   8
early termination         on                  on
LLR scale                 4 steps per unit    4 steps per unit
========================= =================== ===================

A block is in error when any information bit differs, so a block that
converged with errors counts as an error, and a correct block that did not
converge does not. Each Es/N0 point has its own seeds. The first round
decodes 1,000 blocks at every point of the grid with both decoders. Each
later round adds 1,000 blocks, for each decoder, at the two points that
bracket its BLER of 10^-2 while either holds fewer than 100 of its errors,
or at every point while the curve has no bracket. A point stops at 40,000
blocks. The crossing is interpolated linearly in log10(BLER) between the
two bracketing points, and as a check a straight line is fitted to
log10(BLER) over the points with BLER between 0 and 0.3. The gap is the
difference of the two Es/N0 values. Eb/N0 is Es/N0 - 10 log10(2 R), with
R = K / E, so the gap is the same on both scales.

The 95 % interval of a crossing is found by a parametric bootstrap. The
error count of every point is drawn 4,000 times from a binomial
distribution with the point's block count and measured rate, the crossing
is computed again from each draw, and the 2.5 % and 97.5 % quantiles are
taken. The interval of the gap takes the differences of independent draws
of the two curves. The two decoders share only the first 1,000 blocks of
each point, so the draws are taken as independent.

The decoder as built
--------------------

``make perf-rtl``, which ``make perf`` runs first, shows on a few blocks of
the study that the study's fixed-point decoder and the RTL decode alike.
It writes three blocks of each of four points as decode cases (one block a
case, rv 0, full buffer, 8 iterations, early termination on) with the
reference's iteration count, converged flag, failed checks and hard
decisions. It then runs two tests of the regression on that folder with
``+cases=``: the model check (``model_check@perf``), which compares the
SystemVerilog model with the reference's results, and the decoder
testbench (``dec@perf``), which decodes every case in the RTL decoder
(``mnc_dec``: sequencer, datapath and shifter, fed with the edges of the
schedule image) and compares the iterations, the converged flag and every
hard decision with the model. A
last step reads the testbench log and compares each block's iterations and
converged flag with the reference's. Any difference, a missing block or a
failed test stops the target. The cases are low-SNR stress cases
(``decodes 0``), so a block in error is compared but not flagged.

====== ======== ====== =========== ========== ========= ===========
curve  Es/N0    blocks iterations  converged  blocks in equal in
       dB                                     error     the RTL
====== ======== ====== =========== ========== ========= ===========
BG1    -0.80    3      8, 8, 8     0 of 3     1         yes
BG1    -0.56    3      8, 8, 8     2 of 3     0         yes
BG2    -2.95    3      8, 8, 8     2 of 3     1         yes
BG2    -2.60    3      6, 8, 6     3 of 3     0         yes
====== ======== ====== =========== ========== ========= ===========

The table is of the decoder with one fractional bit and the tuned α
table. Every layer of these blocks is active, so every iteration takes the
residue reads of the decoder cycle table below (13 for BG1, 5 for BG2).
The decoder testbench took 348 s of wall time and 68 s of CPU time on a
loaded machine.

Results
-------

The decoder as built has one fractional bit, 9-bit ``P`` and ``Q``, 6-bit
message magnitudes, an offset of 2 and the tuned α table of the search
below. Its figures come from the acceptance run, whose command was fixed
before it ran and which was run once, with seed 8801, which no training
run used (see the acceptance run below). It decoded 1,140 batches of 100
blocks in 2,485 s with three processes on a shared machine. The
floating-point curves were measured in the same run, on the same
blocks at every point where both decoders ran. Both decoders stop after at
most 8 iterations.

=========================== =================== =================== =================== ===========
curve                       floating point      fixed point         gap                 gap (fit)
                            Es/N0 (Eb/N0) dB    Es/N0 (Eb/N0) dB    and 95 % interval
=========================== =================== =================== =================== ===========
BG1 Zc = 384, rate 1/3      -0.833 (0.928)      -0.585 (1.176)      0.249 dB            0.255 dB
                            -0.842 to -0.828    -0.591 to -0.577    0.240 to 0.260
BG2 Zc = 52, rate 1/5       -2.909 (1.070)      -2.647 (1.333)      0.262 dB            0.275 dB
                            -2.931 to -2.893    -2.671 to -2.632    0.230 to 0.289
=========================== =================== =================== =================== ===========

The target of 0.3 dB is met on both graphs, and the upper ends of both
intervals lie below it. The points that bracket each crossing are these:

====== ========== ======== ======= ======== ========== ========== ==========
curve  decoder    Es/N0    blocks  errors   mean       converged  right, not
                  dB                        iterations            converged
====== ========== ======== ======= ======== ========== ========== ==========
BG1    float      -0.84    9000    106      7.42       8841       53
BG1    float      -0.80    23000   103      7.26       22839      58
BG1    fixed      -0.60    8000    115      7.99       4375       3510
BG1    fixed      -0.58    12000   108      7.98       7367       4525
BG2    float      -2.95    8000    110      5.81       7874       16
BG2    float      -2.85    16000   101      5.59       15882      17
BG2    fixed      -2.65    11000   113      6.66       10553      334
BG2    fixed      -2.60    15000   101      6.55       14566      333
====== ========== ======== ======= ======== ========== ========== ==========

Near its crossing the BG1 fixed-point decoder still runs to the maximum
iteration count in nearly every block, and over a third of its correct
blocks end without converging, as without the fractional bit. The
floating-point crossings lie within 0.02 dB of those of the run below.

Without the fractional bit
~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below are from one run of the study with the options of
``make perf PERF_WORKERS=2`` (seed 1, grids -0.88 to -0.48 dB for BG1 and
-3.05 to -2.4 dB for BG2) on the decoder without the fractional bit: 8-bit
``P``, 5-bit message magnitudes, an offset of 1 and α code 14 in every
class and bin, with thresholds 8, 32 and 96. It decoded 2,480 batches of
50 blocks in 3,003 s with two processes on a shared machine. The training
runs of the sections below take their gaps against its floating-point
crossings.

=========================== =================== =================== =================== ===========
curve                       floating point      fixed point         gap                 gap (fit)
                            Es/N0 (Eb/N0) dB    Es/N0 (Eb/N0) dB    and 95 % interval
=========================== =================== =================== =================== ===========
BG1 Zc = 384, rate 1/3      -0.836 (0.924)      -0.547 (1.214)      0.290 dB            0.288 dB
                            -0.844 to -0.831    -0.555 to -0.541    0.280 to 0.299
BG2 Zc = 52, rate 1/5       -2.924 (1.056)      -2.563 (1.417)      0.361 dB            0.349 dB
                            -2.950 to -2.907    -2.589 to -2.545    0.330 to 0.392
=========================== =================== =================== =================== ===========

The target was met on BG1 and missed on BG2 by 0.06 dB. The points that
bracketed each crossing were these:

====== ========== ======== ======= ======== ========== ========== ==========
curve  decoder    Es/N0    blocks  errors   mean       converged  right, not
                  dB                        iterations            converged
====== ========== ======== ======= ======== ========== ========== ==========
BG1    float      -0.84    10000   109      7.42       9842       49
BG1    float      -0.80    25000   102      7.26       24841      57
BG1    fixed      -0.56    8000    108      7.99       4211       3681
BG1    fixed      -0.52    19000   103      7.98       12796      6101
BG2    float      -2.95    9000    110      5.81       8864       26
BG2    float      -2.85    18000   103      5.58       17881      16
BG2    fixed      -2.60    8000    104      6.81       7524       372
BG2    fixed      -2.50    16000   103      6.60       15516      381
====== ========== ======== ======= ======== ========== ========== ==========

No block of either decoder converged with errors in that run.

Closing the BG2 gap
-------------------

Five changes of the arithmetic were tried on BG2. Each was searched on
training blocks (seed 101, 6,000 blocks at each of -2.7 and -2.6 dB, all
variants decoding the same blocks, ``make perf`` with ``PERF_ARGS="--seed
101 --decoders fixed --bg1-esn0= --bg2-esn0=-2.7,-2.6 --blocks 6000
--max-blocks 6000 --variants ..."`` and ``PERF_BATCH=100``). The best
setting of each was then measured on other blocks (seed 301, grid -2.8 to
-2.4 dB, rounds of 2,000 blocks with ``--blocks 2000``, ``PERF_BATCH=250``).
Its gap is taken against the floating-point crossing of the results above
(seed 1). The block errors of the training blocks were:

========== ================================================= ====== ====== ======
change     spec                                              -2.7   -2.6   total
========== ================================================= ====== ====== ======
reset      \-                                                175    68     243
degree     ``deg3=13``                                       216    83     299
degree     ``deg3=15``                                       182    74     256
degree     ``deg4=13``                                       200    76     276
degree     ``deg4=15``                                       185    77     262
degree     ``deg5=13``                                       177    68     245
degree     ``deg5=15``                                       185    79     264
degree     ``deg6=13``                                       185    64     249
degree     ``deg6=15``                                       185    70     255
degree     ``deg3=15,deg4=15``                               197    76     273
offset     ``offset=0,code=11``                              255    119    374
offset     ``offset=0,code=12``                              261    122    383
offset     ``offset=2,code=15``                              1404   773    2177
resolution ``shift=5,code=27``                               220    91     311
resolution ``shift=5,code=29``                               175    68     243
resolution ``shift=5,code=30``                               171    79     250
widths     ``mag=63``                                        174    68     242
widths     ``soft=255``                                      175    68     243
widths     ``mag=63,soft=255``                               174    68     242
fraction   ``scale=8,channel=63``                            376    223    599
fraction   ``scale=8,channel=63,mag=63,soft=255,offset=1``   305    161    466
fraction   ``scale=8,channel=63,mag=63,soft=255,offset=2``   121    50     171
fraction   ``scale=8,channel=63,mag=63,soft=255,offset=3``   193    74     267
========== ================================================= ====== ====== ======

The fractional bit was also tried on other training blocks of the same
seed (``PERF_BATCH=200``, 6,000 blocks at -2.7 dB and 1,600 at -2.6 dB,
where the run was stopped), against 179 and 17 errors of the reset
arithmetic:

======================================================== ====== ======
spec                                                     -2.7   -2.6
======================================================== ====== ======
``frac=1,mag=63,soft=255,offset=2``                      129    12
``frac=1,mag=63,soft=127,offset=2``                      130    12
``frac=1,mag=63,soft=255,offset=1``                      354    63
``frac=1,mag=63,soft=255,offset=3``                      193    21
``frac=1,mag=63,soft=255,offset=2,code=13``              153    8
``frac=1,mag=63,soft=255,offset=2,code=15``              214    20
``frac=1,mag=63,soft=255,offset=3,code=15``              150    17
``frac=1,mag=31,soft=255,offset=2``                      205    25
``scale=8,channel=63,mag=63,soft=255,offset=2,code=13``  149    12
``scale=8,channel=63,mag=63,soft=255,offset=2,code=15``  202    28
======================================================== ====== ======

Two fractional bits, and one with the other terms, were then tried on the
blocks of the first table, against 175 and 68 errors of the reset
arithmetic:

======================================================== ====== ====== ======
spec                                                     -2.7   -2.6   total
======================================================== ====== ====== ======
``frac=1,mag=63,soft=127,offset=2``                      129    53     182
``frac=1,mag=63,soft=127,offset=2,deg3=15``              126    51     177
``frac=1,mag=63,soft=127,offset=2,deg4=13``              144    51     195
``frac=1,mag=63,soft=127,offset=2,shift=5,code=27``      128    49     177
``frac=1,mag=63,soft=127,offset=2,shift=5,code=29``      155    86     241
``frac=2,mag=127,soft=255,offset=3``                     223    102    325
``frac=2,mag=127,soft=255,offset=4``                     131    52     183
``frac=2,mag=127,soft=255,offset=5``                     114    45     159
``frac=2,mag=127,soft=255,offset=6``                     154    53     207
``frac=2,mag=127,soft=255,offset=7``                     273    121    394
``frac=2,mag=127,soft=255,offset=5,code=13``             206    77     283
``frac=2,mag=127,soft=255,offset=5,code=15``             176    107    283
``frac=2,mag=127,soft=255,offset=6,code=15``             136    76     212
``frac=2,mag=127,soft=511,offset=4``                     128    51     179
``frac=2,mag=127,soft=127,offset=5``                     5762   5802   11564
``frac=1,mag=63,soft=127,offset=2,shift=5,code=26``      155    49     204
``frac=1,mag=63,soft=127,offset=3,shift=5,code=27``      314    153    467
``frac=1,mag=63,soft=127,offset=3,shift=5,code=29``      167    66     233
``frac=2,mag=127,soft=255,offset=4,shift=5,code=27``     122    44     166
``frac=2,mag=127,soft=255,offset=5,shift=5,code=27``     151    55     206
``frac=2,mag=127,soft=255,offset=5,shift=5,code=29``     123    52     175
``frac=2,mag=127,soft=255,offset=6,shift=5,code=27``     246    103    349
======================================================== ====== ====== ======

The gaps on the test blocks were:

========== =================================================== =============== ================= =====================
change     spec                                                fixed point     gap and 95 %      errors at the
                                                               Es/N0 dB        interval, dB      bracketing points
========== =================================================== =============== ================= =====================
reset      \-                                                  -2.555          0.369             116 in 8000,
                                                                               (0.344 to 0.397)  102 in 16000
degree     ``deg5=13``                                         -2.553          0.371             114 in 8000,
                                                                               (0.345 to 0.402)  108 in 16000
offset     ``offset=0,code=11``                                -2.489          0.434             111 in 10000,
                                                                               (0.409 to 0.464)  101 in 24000
resolution ``shift=5,code=29``                                 -2.557          0.366             111 in 8000,
                                                                               (0.339 to 0.396)  103 in 16000
widths     ``mag=63,soft=255``                                 -2.555          0.369             117 in 8000,
                                                                               (0.345 to 0.398)  101 in 16000
fraction   ``frac=1,mag=63,soft=127,offset=2``                 -2.598          0.326             102 in 10000,
                                                                               (0.300 to 0.356)  107 in 24000
fraction   ``frac=1,mag=63,soft=255,offset=2``                 -2.604          0.319             100 in 4000,
                                                                               (0.296 to 0.350)  115 in 12000
fraction   ``scale=8,channel=63,mag=63,soft=255,offset=2``     -2.608          0.315             140 in 6000,
                                                                               (0.291 to 0.347)  111 in 12000
fraction   ``frac=1,mag=63,soft=127,offset=2,shift=5,code=27`` -2.616          0.307             126 in 6000,
                                                                               (0.284 to 0.339)  121 in 14000
fraction   ``frac=2,mag=127,soft=255,offset=5``                -2.623          0.300             106 in 6000,
                                                                               (0.275 to 0.333)  118 in 14000
fraction   ``frac=2,mag=127,soft=511,offset=5``                -2.623          0.300             115 in 6000,
                                                                               (0.277 to 0.332)  115 in 14000
========== =================================================== =============== ================= =====================

The names of the first column stand for the five changes: ``degree``
gives BG2's extension rows of one degree (3 to 6) an α class of their own,
``offset`` changes the offset term that follows the normalization,
``resolution`` takes α in steps of 1/32, because the register already holds
α in sixteenths (codes 0 to 15, meaning ``a/16``), ``widths`` widens the
message magnitude to 6 bits or ``Q`` and ``P`` to 9 bits, and ``fraction``
adds a fractional bit to the received values.

Only the fractional bits gain. α classes by row degree, other offsets, α
in thirty-seconds and wider messages or ``P`` alone leave the gap where it
was, within the spread of the runs, or make it larger. The α classes
would also need degree classes in the schedule image that BG1 does not
share, because the α table has four classes for both base graphs. No
register value gained, so the register values stay. With one fractional bit the
gap on the test blocks fell from 0.369 to 0.326 dB with ``P`` kept at 8
bits, to 0.315 to 0.319 dB with ``P`` at 9 bits, and to 0.307 dB with α
in steps of 1/32 as well. Two fractional bits gave 0.300 dB (0.3005 dB
unrounded with a 9-bit ``P``, 0.3003 dB with a 10-bit ``P``, interval
0.277 to 0.332 dB), at the target but not below it by the accuracy of the
crossing.

A fractional bit that keeps the width of ``P`` halves its range in LLR
units, which BG1 does not bear. The variants were run on BG1 on 3,000
blocks at each of -0.56 and -0.52 dB (seed 301, ``--decoders fixed
--bg2-esn0= --bg1-esn0=-0.56,-0.52 --blocks 3000 --max-blocks 3000``):

================================================== ============ ============
spec                                               errors at    errors at
                                                   -0.56 dB     -0.52 dB
================================================== ============ ============
\-  (reset arithmetic)                             65           18
``frac=1,mag=63,soft=127,offset=2``                49           56
``frac=1,mag=63,soft=255,offset=2``                32           11
``frac=2,mag=127,soft=255,offset=5``               29           32
``frac=2,mag=127,soft=511,offset=5``               21           5
================================================== ============ ============

With ``P`` at 8 and 9 bits the error rate of one and two fractional bits
stops falling between the two points, while with ``P`` and ``Q`` as wide as
the LLR range needs, two fractional bits fail less than a third of the
blocks that the reset arithmetic fails. No BG1 crossing was measured with
them.

The fractional bits are a datapath change and were not made in the RTL.
For the best setting (``frac=2,mag=127,soft=511,offset=5``) rate recovery
keeps its 6-bit saturation and the decoder multiplies every received
value by 4 as it loads the channel slot. ``P`` and ``Q`` grow to 10 bits
(``[-511, 511]``, the same range in LLR units as now), the check-node
record holds 7-bit magnitudes ``n1`` and ``n2`` instead of 5 bits (4 bits
more per lane and layer), the minimum search and the normalization work on
7 bits, the offset becomes 5, and the settled-lane test compares with
``max(((127 * a) >> 4) - 5, 0)``. A residue ``R`` then lies in
``[-228, 228]`` and needs 9 bits instead of 7, and the sum of a write by
residue lies in ``[-853, 853]`` before its saturation. The α codes and
thresholds stay as they are. The wider words add to the decoder's memories
(two bits per lane and column of ``P``) and to its paths, whose timing is
already short of 64 MHz (see the known issues). The 7-bit channel
(``scale=8,channel=63``) gave the same gain as one fractional bit but needs
a wider channel saturation than the 6 bits of the specification.

Search with fractional bits
---------------------------

The α table, its thresholds and the offset were then searched on BG2
training blocks around the two arithmetics with fractional bits that
gained above, ``frac=2,mag=127,soft=511,offset=5`` (two fractional bits,
7-bit message magnitudes, 10-bit ``P`` and ``Q``) and
``frac=1,mag=63,soft=255,offset=2`` (one fractional bit, 6-bit
magnitudes, 9-bit ``P`` and ``Q``). In BG2, degree class 0 holds the rows
of degree 3 and 4, class 1 those of degree 5 and 6 and class 2 the core
rows of degree 8 and 10. Class 3 holds only the core rows of BG1 (degree
19), whose class 2 holds its rows of degree 7 to 10. The bin of an
iteration is 3 in the first iteration and afterwards counts the
thresholds that the failed lanes of the iteration before reach, so bins 0
and 1 serve the iterations close to convergence.

Every variant of a round decoded the same blocks. A variant's spec gives
``frac``, ``mag``, ``soft`` and ``offset``, and an ``alpha`` or ``thresh``
term where its table or thresholds differ from the ``--alpha
0xEEEEEEEEEEEEEEEE --thresh 0x602008`` of the command (code 14 everywhere,
thresholds 8, 32 and 96). The tables give both in the layout of these
options, and their rows with ``frac`` 2 have ``mag=127,soft=511`` and
those with ``frac`` 1 have ``mag=63,soft=255``. The last two columns give the blocks in error under the variant
and not under the first row of its arithmetic, and the reverse. When two
settings fail at the same rate, the difference of these two counts has a
spread of the square root of their sum, and a change was taken only when
the difference was about three times that or more.

The first round changed one class or one bin by one code (seed 7101,
6,000 blocks at each of -2.7 and -2.6 dB):

.. code-block:: sh

   make perf-study PERF_OUT=build/perf_r1 PERF_BLOCKS=6000 PERF_BATCH=200 PERF_WORKERS=3 \
     PERF_ARGS='--seed 7101 --decoders= --alpha 0xEEEEEEEEEEEEEEEE --thresh 0x602008 \
     --bg1-esn0= --bg2-esn0=-2.7,-2.6 --max-blocks 6000 --variants "..."'

==== ====== ====================== ============ ==== ==== ===== ==== =========
frac offset α table                thresholds   -2.7 -2.6 total only only in
                                                                here the first
==== ====== ====================== ============ ==== ==== ===== ==== =========
2    5      ``0xEEEEEEEEEEEEEEEE`` ``0x602008`` 117  59   176   0    0
2    5      ``0xEEEEEEEEEEEEDDDD`` ``0x602008`` 170  81   251   111  36
2    5      ``0xEEEEEEEEEEEEFFFF`` ``0x602008`` 119  53   172   49   53
2    5      ``0xEEEEEEEEDDDDEEEE`` ``0x602008`` 113  58   171   44   49
2    5      ``0xEEEEEEEEFFFFEEEE`` ``0x602008`` 138  77   215   74   35
2    5      ``0xEEEEDDDDEEEEEEEE`` ``0x602008`` 133  67   200   55   31
2    5      ``0xEEEEFFFFEEEEEEEE`` ``0x602008`` 134  65   199   52   29
2    5      ``0xEEEDEEEDEEEDEEED`` ``0x602008`` 135  74   209   35   2
2    5      ``0xEEEFEEEFEEEFEEEF`` ``0x602008`` 106  53   159   1    18
2    5      ``0xEEDEEEDEEEDEEEDE`` ``0x602008`` 182  89   271   95   0
2    5      ``0xEEFEEEFEEEFEEEFE`` ``0x602008`` 106  52   158   6    24
2    5      ``0xEDEEEDEEEDEEEDEE`` ``0x602008`` 122  58   180   47   43
2    5      ``0xEFEEEFEEEFEEEFEE`` ``0x602008`` 161  85   246   91   21
2    5      ``0xDEEEDEEEDEEEDEEE`` ``0x602008`` 105  56   161   46   61
2    5      ``0xFEEEFEEEFEEEFEEE`` ``0x602008`` 127  65   192   63   47
1    2      ``0xEEEEEEEEEEEEEEEE`` ``0x602008`` 133  61   194   0    0
1    2      ``0xEEEEEEEEEEEEDDDD`` ``0x602008`` 163  83   246   101  49
1    2      ``0xEEEEEEEEEEEEFFFF`` ``0x602008`` 153  79   232   89   51
1    2      ``0xEEEEEEEEDDDDEEEE`` ``0x602008`` 120  55   175   49   68
1    2      ``0xEEEEEEEEFFFFEEEE`` ``0x602008`` 182  96   278   126  42
1    2      ``0xEEEEDDDDEEEEEEEE`` ``0x602008`` 137  72   209   62   47
1    2      ``0xEEEEFFFFEEEEEEEE`` ``0x602008`` 146  78   224   69   39
1    2      ``0xEEEDEEEDEEEDEEED`` ``0x602008`` 152  74   226   32   0
1    2      ``0xEEEFEEEFEEEFEEEF`` ``0x602008`` 125  55   180   1    15
1    2      ``0xEEDEEEDEEEDEEEDE`` ``0x602008`` 179  88   267   77   4
1    2      ``0xEEFEEEFEEEFEEEFE`` ``0x602008`` 129  62   191   11   14
1    2      ``0xEDEEEDEEEDEEEDEE`` ``0x602008`` 118  53   171   45   68
1    2      ``0xEFEEEFEEEFEEEFEE`` ``0x602008`` 198  108  306   140  28
1    2      ``0xDEEEDEEEDEEEDEEE`` ``0x602008`` 107  53   160   38   72
1    2      ``0xFEEEFEEEFEEEFEEE`` ``0x602008`` 154  77   231   88   51
==== ====== ====================== ============ ==== ==== ===== ==== =========

In the first round the bin thresholds could not act, because every bin
held the same code. Their twelve variants (``T0`` of 4 or 16, ``T1`` of 24
or 48, ``T2`` of 64 or 128) decoded every block as the first row and are
left out of the table. Class 0 at code 13, bin 1 at 13 and bin 2 at 15
lose with both arithmetics. Bin 0 at 15 gains with both (18 and 15 blocks
against 1), bin 1 at 15 with two fractional bits (24 against 6), and bin 3
at 13 with one fractional bit (72 against 38). The other changes are
within the spread or lose.

The second round combined these gains (seed 7102, 6,000 blocks at -2.7 dB,
with ``--bg2-esn0=-2.7`` in the same command and the variants of the
table). Its run was stopped for time after the point at -2.7 dB. Bins 0
and 1 at 15 with bin 3 at 13 give table ``0xDEFFDEFFDEFFDEFF``, and the
rows after it change that table:

==== ====== ====================== ============ ==== ==== =========
frac offset α table                thresholds   -2.7 only only in
                                                     here the first
==== ====== ====================== ============ ==== ==== =========
2    5      ``0xEEEEEEEEEEEEEEEE`` ``0x602008`` 108  0    0
2    5      ``0xEEFFEEFFEEFFEEFF`` ``0x602008`` 97   4    15
2    5      ``0xDEFFDEFFDEFFDEFF`` ``0x602008`` 95   27   40
2    5      ``0xDDFFDDFFDDFFDDFF`` ``0x602008`` 95   24   37
2    5      ``0xCEFFCEFFCEFFCEFF`` ``0x602008`` 77   18   49
2    5      ``0xDEEFDEEFDEEFDEEF`` ``0x602008`` 108  32   32
2    5      ``0xDEFFDEFFCDEEDEFF`` ``0x602008`` 80   15   43
2    4      ``0xDEFFDEFFDEFFDEFF`` ``0x602008`` 115  41   34
2    6      ``0xDEFFDEFFDEFFDEFF`` ``0x602008`` 106  33   35
2    5      ``0xDEFFDEFFDEFFDEFF`` ``0x602004`` 95   27   40
2    5      ``0xDEFFDEFFDEFFDEFF`` ``0x602010`` 95   27   40
2    5      ``0xDEFFDEFFDEFFDEFF`` ``0x601808`` 100  29   37
2    5      ``0xDEFFDEFFDEFFDEFF`` ``0x603008`` 99   31   40
2    5      ``0xDEFFDEFFDEFFDEFF`` ``0x402008`` 80   19   47
2    5      ``0xDEFFDEFFDEFFDEFF`` ``0x802008`` 95   27   40
1    2      ``0xEEEEEEEEEEEEEEEE`` ``0x602008`` 138  0    0
1    2      ``0xEEFFEEFFEEFFEEFF`` ``0x602008`` 123  5    20
1    2      ``0xDEFFDEFFDEFFDEFF`` ``0x602008`` 111  33   60
1    2      ``0xDDFFDDFFDDFFDDFF`` ``0x602008`` 88   24   74
1    2      ``0xCEFFCEFFCEFFCEFF`` ``0x602008`` 99   24   63
1    2      ``0xDEEFDEEFDEEFDEEF`` ``0x602008`` 120  34   52
1    2      ``0xDEFFDEFFCDEEDEFF`` ``0x602008`` 79   19   78
1    1      ``0xDEFFDEFFDEFFDEFF`` ``0x602008`` 301  181  18
1    3      ``0xDEFFDEFFDEFFDEFF`` ``0x602008`` 139  54   53
1    2      ``0xDEFFDEFFDEFFDEFF`` ``0x602004`` 111  33   60
1    2      ``0xDEFFDEFFDEFFDEFF`` ``0x602010`` 111  33   60
1    2      ``0xDEFFDEFFDEFFDEFF`` ``0x601808`` 112  33   59
1    2      ``0xDEFFDEFFDEFFDEFF`` ``0x603008`` 125  37   50
1    2      ``0xDEFFDEFFDEFFDEFF`` ``0x402008`` 90   25   73
1    2      ``0xDEFFDEFFDEFFDEFF`` ``0x802008`` 111  33   60
==== ====== ====================== ============ ==== ==== =========

Three tables gain well beyond the spread with two fractional bits: bin 3
at 12 (``0xCEFFCEFFCEFFCEFF``, 49 blocks against 18), class 1 one code
lower in every bin (``0xDEFFDEFFCDEEDEFF``, 43 against 15) and ``T2`` at
64 with table ``0xDEFFDEFFDEFFDEFF`` (47 against 19). With one fractional
bit the same class 1 table gains most (78 against 19), and with it one
fractional bit fails as few blocks as two (79 and 80 errors on the same
blocks, against 138 and 108 with code 14 everywhere). ``T0`` cannot act
while bins 0 and 1 share a code, ``T1`` at 24 or 48 and ``T2`` at 128 gain
nothing, and the offsets one step either side of 5 and of 2 lose or stay
within the spread, so thresholds 8, 32 and 96 and offsets 5 and 2 stay.

α in steps of 1/32 (``shift=5``) was not searched by class or bin. With
one code in every bin it gained nothing with two fractional bits (the
tables above), and it changes the register format. Bins 0 and 1 hold
the largest 4-bit code, so a finer or larger α there is the one change
that this search leaves open.

Crossings on training blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The crossing of the best tables was measured on other training blocks,
with rounds of 2,000 blocks on BG2 and at least 100 block errors at both
bracketing points. The gap is taken against the floating-point crossing of
the results above (seed 1), whose bracketing points (110 errors in 9,000
blocks at -2.95 dB and 103 in 18,000 at -2.85 dB for BG2, 109 in 10,000 at
-0.84 dB and 102 in 25,000 at -0.80 dB for BG1) enter the summary with
``--float-points``. Its interval from these two points alone is -2.945 to
-2.908 dB for BG2 and -0.840 to -0.831 dB for BG1, close to the intervals
of the full curves.

BG2 ran with seed 7202 on six variants (stopped after the first round and
part of the second, for time) and then with seed 7204 on the three best
ones, counting the blocks of the first run:

.. code-block:: sh

   make perf-study PERF_OUT=build/perf_x2 PERF_BLOCKS=2000 PERF_BATCH=200 PERF_WORKERS=1 \
     PERF_ARGS='--seed 7202 --decoders= --bg1-esn0= --bg2-esn0=-2.8,-2.75,-2.7,-2.65,-2.6,-2.55 \
     --variants "..."'
   make perf-study PERF_OUT=build/perf_z2 PERF_BLOCKS=2000 PERF_BATCH=200 PERF_WORKERS=1 \
     PERF_ARGS='--seed 7204 --decoders= --bg1-esn0= --bg2-esn0=-2.8,-2.75,-2.7,-2.65,-2.6,-2.55 \
     --merge build/perf_x2/batches.jsonl --variants "..."'
   make perf-study PERF_OUT=build/perf_z2 PERF_ARGS='--summary-only --decoders= --bg1-esn0= \
     --bg2-esn0=-2.8,-2.75,-2.7,-2.65,-2.6,-2.55 --merge build/perf_x2/batches.jsonl \
     --float-points "bg2_z52_r15=-2.95:110/9000,-2.85:103/18000"'

BG1 ran one variant, the one chosen below. A first run (seed 7201, 1,000
blocks at each of -0.70 to -0.54 dB in steps of 0.04 dB, stopped after the
first round) placed the crossing between -0.62 and -0.54 dB. The crossing
was then measured with seed 7203 on a grid of -0.60, -0.58 and -0.56 dB in
rounds of 2,000 blocks, and, to finish in time, with seed 7205 in rounds
of 1,000 blocks at the same points beside it, each run counting the blocks
of the other that it had read at its start:

.. code-block:: sh

   make perf-study PERF_OUT=build/perf_y1 PERF_BLOCKS=2000 PERF_BATCH=100 PERF_WORKERS=2 \
     PERF_ARGS='--seed 7203 --decoders= --bg2-esn0= --bg1-esn0=-0.6,-0.58,-0.56 --variants "..."'
   make perf-study PERF_OUT=build/perf_y2 PERF_BLOCKS=1000 PERF_BATCH=100 PERF_WORKERS=1 \
     PERF_ARGS='--seed 7205 --decoders= --bg2-esn0= --bg1-esn0=-0.6,-0.58,-0.56 \
     --merge build/perf_y1/batches.jsonl --variants "..."'
   make perf-study PERF_OUT=build/perf_y1 PERF_ARGS='--summary-only --decoders= --bg2-esn0= \
     --bg1-esn0=-0.6,-0.58,-0.56 --merge build/perf_y2/batches.jsonl \
     --float-points "bg1_z384_r13=-0.84:109/10000,-0.8:102/25000"'

All specs of the table have thresholds ``0x602008``:

===== ============================================================= =========== ================ ================ =================
curve spec                                                          fixed point interval         gap and 95 %     errors at the
                                                                    Es/N0 dB    dB               interval, dB     bracketing points
===== ============================================================= =========== ================ ================ =================
BG2   ``frac=2,mag=127,soft=511,offset=5,alpha=0xEEEEEEEEEEEEEEEE`` -2.609      -2.634 to -2.584 0.315            42 in 2600,
                                                                                                 (0.284 to 0.347) 18 in 2000
BG2   ``frac=2,mag=127,soft=511,offset=5,alpha=0xCEFFCEFFCEFFCEFF`` -2.661      -2.702 to -2.641 0.263            119 in 10000,
                                                                                                 (0.221 to 0.294) 101 in 10600
BG2   ``frac=2,mag=127,soft=511,offset=5,alpha=0xDEFFDEFFCDEEDEFF`` -2.662      -2.677 to -2.646 0.261            114 in 8000,
                                                                                                 (0.239 to 0.288) 112 in 12600
BG2   ``frac=1,mag=63,soft=255,offset=2,alpha=0xDEFFDEFFCDEEDEFF``  -2.659      -2.670 to -2.646 0.265            103 in 6000,
                                                                                                 (0.244 to 0.290) 112 in 12600
BG1   ``frac=1,mag=63,soft=255,offset=2,alpha=0xDEFFDEFFCDEEDEFF``  -0.586      -0.590 to -0.580 0.251            159 in 10000,
                                                                                                 (0.244 to 0.257) 104 in 12500
===== ============================================================= =========== ================ ================ =================

The first row, code 14 everywhere, stopped short of 100 errors and is
given for comparison. Its interval holds the 0.300 dB of the same
arithmetic on the blocks of seed 301. Each tuned table gains about 0.05 dB on it, and
the three tuned BG2 rows lie within 0.004 dB of each other, so one
fractional bit with the tuned table does as well as two. ``T2`` at 64 with
table ``0xDEFFDEFFCDEEDEFF`` gave 0.274 dB with both arithmetics, but on
the 2,000 to 2,600 blocks of the first run only.

On BG1, two fractional bits with the same table were only compared on the
same blocks (seed 7206, 2,000 blocks at each of -0.60 and -0.58 dB, ``make
perf-study PERF_OUT=build/perf_c1 PERF_BLOCKS=2000 PERF_BATCH=100
PERF_ARGS='--seed 7206 --decoders= --bg2-esn0= --bg1-esn0=-0.6,-0.58
--max-blocks 2000 --variants "..."'``). One fractional bit failed 29 and 10
blocks, two failed 34 and 9, and 19 blocks failed under two alone against
15 under one alone, which is within the spread. At its lower bracketing point on BG1 the
chosen arithmetic still runs to 7.99 iterations on average, and 4,380 of
its 10,000 blocks end correct without converging, much as the chapter's
arithmetic does at its own crossing (see the results).

Memory cost
~~~~~~~~~~~

The decoder's four memories grow with the widths of the arithmetic. The
table gives bits per lane: a ``P`` value, a Q FIFO entry (the value and
two bits), a check-node record (two magnitudes and a 5-bit index) and a
residue element (a magnitude and three bits).

==================================== ====== ============ ====== ======= ===== =====
arithmetic                           ``P``  Q FIFO entry record residue sum   added
==================================== ====== ============ ====== ======= ===== =====
chapter (``mag=31,soft=127``)        8      10           15     8       41    0
``frac=1,mag=63,soft=255``           9      11           17     9       46    5
``frac=2,mag=127,soft=511``          10     12           19     10      51    10
==================================== ====== ============ ====== ======= ===== =====

Choice
~~~~~~

The proposed arithmetic is one fractional bit with 6-bit message
magnitudes, 9-bit ``P`` and ``Q``, an offset of 2, α table
``0xDEFFDEFFCDEEDEFF`` and thresholds 8, 32 and 96
(``frac=1,mag=63,soft=255,offset=2,alpha=0xDEFFDEFFCDEEDEFF,thresh=0x602008``).
It is the smallest arithmetic of the search whose training gap lies
clearly below 0.3 dB: 0.265 dB on BG2, with the upper end of its interval
0.010 dB below the target, and 0.251 dB on BG1 (0.244 to 0.257 dB). Two
fractional bits gain no more with the tuned tables and cost twice the bits.
In every class except class 1 the codes are 15 in bins 0 and 1, 14 in bin
2 and 13 in bin 3, and class 1 holds 14, 14, 13 and 12. As reset values
this is ``0xCDEEDEFF`` in ALPHA0 (classes 0 and 1) and ``0xDEFFDEFF`` in
ALPHA1 (classes 2 and 3), with THRESH unchanged. Note that BG1 shares the table, and its class 1 (rows of
degree 5 and 6) holds 26 of its 46 rows.

Acceptance run
~~~~~~~~~~~~~~

The acceptance run was fixed before it ran, and was run once on the
decoder as built with this arithmetic, on seeds used by no training run.
No run on further seeds replaces it. It measures the floating-point curve
on the same blocks. Its command is this:

.. code-block:: sh

   make perf PERF_WORKERS=3 PERF_BATCH=100 PERF_ARGS='--seed 8801 \
     --alpha 0xDEFFDEFFCDEEDEFF --thresh 0x602008 \
     --bg1-esn0=-0.88,-0.84,-0.8,-0.64,-0.62,-0.6,-0.58,-0.56 \
     --bg2-esn0=-3.05,-2.95,-2.85,-2.8,-2.75,-2.7,-2.65,-2.6'

Both decoders decode 1,000 blocks at every point in the first round, and
then rounds of 1,000 blocks at each decoder's bracketing points until both
hold at least 100 block errors (``--errors 100``, at most 40,000 blocks a
point). The ``fixed`` decoder is the reference with its own arithmetic,
which must be the proposed one, and the α table and thresholds given
above, which must equal the registers' reset values (``make perf-rtl``,
which ``make perf`` runs first, checks the RTL against the reference with
these reset values). The run reports the
crossing, its 95 % interval and the gap with its interval for both
graphs. Timed in one process at light load (batches of 50 BG1 and 200
BG2 blocks), a block took about 50 ms of CPU time per decoder for BG1 and
4 ms for BG2, and the making of a block 16 and 2 ms.
With the block counts of the results run for the floating-point curves
and of the training runs for the fixed-point ones (about 41,000 and
26,000 BG1 blocks, 33,000 and 24,000 BG2 blocks), the run takes about
4,600 s of CPU time, 26 minutes with three processes on an unloaded
machine and two to three times that on a shared one.

The run differs from the command in two ways that change no result. The
study ran on its own (``make perf -o perf-rtl PERF_OUT=build/perf_accept``
with the options above), on a tree with the reference's arithmetic set to
the proposed one, and ``make perf-rtl`` was run separately on the merged
RTL (see the decoder as built above). The study also had
to take the reset α table from both register words of the reference,
which the planned command overrides with ``--alpha`` in any case. The
results are at the head of the results section.

Sources of the loss
-------------------

The tables of this section and of the convergence sections below were
measured with the study's general decoder, which decodes strictly in
sequence and takes no residue read, and with other block seeds than the
present study uses. ``--ladder`` and ``--probe`` run that decoder, but a
run decodes other blocks than those of the tables.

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
the bracketing points. A larger run of the same revision put it at
-2.92 dB.

The quantization itself costs little. The channel scale and 6-bit
saturation, the message limit of 31 and the P limit of 127 leave the
crossing within the spread of the run, although the limits act often: at
-2.5 dB the message limit changed messages in 1.9 million lanes of the 600
blocks, and 31 658 values of ``Q`` and 33 200 of ``P`` were saturated. A message limit of 63 gives the same
results, although the option reaches the decoder: on 300 blocks at -2.6 and -2.3 dB the limit of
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
Two coordinate searches of single codes per class and bin were run on training seeds before the offset was found. They were stopped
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
6.08 to 6.34 and from 5.71 to 5.93. The ``proposed`` rule is the one of the
arithmetic chapter.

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

``make perf`` first runs ``make perf-rtl`` (see above) and then the study,
which ``make perf-study`` runs alone. It writes ``batches.jsonl`` (one line per batch), ``perf.txt`` and
``perf.json`` to ``PERF_OUT`` (default ``build/perf``) and fails when a
curve of a decoder in the run does not bracket BLER 10^-2. The variables
are:

================= ============== ================================================
variable          default        meaning
================= ============== ================================================
``PERF_BLOCKS``   1000           blocks per Es/N0 point and round
``PERF_BATCH``    50             blocks per batch
``PERF_WORKERS``  3              parallel processes, each under ``nice -n 10``
``PERF_OUT``      build/perf     output folder
``PERF_ARGS``                    further options of ``perf_study.py``
``PERF_RTL``      build/perf/rtl folder of the decoder check
``PERF_RTL_ARGS``                further options for the cases of the check
``PERF_RTL_JOBS`` 2              simulations of the check at once
================= ============== ================================================

The options of ``perf_study.py`` are:

====================== =====================================================
option                 meaning
====================== =====================================================
``--decoders``         ``float``, ``fixed`` or both (default)
``--variants``         arithmetic variants of the fixed-point decoder, run on
                       the same blocks, as specs separated by ``;`` (see
                       below)
``--errors``,          block errors wanted at each bracketing point (100)
``--max-blocks``       and the most blocks of a point (40,000)
``--bg1-esn0``,        the Es/N0 grids, in dB
``--bg2-esn0``
``--seed``             seed of the run, every point and batch has its own
``--summary-only``     summarize the batches already written
``--merge``            batch files of other runs, with other seeds, which
                       count toward the errors of their points (so the run
                       starts with its bracketing points) and join the
                       summary
``--alpha``,           α codes and thresholds instead of the reset values
``--thresh``
``--rtl-cases``,       write the decode cases of the decoder check, and with
``--rtl-log``          the testbench log compare it
``--ladder``,          the sequential decoder of the sections on the
``--probe``,           sources of the loss and on convergence
``--rows``
====================== =====================================================

A variant spec lists terms ``key=value``, separated by commas:
``mag`` (message magnitude limit, 31), ``soft`` (limit of ``Q`` and ``P``,
127), ``offset`` (1), ``shift`` (α resolution in bits, 4), ``alpha`` and
``thresh`` (the α table and the bin thresholds, in the layout of
``--alpha`` and ``--thresh``, which they replace), ``code`` (every α
code), ``degN`` (rows of degree ``N`` in a class of their own with this
code), ``frac`` (fractional bits added to the received values after rate
recovery), and ``scale`` and ``channel`` (LLR steps per unit and channel
limit before rate recovery). A term left out takes the value in
parentheses, which is the arithmetic chapter's, whatever the reference's
own defaults are. The study scales the received values of a variant
itself and gives the reference no fractional bits. In ``--alpha`` code
``a[d][b]`` takes bits ``4 (4 d + b)`` to ``4 (4 d + b) + 3``, and in
``--thresh`` threshold ``Tb`` takes bits ``8 b`` to ``8 b + 7``. With
variants, the summary also gives, for every point, the blocks in error
under each variant and not under the first, and the reverse.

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
given by ``make test ONLY=codec_mixed`` (349.72 against 349.91 alone for BG1
``Zc = 384``).
