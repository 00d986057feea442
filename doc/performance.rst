Decoding performance
====================

The error rate of the fixed-point decoder is measured against a
floating-point layered sum-product decoder on the same blocks. The target
is a loss of at most 0.3 dB at a block error rate (BLER) of 10^-2 for
BG1 Zc = 384 at rate 1/3 and for BG2 Zc = 52 at rate 1/5, QPSK over AWGN.

Study
-----

The study is ``dv/gen/perf_study.py``, run by ``make perf`` (``mk/perf.mk``).
It is not part of the regression. Every block is decoded by both decoders:

* The fixed-point decoder is the one of the decoder arithmetic chapter,
  vectorized over blocks. On the first batch of every point it is compared
  with the per-block implementation ``dv/gen/gen_dec_ref.py`` (iteration
  count, converged flag and information bits of two blocks), which is
  itself compared with the SystemVerilog model by the model check. The run
  stops with an error on any difference.
* The floating-point decoder is a layered sum-product decoder in double
  precision with the same layer order (the schedule image
  ``dv/tests/cases/sched/sched_image.hex``), every layer processed in every
  iteration, exact check-node updates and the same maximum iteration
  count. It stops when the hard decisions of all columns satisfy every
  check of the base graph.

Information bits are random. Codewords and rate matching (rv 0, full
buffer) are py3gpp's, QPSK symbols come from its modulator, and the
channel adds complex Gaussian noise at the given Es/N0. The exact bit LLR
of QPSK is used by the floating-point decoder. The fixed-point decoder gets
``round(LLR * scale)`` clamped to int8, followed by the rate recovery of the
rate recovery chapter, which saturates every received value to 6 bits. A
block is in error when any information bit differs, so a block that
converged with errors counts as an error, and a correct block that did not
converge does not.

Each curve is interpolated linearly in log10(BLER) between the two points
that bracket 10^-2, and the gap is the difference of the two interpolated
Es/N0 values. Eb/N0 is Es/N0 - 10 log10(2 R), with R = K / E, so the gap is
the same on both scales.

========================= =================== ===================
setting                   BG1 Zc = 384        BG2 Zc = 52
========================= =================== ===================
K, E, rate                8448, 25344, 1/3    520, 2600, 1/5
maximum iterations        8                   8
early termination         on                  on
========================= =================== ===================

The fixed-point settings are the reset values of the registers: every α code
12 (0.75) and thresholds 8, 32 and 96 in units of 1/256. They were not
tuned. The LLR scale of 4 int8 steps per unit of LLR was chosen from a probe
of 30 blocks at one point of each curve with scales 1, 2 and 4, in which 4
gave the fewest errors. Eight iterations is the operating point of the
throughput requirement.

Results
-------

The figures below were measured with the settings above. BLER 10^-2 is
read where each curve crosses it, by linear interpolation between the two
bracketing points and, as a check, by a straight-line fit of log10(BLER)
over the points with BLER between 0 and 0.3.

=========================== ============== ============== =========== ===========
curve                       floating point fixed point    gap         gap (fit)
                            Es/N0 (Eb/N0)  Es/N0 (Eb/N0)
=========================== ============== ============== =========== ===========
BG1 Zc = 384, rate 1/3      -0.85 (0.91)   -0.15 (1.61)   0.70 dB     0.68 dB
BG2 Zc = 52, rate 1/5       -2.91 (1.07)   -2.09 (1.89)   0.82 dB     0.77 dB
=========================== ============== ============== =========== ===========

The target of 0.3 dB is missed on both curves.

The run size was 600 blocks at each point near the crossings of BG1 and
2000 blocks at each point near the crossings of BG2, with further points of
100 to 220 blocks from earlier runs of the same settings and other seeds.
Over all points, BG1 gave 453 block errors of the floating-point decoder and
3680 of the fixed-point decoder, and BG2 gave 447 and 7182. At the points
that bracket 10^-2 the floating-point decoder had 34 and 6 errors in 600
blocks (BG1) and 35 and 19 errors in 2000 blocks (BG2), and the fixed-point
decoder 15 of 800 and 1 of 200 (BG1) and 25 and 14 of 2000 (BG2). These
few errors limit the accuracy of the BG1 crossings in particular. No
fixed-point block converged with errors.

====== ======= ======= ============= ============= ================
curve  Es/N0   blocks  float errors  fixed errors  mean iterations
                                                   (float, fixed)
====== ======= ======= ============= ============= ================
BG1    -0.90   600     34            600           7.67, 8.00
BG1    -0.85   600     6             600           7.45, 8.00
BG1    -0.80   600     5             600           7.26, 8.00
BG1    -0.75   600     0             600           7.07, 8.00
BG1    -0.35   600     0             228           5.92, 8.00
BG1    -0.30   820     0             155           5.79, 8.00
BG1    -0.25   600     0             46            5.62, 8.00
BG1    -0.20   800     0             15            5.44, 7.99
BG1    -0.10   200     0             1             5.18, 7.95
BG2    -3.20   2000    116           1619          6.44, 7.98
BG2    -3.10   2000    58            1473          6.19, 7.97
BG2    -3.00   2000    35            1265          5.91, 7.95
BG2    -2.90   2000    19            996           5.70, 7.90
BG2    -2.80   2200    11            853           5.48, 7.82
BG2    -2.30   2000    0             80            4.62, 7.07
BG2    -2.15   2000    0             25            4.39, 6.74
BG2    -2.00   2000    0             14            4.24, 6.41
BG2    -1.85   2000    0             1             4.10, 6.16
====== ======= ======= ============= ============= ================

The figures were produced by five runs of ``make perf`` with
``PERF_ARGS="--scale 4 --max-iter 8"``, seeds 1, 2 and 4 for BG1 and 1 and 3
for BG2 and the Es/N0 grids set by ``--bg1-esn0`` and ``--bg2-esn0``, and
summarized per curve with ``--summary-only --merge``. The full tables are written to ``perf.txt``.

Observations
------------

The following settings were tried in the fixed-point model only, by the
same study on smaller runs. They do not change the decoder.

===================================== ============================================
change                                result
===================================== ============================================
α code 10, 11, 13 or 14 everywhere    BG2, 300 blocks at Es/N0 -2.6 and -2.3 dB:
                                      18 and 3, 18 and 4, 77 and 28, 188 and 96
                                      errors, against 58 and 17 with code 12
α code 11 everywhere, curves          fitted crossing 0.17 dB (BG2, 600 blocks a
                                      point) and 0.19 dB (BG1, 200 blocks a
                                      point) earlier than with code 12, so the
                                      gap would be about 0.6 and 0.5 dB
message limit 63 instead of 31        BG2, the same 300 blocks at -2.6 and -2.3
                                      dB: identical results
20 iterations for both decoders       BG2, 400 blocks a point: crossings -3.38
                                      and -2.69 dB from the fit, gap 0.69 dB
===================================== ============================================

Near its crossing the fixed-point decoder nearly always runs to the
maximum iteration count, and many correct blocks end without converging
(1894 on BG1 and 2524 on BG2 over all points). Convergence needs one
iteration in which no sign flips, which adds an iteration after the hard
decisions have settled. The loss is therefore not in the message width, and
only partly in α. An α below the reset value helps, but neither
α table nor a larger iteration count alone reached 0.3 dB in these runs.
The figures of the α and iteration rows rest on a few tens to a few hundred
errors a point and on a floating-point fit with only nine errors in the
20-iteration run, so they show a direction rather than a result.

Running the study
-----------------

``make perf`` writes ``batches.jsonl`` (one line per batch), ``perf.txt``
and ``perf.json`` to ``PERF_OUT`` (default ``build/perf``) and fails when a
curve does not bracket BLER 10^-2. The variables are:

================ ========== ====================================================
variable         default    meaning
================ ========== ====================================================
``PERF_BLOCKS``  1000       blocks per Es/N0 point
``PERF_BATCH``   50         blocks per batch
``PERF_WORKERS`` 4          parallel processes
``PERF_OUT``     build/perf output folder
``PERF_ARGS``               further options of ``perf_study.py``, such as
                            ``--scale``, ``--max-iter``, ``--alpha``,
                            ``--thresh``, the Es/N0 grids ``--bg1-esn0`` and
                            ``--bg2-esn0``, and ``--summary-only``
================ ========== ====================================================


``--mag-sat`` and ``--soft-sat`` change the message and soft-value limits of
the fixed-point decoder away from 31 and 127. Such a run describes a
different decoder, so it skips the comparison with ``gen_dec_ref.py``.
