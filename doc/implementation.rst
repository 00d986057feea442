Implementation
==============

The decode-only build (``rtl/mnc_decoder.f`` with ``MncCfgDefault``, so
ZMax = 384) is synthesized whole and timed against ``syn/mnc.sdc`` at 64 MHz
(15.625 ns). The slow corner is used throughout: the standard cells at
1.08 V and 125 C and the SRAM macros at the same corner, with the technology
and cell LEF for the wire estimate. ``rtl/common/macros.f`` is added to the
file list, so every RAM wrapper above 4,096 bits is mapped onto the IHP SG13G2
SRAM macros. The tool commands are kept in ``tools/`` (see
``tools/README.rst``).

.. code-block:: sh

   make synth

The netlist and the reports are written to ``build/synth``. The summary in
``build/synth/summary.txt`` holds the figures of the tables below, which
record one run and must be updated when the RTL changes.

Synthesis results
-----------------

The units are kept as modules, and each figure includes the TMR copies and
the macros below the unit. Slack is the worst setup slack of the endpoints
inside the unit, with ideal clocks and wires estimated from fan-out, before
any repair. The ``ports`` row holds the endpoints at the output ports of the
top.

=========== ========= ============ ====== ============ ========== =========
unit        cells     area (um2)   macros macro area   worst      failing
                                          (um2)        slack (ns) endpoints
=========== ========= ============ ====== ============ ========== =========
mnc_regs       22,553      966,525     11      578,830     -2.991       759
mnc_fault      42,841      645,062      0            0    -12.323     3,042
mnc_dma        31,676    1,496,084     10      962,666    -11.751       161
mnc_ratrec    277,093   15,342,862    216   11,366,111    -12.176    18,178
mnc_sched      17,104      727,577      3      450,307     -4.746        36
mnc_dec       488,775   29,535,062    416   23,164,668     -8.927    17,006
mnc_crc        22,548    1,020,012     13      684,071      0.588         0
ports                                                      -2.881        33
total         902,961   49,736,253    669   37,206,653    -12.323    39,215
=========== ========= ============ ====== ============ ========== =========

The build holds 101,677 registers. The timing does not close. The estimate of
the layout (wires, clock tree and port buffers) puts the worst path 6.54 ns
past the clock. Because the worst path misses by far, synthesis stops
optimizing for the clock and aims at what is in reach, so the slack of every
other unit is pessimistic until the worst paths are mended in the RTL.

Worst paths
-----------

=========== ========== ============================================ =====================================================
unit        slack (ns) from                                         to
=========== ========== ============================================ =====================================================
mnc_fault      -12.323 ``apb_req_i``, through ``u_regs``            ``u_fault`` TMR state (``u_state`` copies)
mnc_ratrec     -12.176 ``g_stream[7].u_stream.pos_q``               ``g_stream[3].u_stream.vals_q``
mnc_dma        -11.751 ``u_ratrec/g_stream[7].u_stream.pos_q``      ``u_rd.streams_q``
mnc_dec         -8.927 ``u_dp.old_sign_q``                          flop bank of the P RAM (``u_dp.u_p_ram``)
mnc_sched       -4.746 ``u_stream.zc_q``                            ``g_edge[0].u_mod.stage1_q``
mnc_regs        -2.991 ``apb_req_i``                                ``ecc_ring_corrected_q``
ports           -2.881 ``apb_req_i``                                ``apb_resp_o``
=========== ========== ============================================ =====================================================

The path into ``mnc_fault`` starts at an APB input, passes the descriptor
queue of ``mnc_regs`` without a register and ends in the dispatch and
validation logic of the job state. It is about 21 ns of logic behind a 6 ns
input delay. The ``mnc_dma`` path starts in ``mnc_ratrec``, so the stream
handshake between the two units is combinational. The APB read path from
``apb_req_i`` to ``apb_resp_o`` is combinational. It needs 6.2 ns, where the
6 ns input and output delays and the clock uncertainty leave 3.3 ns.

RAM macros
----------

Every RAM wrapper above 4,096 bits maps onto the two-port and one-port SRAM
macros. Arrays of up to 79 words use 64-word macros, and the words past 64
are kept in a flop bank beside the macros. The table counts the macros of
the whole build.

=================================== ====== =========== =============
macro                               count  area (um2)  total (um2)
=================================== ====== =========== =============
RM_IHPSG13_2P_64x32_c2                643       52,621    33,835,228
RM_IHPSG13_2P_512x32_c2_bm_bist        13      150,650     1,958,452
RM_IHPSG13_2P_256x32_c2_bm_bist        10       96,267       962,666
RM_IHPSG13_1P_512x64_c2_bm_bist         3      150,102       450,307
=================================== ====== =========== =============

The 64-word macros are used as follows. The channel slots and the P RAM are
the two arrays that exceed 64 words.

=================================== ====== ======= =========== ==================
RAM                                 unit   macros  macro area  flop bank
                                                   (um2)
=================================== ====== ======= =========== ==================
channel slots (``u_buf``)           ratrec     216  11,366,110 24 x 2 x 266 bits
check-node records (``u_rec_ram``)  dec        183   9,629,621
Q FIFO (``u_q_ram``)                dec        122   6,419,747
P RAM (``u_p_ram``)                 dec         98   5,156,846 4 x 3,120 bits
hard-decision buffer                crc         13     684,071
descriptor queues                   regs        11     578,830
=================================== ====== ======= =========== ==================

The 64-word macros take 33.8 mm2 of the 49.7 mm2. Such a macro holds 2,048
bits in 52,621 um2, where the 512-word two-port macro holds 16,384 bits in
150,650 um2.

TMR survival
------------

Every TMR register is an ``mnc_tmr_reg`` whose three copies are each an
``mnc_tmr_copy`` instance marked ``keep_hierarchy``. From reset the three
copies always hold the same value, so a synthesis tool that merges equal
registers may legally fold them into one, and a sequential equivalence check
from reset cannot see the loss. The proof therefore compares the netlist with
the RTL with every copy matched by name and treated as a cut point of its
own.

.. code-block:: sh

   make formal-tmr          # kept netlist, must prove equal
   make formal-tmr-merged   # flattened netlist, must fail

Both targets synthesize the unit with Yosys (``read_slang`` and
``synth -flatten``) and run eqy between the RTL and the netlist. They differ
only in how the RTL is read for synthesis:

===================== ============================ ===============================
target                synthesis reads the RTL      expected eqy result
===================== ============================ ===============================
``formal-tmr``        with ``--keep-hierarchy``    PASS, each copy in a partition
                                                   of its own
``formal-tmr-merged`` without kept hierarchy       FAIL on the copies' partitions
===================== ============================ ===============================

``read_slang`` keeps the module boundary only with ``--keep-hierarchy``.
Without it the copies reach ``synth`` as plain registers in one module, and
``opt_merge`` folds them.

The unit is ``formal/tmr/mnc_tmr_probe.sv`` by default, a wrapper around an
8-bit ``mnc_tmr_reg``. ``TMR_TOP=mnc_fault TMR_FILES='-f rtl/common/common.f
-f rtl/fault/fault.f'`` runs the job-control unit instead, but that run does
not yet give a result (see below).

The eqy setup is ``formal/tmr/tmr.eqy``. Its rules must be kept as they are:

* Only the ports and the copies' ``value_q`` bits are matched. The default
  matching also pairs combinational nets whose names survive in the netlist
  (``u_state.q_o``, ``u_state.vote``), and these need not carry the same
  function there, so the default run fails on the kept netlist as well.
* Each copy is collected into a partition of its own. A merged copy then
  shows as a next-state function that differs from the RTL, because the
  three matched copies are free inputs to each partition.
* Partitions must not be merged. With ``merge *`` the copies become internal
  state of one partition again, and the merged netlist passed in a trial.
  ``formal-tmr`` therefore fails unless each copy has a partition of its own.

Results
-------

=================== ========= ================================ ==========================
unit                netlist   copies in the netlist            eqy
=================== ========= ================================ ==========================
``mnc_tmr_probe``   kept      three registers of 8 bits        PASS
``mnc_tmr_probe``   merged    ``u_copy1`` only, the others     FAIL on ``u_copy0``,
                              are wires                        ``u_copy2`` and the outputs
``mnc_fault``       kept      three registers of 1,882 bits    no result
``mnc_fault``       merged    ``u_copy2`` only (1,812 bits)    no result
=================== ========= ================================ ==========================

For ``mnc_fault`` the merge is visible in the netlists, but eqy does not
decide it. Yosys reports combinational loops in ``mnc_fault`` as read by
``read_slang`` (in the dispatch and upset handling of the job state), and eqy
puts all outputs and all three copies into one partition whose only inputs
are the ports. The loops are the likely cause, which has not been confirmed,
and ``make elab``, which refuses combinational loops, passes on the same
RTL. In that form the copies are internal state again, as with ``merge *``,
so even a pass would not show that the copies survived. The SAT run on that
partition used more than 12 GB and did not finish in either case. Matching
the next-state and voted words of the unit (``d`` and ``q``) as well was
tried on the kept netlist. The outputs still pulled the ``d`` bits into one
partition, and the partition step was killed after ten minutes. So
``formal-tmr`` is not yet a proof for ``mnc_fault``, and the probe shows only
that ``mnc_tmr_reg`` and ``mnc_tmr_copy`` keep their copies when read with
``--keep-hierarchy``.
