Implementation
==============

Three builds are shipped. Two are decode-only and differ in the number of
lanes only. The codec build adds the CRC attach stage, the encoder and the
rate matcher to the 384-lane build, and encode jobs to job control, the
schedule unit and the DMA.

============================ ======================== ================== ==================
build                        file list                top                configuration
============================ ======================== ================== ==================
384 lanes (``make synth``)   ``rtl/mnc_decoder.f``    ``mnc_top``        ``MncCfgDefault``
96 lanes (``make pnr``)      ``rtl/mnc_decoder96.f``  ``mnc_top_zmax96`` ``MncCfgZMax96``
codec (``make synth-codec``) ``rtl/mnc_codec.f``      ``mnc_top_codec``  ``MncCfgCodec``
============================ ======================== ================== ==================

``mnc_top_zmax96`` only sets the configuration of ``mnc_top`` and has the
same ports. ``make lint`` and ``make elab`` check the three builds. The top-level
testbench is built with 96 lanes from ``dv/tb/tb_zmax96.f``, which defines
``MNC_TB_ZMAX96``, and the test list runs a decode at ``Zc`` = 96 on both
base graphs, the refusal of ``Zc`` = 104 as an invalid descriptor, the
invalid-descriptor test and a job from a random start state in that build
(the tests whose names end in ``zmax96``). In the 96-lane build the dual-block
mode pairs blocks of ``Zc`` up to 48.

The 384-lane build is synthesized whole and timed against ``syn/mnc.sdc``
at 64 MHz (15.625 ns). The slow corner is used throughout: the standard cells at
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
``build/synth/unit_paths.rpt`` holds the ten worst paths of each unit in
full. Paths whose start and end differ only in bit, lane or TMR copy
indices are counted as one there.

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
mnc_regs       29,634    1,082,684     11      578,830      0.314         0
mnc_fault      52,274      871,496      0            0     -3.096     1,188
mnc_dma        68,762    2,254,029     10      962,666      1.185         0
mnc_ratrec    343,412   16,442,815    216   11,366,111      0.238         0
mnc_sched      35,458    1,023,213      3      450,307      1.092         0
mnc_dec       894,103   39,685,892    514   28,321,514     -4.096     1,090
mnc_crc        27,978    1,098,446     13      684,071      0.208         0
ports                                                       0.768         0
total       1,451,909   62,461,258    767   42,363,499     -4.096     2,278
=========== ========= ============ ====== ============ ========== =========

The table records one run of ``make synth`` on commit 0a8f474, after the
timing changes of job control, rate recovery and the decoder and with every
upset check of this release. The build holds 158,771 registers. The
timing does not close with ideal clocks before repair, and the failing
endpoints add up to a total negative slack of -1,219 ns. The estimate of
the layout (wires, clock tree and port buffers) meets the 15.62 ns clock
with 0.04 ns to spare, on a path from the decoder's block control into the
iteration state of its lockstep sequencer. The run took 9.6 CPU minutes
and 5.1 GB of memory. The run before these changes gave -4.711 ns with
9,190 failing endpoints and -9,975 ns, and earlier runs gave -4.415 ns,
-4.649 ns, -4.742 ns and -13.09 ns. The codec build is given in its own
section below.

Worst paths
-----------

=========== ========== ============================================== =====================================================
unit        slack (ns) from                                           to
=========== ========== ============================================== =====================================================
mnc_dec         -4.096 edge output of the schedule unit               registered scoreboard entry (``u_ctl.u_look``)
                       (``u_sched.u_stream``)
mnc_fault       -3.096 voted job state, one copy (``u_state``)        the job state, every copy
mnc_crc          0.208 read of the hard-decision buffer macro         ``u_extract.lanes_parity_q``
mnc_ratrec       0.238 write-back control (``u_wb.u_ctl``)            write-back cursor (``u_wb.cur_q``)
mnc_regs         0.314 ``apb_req_i``                                  read data register of the log RAM (``u_log``)
ports            0.768 ``apb_req_i``                                  ``apb_resp_o``
mnc_sched        1.092 read of the schedule RAM macro                 ``read_parity_q2``
mnc_dma          1.185 read realign residue (``u_rd.u_deliver``)      a client's output queue storage
=========== ========== ============================================== =====================================================

The decoder now holds the head of its edge buffer in a register and forms
the scoreboard entry of the next head a cycle ahead. Its worst path starts
in the schedule unit, whose edge output arrives about 7 ns into the cycle,
and selects the entry by that edge's column. A register on the edge input
would take the select off this path but would add a cycle before every
issue. Job control chooses its next unload from the voted slots, keeps each
job's HARQ region stride, sums its input addresses for every block size
and counts stage retries after the reports. Its worst path is the next
state of its job contexts formed from one voted copy. Rate recovery, the
DMA and the register unit now meet the clock in the build.

A synthesis of one unit alone (``make synth SYNTH_TOP=mnc_fault
SYNTH_KEEP=``, and the same for the other units, with the unit test file
list for the encode units) gave these worst slacks on the unit's RTL of
this commit: +0.68 ns for job control (-0.82 ns with 144
failing endpoints before its changes), -0.94 ns for the decoder with 488
failing endpoints (-2.41 ns and 5,555 before), -0.95 ns for rate recovery
at its decoder read ports only, with +0.40 ns between registers (-1.04 ns
before), and +0.73 ns for the DMA at its read data ports. A unit alone
meets its ports with the constraints' default input and output delays, so
a unit figure alone does not show that the build meets the clock. Whole
builds of RTL that differs only in other units have moved a unit's slack
by more than a nanosecond. The decoder gave -2.41 ns in a whole build of
its branch before the job control and rate recovery changes were merged,
and -4.10 ns here on the same decoder RTL.

Codec build
-----------

The codec build is synthesized with the script, libraries and constraints
of ``make synth``. The CRC attach stage, the encoder, the rate matcher and
the encode sequencer inside job control are kept as modules as well, so
that the summary lists them.

.. code-block:: sh

   make synth-codec

The netlist and the reports are written to ``build/synth_codec``. The table
records one run on commit 0a8f474, the RTL of the decode-only table above.
Its columns are those of the decode-only table. The encode sequencer's
figures are also counted in job control.

================= ========= ============ ====== ============ ========== =========
unit              cells     area (um2)   macros macro area   worst      failing
                                                (um2)        slack (ns) endpoints
================= ========= ============ ====== ============ ========== =========
mnc_regs             29,782    1,083,902     11      578,830      0.764         0
mnc_fault            58,926      972,402      0            0     -2.503     1,086
mnc_dma              70,513    2,273,301     10      962,666      1.214         0
mnc_ratrec          345,494   16,453,302    216   11,366,111      0.366         0
mnc_sched            60,594    1,416,505      3      450,307      0.826         0
mnc_dec             895,552   39,714,017    514   28,321,514     -2.680       254
mnc_crc              28,298    1,100,509     13      684,071      1.321         0
mnc_crc_attach       37,904      773,766      5      263,104      0.644         0
mnc_enc              69,975    2,403,013     26    1,368,143      2.405         0
mnc_ratmatch         84,240    2,107,580     10      962,666      0.741         0
mnc_fault_enc         2,967       40,751      0            0      1.768         0
ports                                                             0.981         0
total             1,681,578   68,301,055    808   44,957,413     -2.680     1,340
================= ========= ============ ====== ============ ========== =========

The build holds 186,175 registers, and the failing endpoints add up to a
total negative slack of -1,003 ns. The layout estimate of synthesis meets
the clock with 0.03 ns to spare, on a path from the decoder's block control
into its lockstep sequencer. The run took 11.3 CPU minutes and 5.6 GB of
memory. The encode path adds 31 macros of 64 words (26 for the encoder's
codeword buffers and 5 for the CRC attach stage's beat buffer) and the rate
matcher's 10 macros of 256 words to the macros of the decode-only build.
Earlier runs gave -5.387 ns with 8,346 failing endpoints and -14,178 ns,
-3.804 ns with 9,900 endpoints and -18,873 ns after the changes of the
encode stages below, and -4.782 ns with 35,837 endpoints before the timing
changes of the previous release.

=============== ========== ============================================== =====================================================
unit            slack (ns) from                                           to
=============== ========== ============================================== =====================================================
mnc_dec             -2.680 edge output of the schedule unit               registered scoreboard entry (``u_ctl.u_look``)
                           (``u_sched.u_stream``)
mnc_fault           -2.503 voted job state, one copy (``u_state``)        the job statistics state (``u_stats.u_state``)
mnc_ratrec           0.366 write-back control (``u_wb.u_ctl``)            write-back accumulator (``u_wb.acc_q``)
mnc_crc_attach       0.644 read of the beat buffer macro                  word parity (``mem_parity_q``)
mnc_ratmatch         0.741 stream reader's read selection                 the stream reader's position
=============== ========== ============================================== =====================================================

Only the decoder and job control fail, on the paths of the decode-only
build. Every encode unit, rate recovery and the DMA meet the clock.

The slacks of a unit can differ between the two builds by more than a
nanosecond even where its RTL is the same. In the runs on 0a8f474 the
decoder gave -4.096 ns and -2.680 ns and job control -3.096 ns and
-2.503 ns. Earlier, rate recovery gave -2.671 ns and -3.750 ns, and the
register unit, whose RTL differs only in a constant bit of a read value,
-1.016 ns and +0.356 ns. A unit figure from one build therefore does not
show how the other build will time.

The first run of the codec build failed in every encode unit. Each of its
paths was mended in the RTL as below.

=============== =========== ================================================ ===============================================
unit            first run   failing path                                     change
                slack (ns)
=============== =========== ================================================ ===============================================
mnc_crc_attach  -0.728      40-bit sum of the read address in one setup      the sum is split into two 20-bit halves over two
                            step                                             setup steps
mnc_crc_attach  -0.641      beat buffer read into the word parity            the parity of a memory word is folded one cycle
                                                                             later from registered 4-bit partial sums
mnc_crc_attach  -0.425      packer room into the beat buffer read enable     the room and the next read are compared for both
                                                                             outcomes of the consume ahead of the select
mnc_ratmatch    -0.650      reader's pop decision into its stream queues     group and pop share kept in registers, chunk
                                                                             placed ahead of the pop shift
mnc_ratmatch    -0.048      reader's share decrement                         split at the chunk width with the borrow
                                                                             selecting a decremented high part
mnc_enc         -0.536      schedule unit's edge handshake into the codeword the buffer read is issued from the registered
                            buffer read enable                               edge, one cycle later
=============== =========== ================================================ ===============================================

The second run showed two more paths just short of the clock, the CRC
attach stage's held beat (-0.030 ns, the beat buffer read through the
SECDED decoder and a new encode of the check bits) and the rate matcher
fill's next take (-0.023 ns). The held beat is now kept as read, with the
errors already reported for it, and the next take is selected by compares
against twice ``Zc`` beside the subtractions. The encoder's registered read
adds one cycle to each pass (725 cycles for a BG1 block, see the encoder
chapter).

Later runs of the codec build showed the CRC attach stage and the rate
matcher failing again, and these paths were mended as below. The codec
build was run after the first two changes and again after the third.

=============== =========== ================================================ ===============================================
unit            slack (ns)  failing path                                     change
=============== =========== ================================================ ===============================================
mnc_crc_attach  -0.711      DMA output-queue pointer through the DMA's       every read beat is registered before its check
                            queue correction and the beat's SECDED encoder   bits are formed, in two copies compared at the
                            into the beat buffer flop bank                   write and with voted flags, one cycle more per
                                                                             block
mnc_ratmatch    -0.618      lifting size of a fill into its take of column   the take is formed one cycle after the counts
                            3                                                it starts from, within the refill wait
mnc_ratmatch    -0.279      saved start state through the 40-bit sum of the  the sum is split into two 20-bit halves, and the
                            write request address                            low half with its carry is registered with the
                                                                             geometry
=============== =========== ================================================ ===============================================

The -0.279 ns path of the rate matcher is from the run after the first two
changes, which gave +0.430 ns for the CRC attach stage. After the third
change the CRC attach stage met the clock with +0.371 ns and the rate
matcher with +1.548 ns, both without failing endpoints. The CRC attach
stage's worst path is now the buffer read into the word parity, and its
staged beat is reached from the DMA with 4.25 ns to spare. The rate
matcher's worst path is now the stream reader's position update, its
request address has 6.24 ns and the fill's take 7.08 ns. The whole build
of that run is given among the earlier runs above.

A path inside a unit can be slower in the whole build than in a synthesis
of the unit alone. The CRC attach stage's word parity path had +0.75 ns in
the unit alone and -0.64 ns in the first run of the whole build, so a unit
figure alone does not show that the build meets the clock.

RAM macros
----------

Every RAM wrapper above 4,096 bits maps onto the two-port and one-port SRAM
macros. Arrays of up to 79 words use 64-word macros, and the words past 64
are kept in a flop bank beside the macros. The table counts the macros of
the whole build.

=================================== ====== =========== =============
macro                               count  area (um2)  total (um2)
=================================== ====== =========== =============
RM_IHPSG13_2P_64x32_c2                741       52,621    38,992,074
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
residue RAM (``u_res_ram``)         dec         98   5,156,846
hard-decision buffer                crc         13     684,071
descriptor queues                   regs        11     578,830
=================================== ====== ======= =========== ==================

The 64-word macros take 39.0 mm2 of the 58.9 mm2. Such a macro holds 2,048
bits in 52,621 um2, where the 512-word two-port macro holds 16,384 bits in
150,650 um2.

Layout
------

``make pnr`` lays out the block one unit at a time, because the 96-lane
build is far larger than a layout run allows. Each unit is synthesized
alone in a 96-lane configuration and taken through the stock OpenROAD flow
for IHP SG13G2 from that netlist. ``PNR_UNIT`` selects one unit
(``make pnr-unit PNR_UNIT=mnc_dma``), and ``make pnr`` runs them all.

================== ================= ======================= ===============================
unit               configuration     file list               contents
================== ================= ======================= ===============================
``mnc_regs``       ``MncCfgZMax96``  ``rtl/mnc_decoder96.f`` registers and descriptor queues
``mnc_fault``      ``MncCfgZMax96``  ``rtl/mnc_decoder96.f`` job control
``mnc_dma``        ``MncCfgZMax96``  ``rtl/mnc_decoder96.f`` DMA
``mnc_ratrec``     ``MncCfgZMax96``  ``rtl/mnc_decoder96.f`` rate recovery
``mnc_sched``      ``MncCfgZMax96``  ``rtl/mnc_decoder96.f`` schedule unit
``mnc_dec``        ``MncCfgZMax96``  ``rtl/mnc_decoder96.f`` decoder with its shifter
``mnc_crc``        ``MncCfgZMax96``  ``rtl/mnc_decoder96.f`` CRC check and output stage
``mnc_crc_attach`` ``MncCfgCodec96`` ``rtl/mnc_codec.f``     CRC attach stage
``mnc_enc``        ``MncCfgCodec96`` ``rtl/mnc_codec.f``     encoder
``mnc_ratmatch``   ``MncCfgCodec96`` ``rtl/mnc_codec.f``     rate matcher
================== ================= ======================= ===============================

``MncCfgCodec96`` is the codec configuration with ``ZMax`` = 96. Job
control, the schedule unit and the DMA are laid out in the decode-only
configuration, without the encode parts that the codec build adds to them.

Every unit is timed against ``syn/pnr/unit.sdc`` at 15.625 ns. Its ports
meet other units through the top, so the period is split at the unit
boundary:

============================== =================== =============
ports                          maximum delay       minimum delay
============================== =================== =============
inputs                         45 % of the period  0.2 ns
reset input ``rst_ni``         20 % of the period  0.2 ns
outputs                        60 % of the period  0 ns
an input straight to an output 115 % of the period
============================== =================== =============

A unit thus has 40 % of the period from a register to an output and 55 %
from an input to a register, and 5 % is left on either side for the wires
and gates of the top. A path straight through a unit has the remaining
10 %. The input delay of the reset is shorter because it comes from the
synchronizer's register with no logic after it. The minimum delays take
the earliest change of a register at the fast corner.

The delays are given against a port clock (``clk_port``), a copy of the
clock that reaches no pin. The registers of the neighbouring units see the
top's clock as late as the unit's own registers do, so once the clock tree
is built, ``syn/pnr/cts.tcl`` sets the source latency of the port clock to
the mean insertion delay at the unit's register clock pins and only then
runs the flow's timing repair of that step. Against the bare clock pin, the
insertion delay (up to 3.3 ns in rate recovery) counted against every
output, and the hold repair delayed every input path by it. The flow
settings are in ``syn/pnr/config.mk``:

========================== ====================================================
setting                    value
========================== ====================================================
corners                    slow (1.08 V, 125 C) and fast (1.32 V, -40 C) for the
                           cells, the macros' slow (1.08 V, 125 C) and fast
                           (1.32 V, -55 C) Liberty with them
floorplan                  40 % core utilization, placement density 0.60
macros                     every SRAM macro the RAM wrappers may map to, placed
                           by the flow with a 10 um halo
power grid                 ``syn/pnr/pdn.tcl``: the platform's core grid, with
                           the macros' ``VDD!``, ``VDDARRAY!`` and ``VSS!``
                           joined to VDD and VSS by Metal5 stripes over their
                           Metal4 pins
hold                       repaired with a 0.2 ns margin
clock uncertainty          0.3 ns for setup, 0.1 ns for hold
fill                       filler cells only, because the decap cells break the
                           kit's Metal1 spacing rule
========================== ====================================================

A unit passes when every net is routed, the router leaves no DRC violation
and neither corner has negative setup or hold slack. After the flow's final
extraction, ``syn/pnr/final.tcl`` writes the worst slacks of each corner and
the count of unrouted signal nets, and ``scripts/pnr_report.py`` prints
them per unit with the cells, area and macros of the flow's metrics and the
router's violation count. A missing report or line fails it. The routed
netlist of a unit is ``build/pnr/<unit>/results/ihp-sg13g2/<unit>/base/6_final.v``.

.. code-block:: sh

   make pnr PNR_CORES=3
   make pnr-report

Layout results
~~~~~~~~~~~~~~

The figures are those of ``scripts/pnr_report.py`` after ``make pnr-unit``
on each unit (``PNR_CORES=1``), with the layout scripts of commit 64b3482
(rate recovery: 4b553ed) and the RTL of this branch. Cells are the
standard cells after the flow, without fill, and the area includes the
macros. Slacks are in ns and DRC counts the router's violations.

================== ======= ========== ====== ========== ========== ========= ========= === ======== ======
unit                 cells area (um2) macros setup slow setup fast hold slow hold fast DRC unrouted result
================== ======= ========== ====== ========== ========== ========= ========= === ======== ======
``mnc_regs``        40,849  1,207,630     11     -0.062      0.743     0.528     0.060   0        0 fail
``mnc_fault``       62,603    969,724      0      0.651      4.311     0.370     0.082   0        0 pass
``mnc_dma``         96,197  2,521,750     10      0.099      0.780     0.596     0.022   0        0 pass
``mnc_ratrec``     312,362  8,025,480     72     -4.046      3.621     0.343    -0.477   0        0 fail
``mnc_sched``       45,533  1,126,480      3      0.765      4.212     0.439     0.165   0        0 pass
``mnc_crc``         21,570    519,501      4      0.282      0.841     0.471     0.162   0        0 pass
``mnc_crc_attach``  32,730    711,132      5      0.762      4.446     0.352     0.128   0        0 pass
``mnc_enc``         25,068    777,551      8     -0.012      0.734     0.476     0.147   0        0 fail
``mnc_ratmatch``   122,118  1,771,290      0      0.056      0.760     0.416     0.116   0        0 pass
================== ======= ========== ====== ========== ========== ========= ========= === ======== ======

Six units pass. The port clock's latency was 0.70 ns (CRC) to 1.47 ns
(DMA) and 3.63 ns in rate recovery. The three misses are paths of the RTL:

============== ========== =============================================== =====================
unit           slack (ns) start                                           end
============== ========== =============================================== =====================
``mnc_regs``   -0.062     descriptor queue SRAM macro (``u_queue.u_ram``) ``desc_o[154]``
``mnc_enc``    -0.012     ``cmd_i[242]``                                  ``cmd_ready_o``
``mnc_ratrec`` -4.046     channel read request (``u_buf.u_ch_req``)       ``ch_rd_data_o[331]``
============== ========== =============================================== =====================

The register unit sends the queue's read data from the macro (5.3 ns from
clock to data at the slow corner) to its port without a register. The
encoder's command ready depends on the command offered and takes 1.27 ns
of the 10 % left for such a path. Rate recovery decodes the SECDED words of
its channel slots between the macro and the decoder's read port, so the
read data leaves the unit late in the cycle. Rate recovery also fails hold
at the fast corner by 0.477 ns, at its outputs.

These runs gave the port clock one latency for both corners, the mean of
the latest arrivals, so at the fast corner the port clock was later than
most registers and the outputs' hold checks were too strict. Rate recovery,
with the largest clock tree, is the one unit where that failed. Its run
also predates the wider budget of a path straight through a unit.
``syn/pnr/cts.tcl`` now takes the mean of the earliest arrivals for hold.
With that change the CRC unit gave 0.024 ns setup slack at the slow corner
and 0.153 ns hold slack at the fast corner (``make pnr-unit
PNR_UNIT=mnc_crc``), and rate recovery gave -5.351 ns setup slack at the
slow corner (a bank hit register through the read select to
``ch_rd_data_o[156]``) and -0.391 ns hold slack at the fast corner
(``ch_active_o[48]``), with a port clock latency of 1.88 ns early and
3.63 ns late. Its output hold check still took the late latency of the
port clock, so the early one is not yet applied as intended (see the known
issues). The other units have not been run again with it.

The first run timed the ports against the bare clock pin, before the port
clock was added. Its figures show how the insertion delay moved the
failures onto the outputs and, through the hold repair of the inputs,
onto register paths of rate recovery (-1.09 ns from a stream state into
the LLR skid buffer, behind eleven delay cells):

================== ======= ========== ====== ========== ========== ========= ========= === ======== ======
unit                 cells area (um2) macros setup slow setup fast hold slow hold fast DRC unrouted result
================== ======= ========== ====== ========== ========== ========= ========= === ======== ======
``mnc_regs``        40,468  1,201,850     11     -1.910      0.654     0.475     0.184   0        0 fail
``mnc_fault``       61,697    956,735      0      1.730      4.170     0.522     0.178   0        0 pass
``mnc_dma``         96,147  2,524,610     10     -0.651      0.824     0.537     0.185   0        0 fail
``mnc_ratrec``     310,072  8,058,630     72     -6.511      0.660     0.449     0.141   0        0 fail
``mnc_sched``       45,822  1,132,640      3      0.901      3.814     0.552     0.184   0        0 pass
``mnc_crc``         21,183    517,841      4      0.739      1.042     0.486     0.184   0        0 pass
``mnc_crc_attach``  31,801    706,471      5      2.577      4.517     0.385     0.123   0        0 pass
``mnc_enc``         25,450    777,230      8      0.171      0.808     0.394     0.185   0        0 pass
``mnc_ratmatch``   120,657  1,765,080      0      0.355      0.887     0.398     0.170   0        0 pass
================== ======= ========== ====== ========== ========== ========= ========= === ======== ======

The decoder has not been laid out. A trial run on the RTL of this branch
(278,851 cells and -3.40 ns in its synthesis, worst from ``ctrl_i`` into the
iteration scaling register) was stopped in global placement, with 300,596
cells and 131 macros on a die of 27.8 mm2, to free the cores for the
other units. Its final run follows the change of the decoder's arithmetic.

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

   make formal-tmr                                  # every unit, both checks
   make formal-tmr-kept TMR_TOP=mnc_fault_stats     # kept netlist, must prove equal
   make formal-tmr-merged TMR_TOP=mnc_fault_stats   # flattened netlist, must fail

Both targets synthesize the unit with Yosys (``read_slang`` and
``synth -flatten``) and run eqy between the RTL and the netlist. They differ
only in how the RTL is read for synthesis:

===================== ============================ ===============================
target                synthesis reads the RTL      expected eqy result
===================== ============================ ===============================
``formal-tmr-kept``   with ``--keep-hierarchy``    PASS, each copy in a partition
                                                   of its own
``formal-tmr-merged`` without kept hierarchy       FAIL on a copy partition
===================== ============================ ===============================

``read_slang`` keeps the module boundary only with ``--keep-hierarchy``.
Without it the copies reach ``synth`` as plain registers in one module, and
``opt_merge`` folds them.

``make formal-tmr`` runs both checks on every unit of ``TMR_UNITS`` in
``mk/formal_tmr.mk`` and stops at the first failure. The units are
``formal/tmr/mnc_tmr_probe.sv`` (a wrapper around an 8-bit ``mnc_tmr_reg``),
the job-control controllers ``mnc_fault_wdog``, ``mnc_fault_log``,
``mnc_fault_stats`` and ``mnc_fault_dispatch``, the encode sequencer
``mnc_fault_enc``, and ``mnc_fault``, which holds the controllers together
with the block sequencing state. ``TMR_TOP=<unit>`` with ``formal-tmr-kept``
or ``formal-tmr-merged`` runs one check on one unit. The encode sequencer is
read with the codec build's file list (``rtl/mnc_codec.f``, chosen by
``TMR_CODEC_UNITS``), the other units with ``rtl/common/common.f`` and
``rtl/fault/fault.f``. ``mnc_fault`` is elaborated with its default
configuration, which has no encoder. Job control of the codec build, with
``mnc_fault_enc`` inside it, is therefore not proved as a whole, and only
the run on ``mnc_fault_enc`` itself covers the encode sequencer.

The merged check lets eqy only build the partitions (``eqy -m``) and then
runs eqy's partition makefile itself, with the copy partitions (named
``u_copyN.value_q``) ahead of the others. It stops as soon as a strategy
reports FAIL for a copy partition, and passes with that partition's name.
A FAIL of a next-state or output partition does not count. If the run ends
without such a verdict, the check fails, whether every partition was
proved or the run stopped on an error. In eqy's own order the joined output
partition of ``mnc_fault`` (see below) comes first and takes most of the
run.

pdr keeps a counterexample as a witness file (``trace.yw`` in the
partition's engine folder) and does not replay it into a VCD, because an
earlier merged run on ``mnc_fault`` was still replaying a counterexample
when it was stopped.

The eqy setup is ``formal/tmr/tmr.eqy``. Its rules must be kept as they are:

* Only the ports, the copies' ``value_q`` bits and the ``d_i`` bits of copy
  0 are matched. The default matching also pairs combinational nets whose
  names survive in the netlist (``u_state.q_o``, ``u_state.vote``), and
  these need not carry the same function there, so the default run fails on
  the kept netlist as well.
* ``d_i`` of copy 0 is the next state that all three copies load, so it is
  a cut point between the next-state logic and the copies. The ``d_i`` of
  copies 1 and 2 are the same net and are not matched again, because a
  second name for a matched net left partitions with no driver.
* Each copy of each register is collected into a partition of its own, and
  the next state of each register into one more. A copy partition then only
  shows that the copy loads the next state, and the next-state partition
  shows that the next state reads the three copies through the vote. In a
  merged netlist both fail. ``formal-tmr`` fails unless every copy that was
  matched has a partition of its own, and reports the number of copies.
* Partitions must not be merged. With ``merge *`` the copies become internal
  state of one partition again, and the merged netlist passed in a trial.
* Outputs are amended. An output that is a slice of the voted word (for
  example ``stats_o`` or ``job_o``) is a matched net, and in the RTL the copy
  partitions read the slice through that net, while in the netlist they read
  the vote directly. Without ``amend`` the output became a free input on the
  RTL side only, and the copy partitions of ``mnc_fault_stats`` and
  ``mnc_fault_dispatch`` failed on the kept netlist with a counterexample that
  no design can produce. With ``amend`` those partitions take the output's
  RTL definition, and the output itself is still proved in its own partition.
* The partitions are proved by ABC's ``pdr`` after ``dc2`` and ``fraig``.
  Both steps only rewrite the AIG of the partition into an equivalent one,
  the second by merging nodes that SAT shows to be equal. Without them the
  product of NUM_CB and the rounded Ncb stride in the dispatch next state
  was not decided: a test module holding only that sum and product was not
  proved in 300 seconds, and was proved in 15 seconds with them.

Before the ``d_i`` match, each copy partition held its own copy as a
register whose next state read that copy again through the vote, so pdr
had to find an invariant that pairs every bit of the RTL copy with the same
bit of the netlist copy. On ``mnc_fault_dispatch`` (512 state bits) no
output of the copy partition was decided in the first passes, and the sby
time-out of 600 seconds also covers the model build, which took more than
five minutes of it on the loaded machine. With the ``d_i`` match every
partition is combinational, and 486 of the 512 next-state bits were proved
within 600 seconds by pdr alone. The remaining bits were decided only with
``dc2`` and ``fraig``.

Results
-------

The figures below come from ``make formal-tmr-kept`` and
``make formal-tmr-merged`` with ``TMR_TOP`` set to each unit, with one eqy
job each (two for the kept run of ``mnc_fault``), on a heavily loaded
machine (wall-clock time). The merged figures were taken with the merged
check described above, which stops at the first failing copy partition.

======================= ========= ========================================= ========
unit                    netlist   result                                    time
======================= ========= ========================================= ========
``mnc_tmr_probe``       kept      PASS, 3 copies                            9 s
``mnc_tmr_probe``       merged    FAIL on ``u_state.u_copy0``               5 s
``mnc_fault_wdog``      kept      PASS, 3 copies                            12 s
``mnc_fault_wdog``      merged    FAIL on ``u_state.u_copy0``               6 s
``mnc_fault_log``       kept      PASS, 3 copies                            48 s
``mnc_fault_log``       merged    FAIL on ``u_state.u_copy0``               16 s
``mnc_fault_stats``     kept      PASS, 3 copies                            20 s
``mnc_fault_stats``     merged    FAIL on ``u_state.u_copy0``               8 s
``mnc_fault_dispatch``  kept      PASS, 3 copies                            103 s
``mnc_fault_dispatch``  merged    FAIL on ``u_state.u_copy0``               29 s
``mnc_fault_ports``     kept      PASS, 3 copies                            202 s
``mnc_fault_ports``     merged    FAIL on ``u_state.u_copy1``               37 s
``mnc_fault_enc``       kept      PASS, 6 copies                            109 s
``mnc_fault_enc``       merged    FAIL on ``u_state.u_copy0``               9 s
``mnc_fault``           kept      PASS, 15 copies                           1,667 s
``mnc_fault``           merged    FAIL on ``u_log.u_state.u_copy0``         141 s
======================= ========= ========================================= ========

The kept times include the Yosys synthesis of the unit, except for
``mnc_fault``. The merged times exclude it. The synthesis took less than 7
seconds for every unit but ``mnc_fault``, whose kept netlist took 218
seconds and merged netlist 170 seconds. Each check was run on its own, and
``make formal-tmr`` has not been run as a whole. The table was taken
before job control registered its ports in ``mnc_fault_ports``. On the
RTL with the port register, ``mnc_fault_ports`` and
``mnc_fault_dispatch`` were run again, and both checks of each gave the
results of the table. ``mnc_fault`` with the port register was run again
as well: the kept netlist proved equal (PASS, 64 minutes on a loaded
machine, on the RTL before job control held encode input during a decode
load, a change of a few gates) and the merged netlist failed on
``u_ports.u_state.u_copy0`` (on the RTL of this release). The
``mnc_fault`` rows of the table are from the RTL before the port
register. On job control's RTL of this release, ``mnc_fault`` passed its
kept check in 1,561 seconds (two eqy jobs) and its merged check failed on
``u_log.u_state.u_copy0`` after 38 minutes, each run alone.

On ``mnc_fault`` eqy joins the next-state partitions of ``u_state``,
``u_log`` and ``u_stats`` with the partition of the outputs, because they
share logic, so that partition holds most of job control (3,245 outputs).
Each of the 15 copies still has a partition of its own, and the kept run
has 18 partitions. The sby run of the joined partition spends much of its
time on building the model (Yosys, ``xprop`` and the AIGER file). In the
kept run above it took nearly 18 minutes, 14.7 of them in the model build,
well inside the sby time-out of 1800 seconds. The next state of ``u_wdog``,
the last partition to start, took 7 minutes. On the AIG of an earlier run,
``dc2`` and ``fraig`` reduced the joined partition from 517,348 to 54,087
AND nodes.

In the merged netlist of ``mnc_fault`` the copies of ``u_state`` and
``u_dispatch`` are gone by name, so only the copies of ``u_log``,
``u_stats`` and ``u_wdog`` are matched, and the run has 10 partitions. Of
its 141 seconds, 134 went into reading both designs and building the
partitions, and the first copy partition (``u_log.u_state.u_copy0``) then
failed within seconds. An earlier merged run on ``mnc_fault``, which ran
the partitions in eqy's own order and replayed counterexamples into a VCD,
found a difference in the joined partition and was still replaying it when
it was stopped.
