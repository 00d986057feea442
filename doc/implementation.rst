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
mnc_regs       30,818    1,104,523     11      578,830      1.313         0
mnc_fault      56,371      987,101      0            0      1.407         0
mnc_dma        68,803    2,255,994     10      962,666      1.029         0
mnc_ratrec    333,920   16,530,358    216   11,366,111      0.878         0
mnc_sched      35,586    1,025,203      3      450,307      0.810         0
mnc_dec     1,008,569   44,200,976    575   31,531,388     -0.866        61
mnc_crc        28,167    1,100,001     13      684,071      0.063         0
ports                                                       3.737         0
total       1,562,530   67,206,897    828   45,573,373     -0.866        61
=========== ========= ============ ====== ============ ========== =========

The table records one run of ``make synth`` on commit 4afbf3a. The build
holds 171,865 registers. The timing does not close with ideal clocks
before repair, on 61 endpoints of the decoder alone, which add up to a
total negative slack of -13.2 ns. The layout estimate of synthesis meets
the clock with 0.016 ns to spare, on a path from the decoder's block
control into a flag of its lockstep sequencer (``flip_q``). The run took
6.1 CPU minutes and 4.6 GB of memory. The codec build is given in its own
section below.

Worst paths
-----------

=========== ========== ============================================== =====================================================
unit        slack (ns) from                                           to
=========== ========== ============================================== =====================================================
mnc_dec         -0.866 block state (``u_ctl.u_block.u_control``)      the P RAM's flop bank
mnc_crc          0.063 read of the hard-decision buffer macro         ``u_extract.lanes_parity_q``
mnc_sched        0.810 an edge stream's position (``cur_pos_q``)      the edge stream's state
mnc_ratrec       0.878 an engine's run position (``u_run.pos_q``)     the run position
mnc_dma          1.029 the read delivery's residue parity             an output queue's data (``g_out``)
                       (``residue_par_q``)
mnc_regs         1.313 read of the descriptor queue macro             parity of the queue answer (``out_parity_q``)
mnc_fault        1.407 one voted copy of the job state (``u_state``)  another field of the job state
ports            3.737 the W queue's pointer in the DMA               ``axi_req_o``
=========== ========== ============================================== =====================================================

A synthesis of one unit alone (``make synth SYNTH_TOP=mnc_dec
SYNTH_KEEP=``, and the same for the other units, with the unit test file
list for the encode units) gave these worst slacks on commit b92e41d:
-1.27 ns for the decoder with 398 failing endpoints, from its block state
into the forward register's parity and the P RAM's flop bank, +0.67 ns
for the DMA at its read data ports, and +2.07 ns for job control (see the
job-control chapter). On commit 014b9d7 rate recovery alone gave
+1.12 ns and the register unit alone +2.41 ns (see their chapters), and
job control alone gave +3.06 ns on commit 4c72428. A unit alone
meets its ports with the constraints' default input and output delays, so
a unit figure alone does not show that the build meets the clock.

Whole builds of RTL that differs only in other units can move a unit's
slack by more than a nanosecond. The decoder RTL of 0a8f474 gave -4.10 ns
in the whole build of 0a8f474 and -2.32 ns in the whole build of 093fce0,
and rate recovery, whose RTL is the same in 093fce0 and f726775, gave
-2.03 ns in the whole build of f726775.

The paths of a unit also come out slower in the whole build than alone.
Synthesis builds for its own estimate of the layout (wires, clock tree and
port buffers), while the slacks above are taken with ideal clocks, with
wires estimated from fan-out alone and before any repair, and these wires
come out heavier in the whole build. A net of job control with one load
had 6.4 fF alone and 8.0 fF in the build, so each cell of a path is slower
there, and the paths of job control, of some 60 small cells from the voted
state to the next state, took 1.17 to 1.30 times their delay alone.

Decoder control timing
----------------------

The decoder's control keeps its paths short as follows.

=================================== ===================================================
path                                structure
=================================== ===================================================
edge output of the schedule unit    the edge buffer holds three entries, and an edge
through the column select into the  from the schedule unit always waits in an entry
registered scoreboard entry         behind the head, so the entry is selected by a
                                    flop; this adds one cycle at the start of a block
                                    and none per issue
block state (``Zc``) through two    the product of the thresholds with ``Zc`` is
multipliers into the scaled bin     registered before the product with the layer
thresholds (``u_iter.scaled_q``)    count
failed-lane counts and sign flips   both are registered as they arrive and folded
of the lanes into the iteration     into the results a cycle later, still in time
results (``u_iter``)                for the decision that follows the layer
head column through the direct      the compare is registered before the hold flag
lookup into the scoreboard entry
check
=================================== ===================================================

The runs below are of ``make synth`` and of the decoder alone (``make synth
SYNTH_TOP=mnc_dec SYNTH_KEEP=``) on commit f726775, whose decoder control
has this structure. The control columns count the endpoints inside
``mnc_dec_ctl`` (``u_ctl``), the decoder columns all endpoints of
``mnc_dec``.

============== ======= ========== ========= ========== ========== ========= ==========
run            commit  decoder    decoder   decoder    control    control   control
                       worst (ns) failing   total (ns) worst (ns) failing   total (ns)
============== ======= ========== ========= ========== ========== ========= ==========
whole build    f726775     -1.388       675     -185.3     -0.671        11       -2.2
decoder alone  f726775     -1.314       718     -189.1     -0.591         4       -2.0
============== ======= ========== ========= ========== ========== ========= ==========

The failing endpoints of the decoder are in its datapath (the P RAM flop
bank, the forward register and its parity, the shifter input and ``|Q|``),
from the block state or the record RAM. The one control path that fails is
the sign flip of each half (an OR over 192 lanes in the datapath) into its
register in the iteration state (-0.67 ns in the whole build), which only a
shorter flip in the datapath can mend. The whole build also shows seven
endpoints at -0.03 ns from the channel-buffer read through the parity flush
into the edge buffer head.

Job control timing
------------------

The reports and handshakes are registered at the boundary of job control,
so neither the stage reports nor other units' outputs reach its failing
paths. Its paths from the voted state to the next state are kept short as
follows.

========================================= =======================================================
path                                      structure
========================================= =======================================================
oldest-job select and 24-bit watchdog     each timer is compared a cycle ahead with the next
compare into the retry counts and the     cycle's limit of both jobs, and the trip selects a
statistics                                registered flag
retries of the stage reports through the  the retries of a cycle wait in a register and are added
8-bit saturating add into a block's       in the next cycle, and the retry limit is compared with
retry count                               the unsaturated sum of the count and the waiting retries
job select and region end adder into the  each block keeps the end of its HARQ region from its
HARQ holds                                allocation
final commit and retries into the job     the statistics count them a cycle later from a register
statistics                                of their own, and a record waits until none is left
                                          for its job
two block sizes and an input address into each job keeps the sum of its two block sizes
the next input address
slot release and allocation into the      the abort clears, the withdrawal of commands, the
abort clears, the decode choice and the   checks that apply a command choice, the decode choice
older-slot pointer                        and the older-slot pointer read the voted slots or the
                                          state after the events, and each block keeps the
                                          HARQ_STORE flag of its job
26-bit address adder between the voted    the input addresses of the next allocation are summed
state and the slot allocation             in two cycles into registers, the block sizes and the
                                          lower halves first, so a job takes a slot at most every
                                          third cycle
store length product and region end adder the dispatch pipeline multiplies out the length and
into the job's store range                adds the HARQ address in two halves, each in a cycle of
                                          its own
divisor product and shift into the k0     the dispatch pipeline forms the divisor of the first
division                                  step, and each step halves it
stage matches, retry sums and retry limit the encode sequencer registers its reports, and job
compare of the encode sequencer into the  control takes them a cycle later
fault log and the job state
memory-error reports of the units through the sums of a cycle wait in the statistics lag
the per-job sums into the statistics      register, and the retries wait there per source
dispatch and record handshakes into the   the counting flags of the jobs select the error sums
statistics                                at the end
========================================= =======================================================

Four of these are seen at the ports. A record follows one cycle later when
a watchdog trip of the unload stage or a memory error is charged to the job
in the cycle before it, a job takes a slot at most every third cycle, a
descriptor is dispatched seven cycles after its request, and an encode job
finishes or faults one cycle after the stage report that ends it.

Codec build
-----------

The codec build is synthesized with the script, libraries and constraints
of ``make synth``. The CRC attach stage, the encoder, the rate matcher and
the encode sequencer inside job control are kept as modules as well, so
that the summary lists them.

.. code-block:: sh

   make synth-codec

The netlist and the reports are written to ``build/synth_codec``. The table
records one run on commit 4afbf3a. Its columns are those of the
decode-only table. The encode sequencer's figures are also counted in job
control.

================= ========= ============ ====== ============ ========== =========
unit              cells     area (um2)   macros macro area   worst      failing
                                                (um2)        slack (ns) endpoints
================= ========= ============ ====== ============ ========== =========
mnc_regs             31,070    1,104,298     11      578,830      0.734         0
mnc_fault            65,091    1,116,493      0            0     -0.474         9
mnc_dma              70,111    2,272,139     10      962,666      0.845         0
mnc_ratrec          334,322   16,525,760    216   11,366,111      1.038         0
mnc_sched            60,666    1,418,818      3      450,307      1.202         0
mnc_dec           1,008,113   44,203,337    575   31,531,388     -0.408        26
mnc_crc              28,093    1,100,502     13      684,071      0.358         0
mnc_crc_attach       37,610      776,742      5      263,104      0.548         0
mnc_enc              70,777    2,427,172     26    1,368,143      2.296         0
mnc_ratmatch         86,564    2,132,520     10      962,666      1.909         0
mnc_fault_enc         4,537       74,086      0            0      1.207         0
ports                                                             4.203         0
total             1,792,722   73,080,755    869   48,167,287     -0.474        35
================= ========= ============ ====== ============ ========== =========

The build holds 199,957 registers, and its failing endpoints add up to a
total negative slack of -7.7 ns. The layout estimate of synthesis meets
the clock with 0.009 ns to spare, on a path from the decoder's block
control into a flag of its lockstep sequencer (``core_failed_q``). The
run took 7.4 CPU minutes and 5.0 GB of memory. The encode path adds 31 macros
of 64 words (26 for the encoder's codeword buffers and 5 for the CRC
attach stage's beat buffer) and the rate matcher's 10 macros of 256 words
to the macros of the decode-only build.

=============== ========== ============================================== =====================================================
unit            slack (ns) from                                           to
=============== ========== ============================================== =====================================================
mnc_fault           -0.474 one voted copy of the job state (``u_state``)  another field of the job state
mnc_dec             -0.408 block state (``u_ctl.u_block.u_control``)      the P RAM's flop bank
mnc_crc              0.358 the block state of the output stage            its stream state (``u_stream_tmr``)
                           (``u_block_tmr``)
mnc_crc_attach       0.548 read of the beat buffer macro                  word parity (``mem_parity_q``)
mnc_regs             0.734 read of the descriptor queue macro             parity of the queue answer (``out_parity_q``)
mnc_dma              0.845 the read delivery's memory word                its client state (``u_clients``)
                           (``mem_word_q``)
mnc_ratrec           1.038 read of a channel RAM macro                    parity of a chunk write's base word
                                                                          (``u_buf.w_base_par_q``)
mnc_sched            1.202 an edge stream's position (``cur_pos_q``)      the edge stream's state
mnc_fault_enc        1.207 one voted copy of job control's job state      the encode sequencer's report register
mnc_ratmatch         1.909 a reader's start flag (``init_q``)             the reader's position (``pos_q``)
mnc_enc              2.296 the encode edge stream's layer count           the core's shift (``u_core.kb_shift_q``)
ports                4.203 the W queue's pointer in the DMA               ``axi_req_o``
=============== ========== ============================================== =====================================================

Every unit but job control and the decoder meets the clock. Job control's
path from its own voted job state into the next state (-0.474 ns) has the
same RTL as in the decode-only build, where it meets by 1.407 ns.

The slacks of a unit can differ between the two builds by more than a
nanosecond even where its RTL is the same. In the runs on 4afbf3a job
control gave +1.407 ns and -0.474 ns, and the decoder -0.866 ns and
-0.408 ns. A unit figure from one build therefore does not show how the
other build will time.

The encode units keep their paths short as follows.

=============== ================================================ ===============================================
unit            path                                             structure
=============== ================================================ ===============================================
mnc_crc_attach  40-bit sum of the read address                   the sum is split into two 20-bit halves over two
                                                                 setup steps
mnc_crc_attach  beat buffer read into the word parity            the parity of a memory word is folded one cycle
                                                                 later from registered 4-bit partial sums
mnc_crc_attach  packer room into the beat buffer read enable     the room and the next read are compared for both
                                                                 outcomes of the consume ahead of the select
mnc_crc_attach  output handshake and block state into the        the outcomes with and without a consume are
                packer's accumulator                             formed from registers and the word, with the
                                                                 fill less the next consume kept in the voted
                                                                 control, and the handshake selects last
mnc_crc_attach  rewind count into the carried TB CRC             every count of steps back is one parity per
                                                                 bit over a map computed at elaboration, and
                                                                 the count selects at the end
mnc_crc_attach  beat buffer read through the SECDED decoder      the held beat is kept as read, with the errors
                into the held beat                               already reported for it
mnc_crc_attach  DMA output-queue pointer through the DMA's       every read beat is registered before its check
                queue correction and the beat's SECDED encoder   bits are formed, in two copies compared at the
                into the beat buffer flop bank                   write and with voted flags, one cycle more per
                                                                 block
mnc_ratmatch    reader's pop decision into its stream queues     group and pop share kept in registers, chunk
                                                                 placed ahead of the pop shift
mnc_ratmatch    reader's share decrement                         split at the chunk width with the borrow
                                                                 selecting a decremented high part
mnc_ratmatch    reader's chunk size into its position and room   the sums after a whole chunk and after the
                to the wrap                                      share's last part are formed beside the
                                                                 compares, which select at the end
mnc_ratmatch    column handshake and restart of a fill into its  the outcomes of an appended column, a restart
                accumulator, count and length                    and no column are formed from registers and
                                                                 the column bits, and the handshake selects
                                                                 among them last
mnc_ratmatch    fill's next take                                 selected by compares against twice ``Zc`` beside
                                                                 the subtractions
mnc_ratmatch    lifting size of a fill into its take of column   the take is formed one cycle after the counts
                3                                                it starts from, within the refill wait
mnc_ratmatch    saved start state through the 40-bit sum of the  the sum is split into two 20-bit halves, and the
                write request address                            low half with its carry is registered with the
                                                                 geometry
mnc_enc         schedule unit's edge handshake into the codeword the buffer read is issued from the registered
                buffer read enable                               edge, one cycle later
=============== ================================================ ===============================================

The encoder's registered read adds one cycle to each pass (725 cycles for
a BG1 block, see the encoder chapter).


RAM macros
----------

Every RAM wrapper above 4,096 bits maps onto the two-port and one-port SRAM
macros. A two-port RAM is split into 32-bit columns and a one-port RAM into
64-bit columns, one macro each. Arrays of up to 79 words use 64-word macros,
and the words past 64 are kept in a flop bank beside the macros.

A read of a flop-bank word normally leaves the macros disabled. When the
``MacroReadAll`` parameter of ``mnc_ram_1r1w`` is set, the macros are read
on every read at the address taken modulo 64, and only the flop-bank
select and its read register decode the address. This keeps the address
off a late read enable. The macro word of such a read is not used, but the
macros have no collision handling, so the caller must not write the
wrapped address in the same cycle. Only the channel RAMs of rate recovery
set it.

The 64-word two-port macro (``RM_IHPSG13_2P_64x32_c2``) has no bit mask and
writes whole words, while the other macros have one. In that macro every
segment of a RAM's write mask is given columns of its own, so the P RAM and
the record RAM, which are written one half at a time, take
``2 × ceil(width / 64)`` macros. The bits that fill up the last column of a
segment are written as zero under the mask bit of that segment, so a column
of the 64-word macro is written whole or not at all. The wrapper fails
elaboration on any other layout, and ``make lint-macros`` (part of
``make lint``) elaborates the three builds, and the codec build in
``MncCfgCodec96``, with ``rtl/common/macros.f`` and the kit's SRAM models.

The table counts the macros of the whole build.

=================================== ====== =========== =============
macro                               count  area (um2)  total (um2)
=================================== ====== =========== =============
RM_IHPSG13_2P_64x32_c2                802       52,621    42,201,948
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
check-node records (``u_rec_ram``)  dec        208  10,945,143
Q FIFO (``u_q_ram``)                dec        134   7,051,198
P RAM (``u_p_ram``)                 dec        110   5,788,297 4 x 3,504 bits
residue RAM (``u_res_ram``)         dec        110   5,788,297
hard-decision buffer                crc         13     684,071
descriptor queues                   regs        11     578,830
=================================== ====== ======= =========== ==================

The 64-word macros take 42.2 mm2 of the 45.6 mm2 of macros. Such a macro
holds 2,048 bits in 52,621 um2, where the 512-word two-port macro holds
16,384 bits in 150,650 um2. Both tables count the macros of ``make synth``
on commit b92e41d.

Decoder memories
~~~~~~~~~~~~~~~~

The fractional bit of the decoder arithmetic (``FracBits`` = 1) widens
four of the decoder's memories. A lane's share of a word is 9 bits in the
P RAM (``PWidth``), 17 bits in the record RAM (two magnitudes of
``MsgMagWidth`` bits and the 5-bit index), 11 bits in the Q FIFO (``Q``
and two signs) and 9 bits in the residue RAM (the 8-bit residue and a
sign), against 8, 15, 10 and 8 bits without it. The parity bits per word
do not depend on it, because the groups are counted in lanes. The sign RAM
has the same size in both. Each memory maps onto 64-word macros as given
under RAM macros, so the Q FIFO and residue RAMs take ``ceil(width / 32)``
macros and the P RAM and record RAM ``2 × ceil(width / 64)``, and the P RAM
keeps its four words past 64 in a flop bank. The table gives each memory
without and with the fractional bit.

============= ===== =================== ============= ================= ===========
memory        words bits, 384 lanes     macros, 384   bits, 96 lanes    macros, 96
============= ===== =================== ============= ================= ===========
P RAM         68    212,160 to 238,272  98 to 110     53,040 to 59,568  26 to 28
record RAM    46    269,376 to 304,704  184 to 208    67,344 to 76,176  46 to 52
Q FIFO RAM    32    124,416 to 136,704  122 to 134    31,104 to 34,176  31 to 34
residue RAM   32    99,840 to 112,128   98 to 110     24,960 to 28,032  25 to 28
growth              86,016              60            21,504            14
============= ===== =================== ============= ================= ===========

The fractional bit costs 60 macros and 3.16 mm2 of macro area in the
384-lane decoder, and its P RAM flop bank is 4 x 3,504 bits against
4 x 3,120. In the 96-lane build it costs 14 macros and 0.74 mm2, and the
flop bank is 4 x 876 bits against 4 x 780. Two fractional bits (10-bit
``P``, 7-bit magnitudes) would cost 120 and 30 macros. The 384-lane
figures were counted by ``make synth SYNTH_TOP=mnc_dec SYNTH_KEEP=`` on
commit 79c99a3, without the fractional bit, and on commit 89dac28, with
it: 501 and 561 macros of 64 words beside the sign RAM's 13 macros of 512
words, 28.32 and 31.48 mm2 of macro area, 11.32 and 12.63 mm2 of cells
beside the macros and 70,777 and 77,503 registers. Both runs packed the
record RAM's halves into shared columns, one macro fewer than the table
gives. The same run on commit 848deeb, whose RAM wrapper gives each mask
segment whole columns, gives 562 macros of 64 words and 31.53 mm2 of macro
area. The 96-lane figures follow from the RAM wrapper's mapping rules,
which the 384-lane runs confirm, and were not synthesized.

The same two runs give the timing of the decoder alone, with ideal clocks
before repair. The path groups are the paths between the registers and
macros named, taken with ``report_checks -from -to`` after the synthesis,
and each endpoint counts once, at its worst path within the group.

=========================================== ============== ===============
paths                                       79c99a3        89dac28
=========================================== ============== ===============
``α`` and check-node registers into the P   -0.806 ns, 332 -1.056 ns, 287
write (P RAM, flop bank, forward register)  failing,       failing,
                                            -91.5 ns       -79.5 ns
Q FIFO and residue RAM into the P write     +1.138 ns      -0.288 ns, 5
                                                           failing,
                                                           -1.3 ns
Q FIFO and residue RAM into the read        +1.699 ns      +0.533 ns
shifter input (forwarded source select)
record and sign RAM into the ``Q``          -0.920 ns, 76  +0.593 ns
registers                                   failing,
                                            -23.1 ns
whole decoder                               -3.045 ns, 476 -1.438 ns, 351
                                            failing,       failing,
                                            -170.1 ns      -99.4 ns
=========================================== ============== ===============

With the fractional bit, the widened normalization path into the first
write fails at 287 endpoints, by up to 1.056 ns, and the Q FIFO path into
the P RAM's flop bank and the forward register's parity fails at five
endpoints. Synthesis maps the product and sums of these paths as ripple
adders, because its own estimate of the layout meets the clock (with
0.03 ns to spare on 89dac28). The two paths are listed among the missed
targets. With two fractional bits (commit 1971588) the same run gave
-1.836 ns with 3,415 failing endpoints on the normalization path and 3,760
failing endpoints and -1,192.7 ns on the whole decoder.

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
boundary. A path from a register of one unit through a second unit into a
register of a third takes the whole period, and a path between two
neighbours takes 85 % of it:

========================================= ===================
part of a path                            share of the period
========================================= ===================
register to output in the driving unit    35 %
wires and gates of the top, each crossing 5 %
input straight to output in a unit        10 %
input to register in the receiving unit   45 %
========================================= ===================

A path may pass straight through one unit only. The constraints give the
shares as port delays:

=================================== ====================== =============
ports                               maximum delay          minimum delay
=================================== ====================== =============
inputs                              55 % of the period     0.2 ns
reset input ``rst_ni``              20 % of the period     0.2 ns
read data and descriptor inputs     65 % of the period     0.2 ns
outputs                             65 % of the period     -0.2 ns
read data and descriptor outputs    55 % of the period     -0.2 ns
an input straight to an output      130 % of the period
=================================== ====================== =============

Two interfaces move 10 % of the period from the receiving to the sending
unit, because the sending unit drives them from a queue or its SRAM macro
with no register before the port:

=============== ================= ================================================ ===============
sending unit    outputs (45 %)    receiving units and inputs (35 %)                receiver's use
=============== ================= ================================================ ===============
``mnc_dma``     ``rd_data_o``     ``mnc_ratrec`` (``llr_data_i``,                  2.17 ns
                                  ``harq_data_i``), ``mnc_sched``
                                  (``img_data_i``), ``mnc_crc_attach``
                                  (``rd_data_i``)
``mnc_regs``    ``desc_o``        ``mnc_fault`` (``desc_i``)                       1.20 ns
=============== ================= ================================================ ===============

The receiver's use is the longest path from those inputs to a register,
with setup and clock uncertainty, at the slow corner in the routed units
laid out with the uniform split (the receiving budget of 45 % is 7.03 ns). None
of these inputs reaches an output of its unit. Rate recovery's channel
read data (``ch_rd_data_o`` and ``ch_rd_err_o``) keeps the uniform split,
because it leaves a register through the SECDED decode only.

The maximum delay from an input to an output is the sum of the input
delay, the output delay and the 10 % of the unit, because the input delay
counts in the arrival of such a path and the output delay in its
requirement. It stays at 130 % on the ports whose budget is moved, so a
path through a unit into a moved output gains the 10 % that its receiver
gave up, and a path from a moved input out of its unit would have none. It
is checked without clock latency. The input delay of the reset is shorter
because it comes from the synchronizer's register with no logic after it.
A register changes its output no sooner than 0.2 ns after the edge at the
fast corner, so the inputs assume that much hold, and every output is held
for as long (a minimum output delay of -0.2 ns).

The delays are given against a port clock (``clk_port``), a copy of the
clock that reaches no pin. The registers of the neighbouring units see the
top's clock as late as the unit's own registers do, so once the clock tree
is built, ``syn/pnr/cts.tcl`` defines the port clock anew as a propagated
copy of the clock at one register clock pin, the one whose arrival is
nearest the mean of all register clock pins at both corners, and only
then runs the flow's timing repair of that step. The port clock thus
arrives late at the slow corner and early at the fast one, and follows
the tree through routing and the final extraction. Within one corner a
setup check and a hold check at a port take the same arrival. A source
latency on the copy can't do this, because one value serves both corners
(the fast corner's insertion delay is about half the slow one's), and
under on-chip variation a hold check at an output captures at the late
value. The flow settings are in ``syn/pnr/config.mk``:

========================== ====================================================
setting                    value
========================== ====================================================
corners                    slow (1.08 V, 125 C) and fast (1.32 V, -40 C) for the
                           cells, the macros' slow (1.08 V, 125 C) and fast
                           (1.32 V, -55 C) Liberty with them
floorplan                  40 % core utilization, placement density 0.60
                           (0.50 for ``mnc_regs``, whose global routing ended
                           congested at the die edge at 0.60)
macros                     every SRAM macro the RAM wrappers may map to, placed
                           by the flow with a 10 um halo
power grid                 ``syn/pnr/pdn.tcl``: the platform's core grid, with
                           the macros' ``VDD!``, ``VDDARRAY!`` and ``VSS!``
                           joined to VDD and VSS by Metal5 stripes over their
                           Metal4 pins
setup                      repaired to 0 ns (to 0.3 ns in ``mnc_dec``, whose
                           setup slack drops by up to 0.25 ns in detailed
                           routing)
hold                       repaired with a 0.2 ns margin (0.4 ns for
                           ``mnc_dec``, whose hold slack into its SRAM macros
                           drops by up to 0.35 ns in detailed routing)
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

The figures are those of ``make pnr-report`` after
``make pnr-unit PNR_UNIT=<unit> PNR_CORES=2`` on each unit, up to three
units at a time, with the layout scripts and constraints of commit
710fcd3, and for the decoder of commit e5dc314, which sets the decoder's
setup and hold margins. The register unit, the rate matcher and the CRC
attach stage were laid out on commit 4f98e94, rate recovery on commit
014b9d7, and job control, the DMA, the schedule unit, the output stage
and the encoder on commit 4afbf3a. The routed netlists of the first four
are proved equal to the RTL of 014b9d7, which is the RTL of these units
in 4afbf3a (equivalence section). The decoder was laid out on commit
7d9799d. Its RTL differs from that of 4afbf3a only in the RAM wrapper,
whose flop-bank read enable was rewritten as the same Boolean function
when the wrapper got the parameter that only rate recovery sets. That was
read from the RTL, not proved on the decoder's layout.
Cells are the standard cells after the flow, without fill, and the area includes the
macros. Slacks are in ns and DRC counts the router's violations.

================== ======= ========== ====== ========== ========== ========= ========= === ======== ======
unit                 cells area (um2) macros setup slow setup fast hold slow hold fast DRC unrouted result
================== ======= ========== ====== ========== ========== ========= ========= === ======== ======
``mnc_regs``        40,970  1,208,370     11      0.975      3.923     0.457     0.179   0        0 pass
``mnc_fault``       65,699  1,078,730      0      1.606      3.692     0.322     0.149   0        0 pass
``mnc_dma``         91,503  2,471,430     10      0.239      1.002     0.389     0.151   0        0 pass
``mnc_ratrec``     297,575  7,920,870     72      0.171      3.118     0.409     0.087   0        0 pass
``mnc_sched``       45,199  1,127,490      3      0.282      3.155     0.342     0.156   0        0 pass
``mnc_dec``        408,527 13,147,500    146      0.169      0.970     0.294     0.154   0        0 pass
``mnc_crc``         21,252    517,616      4      0.467      1.095     0.325     0.136   0        0 pass
``mnc_crc_attach``  31,748    706,830      5      1.704      3.725     0.331     0.172   0        0 pass
``mnc_enc``         24,759    772,650      8      0.081      0.940     0.359     0.192   0        0 pass
``mnc_ratmatch``   121,343  1,772,400      0      0.116      0.958     0.313     0.185   0        0 pass
================== ======= ========== ====== ========== ========== ========= ========= === ======== ======

Every unit passes, routed with no DRC violation and no unrouted net. Rate
recovery's worst setup path at the slow corner runs from its decoder read
word register (``u_buf.dec_word_q``) through the SECDED decode to
``ch_rd_data_o``.

The decoder's margins in the settings table cover the slack that its
detailed routing takes. With the margins of the other units (commit
710fcd3) detailed routing took 0.25 ns of setup and 0.35 ns of hold from
the slacks that the repair after global routing left, and the decoder
failed by -0.244 ns of setup (residue RAM into the P RAM's flop bank) and
-0.067 ns of hold (into the Q RAM macro).

Gate-level checks
-----------------

The synthesized netlist of the 96-lane build is simulated in four states
with the kit's cell models and the kit's behavioral models of the SRAM
macros, without delays. Synthesis for this test uses the script,
libraries and constraints of ``make synth`` and keeps no unit, so the
netlist is flat apart from the TMR copies and the lockstep copies, which
the RTL marks to be kept.

.. code-block:: sh

   make netlist-synth JOBS=2      # flat netlist in build/netlist/synth
   make netlist-test              # smoke test on the netlist
   make netlist-reset-x           # reset from unknown state
   make netlist-test NETLIST_FILE=<netlist>

The testbench top ``dv/tb/tb_netlist.sv`` (file list
``dv/tb/tb_netlist.f``) uses the host, scoreboard, memory model and job
helpers of the RTL testbench. The RTL testbench itself cannot run on the
netlist, because its tests force and read internal signals by name, so the
netlist top has two tests of its own:

=========== ================================================================
test        what it does
=========== ================================================================
``smoke``   the RTL smoke test: bring-up, schedule load, one BG2 block at
            ``Zc`` = 16 (K' = 160, E = 480, Qm = 2) from a noisy all-zero
            codeword, then the memory compare and the record checks
``reset_x`` a reset, an ID register read, 256 idle cycles and a second
            read
=========== ================================================================

No flop, latch or macro word is given a start value and nothing is
forced, so the netlist starts unknown. The control outputs are sampled at
every falling clock edge: ``pready``, ``pslverr``, ``aw_valid``,
``w_valid``, ``b_ready``, ``ar_valid``, ``r_ready`` and ``irq_o``. An
unknown value on any of them after the release of the first reset fails
the test. Unknown values during reset are counted and printed. A test also
fails if no control output was unknown before the first reset, because it
then did not start from unknown state, and if no sample was taken after
the release. The run must end with the test's own ``PASS`` line, and the
simulator must exit with 0.

========================== ============================================== ============
target                     result on cc21b48 (the RTL of 4afbf3a)         time
========================== ============================================== ============
``make netlist-synth``     768,375 cells, 103,094 registers, 246 SRAM     150 s of CPU
                           macros
``make netlist-reset-x``   PASS: 8 of the 8 control outputs unknown       3 s
                           before reset, none unknown in reset or in
                           the 263 cycles after it
``make netlist-test``      PASS: 44 AR and 1 AW bursts, 20 bytes          9 s
                           compared, no control output unknown in the
                           2,008 cycles after reset
========================== ============================================== ============

The times are wall-clock times on a shared machine, the simulation times
including compilation. The macros are 229 two-port macros of 64 words, 10
of 256 words and 4 of 512 words, and 3 single-port macros of 512 words.
A RAM with a write mask on the 64-word two-port macro takes whole columns
for each mask segment. The wrapper enables the macro on every access when
the RAM has no flop bank, and on every read when ``MacroReadAll`` is set.

The event registers of the units hold each event twice and replace a
mismatching event by a parity event, so an event must carry no field that
depends on unknown data while it is not valid. The write-back event of the
rate recovery buffer clears its fields while no word is read, because its
corrected and uncorrectable bits come from the channel RAM, whose words
are unknown after power-up. Otherwise the comparison of the two copies is
unknown in the netlist, and the fault bit of IRQ_STATUS reads unknown
seven cycles after the reset is released.

Each unit's netlist is proved equal to its RTL by the equivalence checker,
in the configuration that the layout flow gives the unit:
``MncCfgZMax96`` for the decode units and the decoder with its shifter,
and ``MncCfgCodec96`` (``EQUIV_CODEC_CFG``) for the CRC attach stage, the
encoder and the rate matcher.

.. code-block:: sh

   make equiv-unit EQUIV_UNIT=mnc_crc         # synthesizes the unit, then the proof
   make equiv-unit EQUIV_UNIT=mnc_crc EQUIV_NETLIST=<netlist>
   make equiv-units                           # every unit, synthesized
   make equiv-routed                          # every unit, from build/pnr/<unit>

``EQUIV_NETLIST=synth`` (the default) synthesizes the unit alone with
registers of the same polarity and takes the stages of that run as hints.
A given netlist, such as the routed ``6_final.v`` of a unit, is proved
without hints, unless ``EQUIV_HINTS`` names the stages of the synthesis
that produced it. ``EQUIV_RTL_ROOT`` reads the RTL of another checkout,
so that a routed netlist is compared with the RTL it was built from.

The proof has the following settings:

=================== ===========================================================
setting             value
=================== ===========================================================
clock               ``clk_i``, the only clock of every unit
registers           free, in the one-way mode (every power-up of the netlist
                    acts as one of the RTL)
SRAM macros         black boxes, compared at their pins
unknown values      any value where the reference's findings name an unknown
                    value, an undriven net or a full or parallel case, and
                    else none
wall budget         1,200 s (``EQUIV_WALL``)
verdict             only exit 0 passes, and every other exit, no answer
                    included, fails the target
=================== ===========================================================

The reference of every unit but job control names unknown values, from
reads past the end of an array or a constant table (for example in the
DMA's write side), so those units were proved with the unknown values of
the RTL free to take any value that serves. The synthesized units were
proved with ``make equiv-units JOBS=2``, every unit at two threads and
the codec units in ``MncCfgCodec96``: the register unit, the rate matcher,
the CRC attach stage and rate recovery on commit 014b9d7, and the other
six units on commit 4afbf3a. The RTL of every unit is the same in its
commit and in 4afbf3a. The routed netlists (``6_final.v`` of each unit in
the layout results above) were proved against the same RTL with ``make
equiv-routed EQUIV_UNITS=<units> EQUIV_THREADS=2``, with a wall budget of
3,600 s on 014b9d7 and 1,200 s on 4afbf3a. The decoder's routed netlist
of 7d9799d was not checked again. The times are those of the checker on
a machine loaded by other runs.

================== ======== ============== ================= ===================
unit               commit   synthesized    routed            routed result
================== ======== ============== ================= ===================
``mnc_regs``       014b9d7  10 s, equal    4 s               equivalent
``mnc_fault``      4afbf3a  89 s, equal    37 s              equivalent
``mnc_dma``        4afbf3a  52 s, equal    156 s             no answer (exit 2)
``mnc_ratrec``     014b9d7  109 s, equal   79 s              equivalent
``mnc_sched``      4afbf3a  27 s, equal    57 s              equivalent
``mnc_crc``        4afbf3a  17 s, equal    3 s               equivalent
``mnc_dec``        4afbf3a  205 s, equal   899 s on 7d9799d  no answer (exit 2)
``mnc_crc_attach`` 014b9d7  14 s, equal    13 s              equivalent
``mnc_enc``        4afbf3a  14 s, equal    27 s              equivalent
``mnc_ratmatch``   014b9d7  33 s, equal    36 s              equivalent
================== ======== ============== ================= ===================

For ``mnc_dma`` the checker found no relation between the registers of
the RTL and of the routed netlist, as in its earlier runs (288 registers
of the RTL without a partner on 7d9799d), and proposed naming the reset.
The routed netlist is flat, with the TMR copies named
``u_copy0/value_q``, where the stages of synthesis keep the copies as
modules. ``make equiv-routed-hints`` repeated the layout synthesis byte
for byte on 7d9799d, and its proof was stopped after 120 s without a
verdict. For ``mnc_dec`` the checker found no relation between the
registers of the RTL and of the routed netlist (exit 2 after 899 s on
7d9799d). With the stages of its repeated layout synthesis as hints
(``make equiv-routed-hints``, byte for byte the same netlist) it ended the
same way after 1,190 s.

A copy of the synthesized ``mnc_crc`` netlist of 7d9799d with one NAND
gate changed into an AND gate was found not equivalent (exit 1, 5 s), and
the target failed.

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
partition's engine folder) and does not replay it into a VCD, because the
replay of a counterexample of the joined partition of ``mnc_fault`` had not
ended when its run was stopped.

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
  state of one partition again, and the merged netlist passes.
* Outputs are amended. An output that is a slice of the voted word (for
  example ``stats_o`` or ``job_o``) is a matched net, and in the RTL the copy
  partitions read the slice through that net, while in the netlist they read
  the vote directly. Without ``amend`` the output becomes a free input on the
  RTL side only, and the copy partitions of ``mnc_fault_stats`` and
  ``mnc_fault_dispatch`` fail on the kept netlist with a counterexample that
  no design can produce. With ``amend`` those partitions take the output's
  RTL definition, and the output itself is still proved in its own partition.
* Next states are amended for one another. A register's next state can feed
  the next state of another register, and one side may read the cut net
  while the other rebuilds the value from the copies (the statistics read
  the upset's job through the next oldest-job bit in the RTL). Each
  next-state partition, named by bit 0 of its ``u_copy0.d_i``, therefore
  takes the RTL definition of the others.
* Next-state bits that the netlist ties to a constant are amended for the
  copy partitions. The netlist's copies load the constant, while the RTL's
  copies load the free cut input. ``formal/tmr/tied.ys`` lists those bits
  of the netlist before each run, and the make file turns the list into an
  ``amend`` rule. In ``mnc_fault`` they are bits 21 and 25 of the
  statistics lag register, the high bit of each job's retry count, which
  sums three single bits. The list is taken from the netlist only.
* The partitions are proved by ABC's ``pdr`` after ``dc2`` and ``fraig``.
  Both steps only rewrite the AIG of the partition into an equivalent one,
  the second by merging nodes that SAT shows to be equal. Without them the
  product of NUM_CB and the rounded Ncb stride in the dispatch next state
  was not decided: a test module holding only that sum and product was not
  proved in 300 seconds, and was proved in 15 seconds with them.

Without the ``d_i`` match, each copy partition holds its own copy as a
register whose next state reads that copy again through the vote, so pdr
must find an invariant that pairs every bit of the RTL copy with the same
bit of the netlist copy. On ``mnc_fault_dispatch`` (512 state bits) no
output of such a copy partition was decided in the first passes, and the
sby time-out of 600 seconds also covers the model build, which took more
than five minutes of it on the loaded machine. With the ``d_i`` match every
partition is combinational, and 486 of the 512 next-state bits were proved
within 600 seconds by pdr alone. The remaining bits were decided only with
``dc2`` and ``fraig``.

Results
-------

The figures below come from ``make formal-tmr-kept`` and
``make formal-tmr-merged`` with ``TMR_TOP`` set to each unit and
``TMR_JOBS=2``, one run at a time on a shared machine (wall-clock time,
synthesis of the unit included). ``mnc_fault`` was run on commit 4afbf3a,
``mnc_fault_dispatch``, ``mnc_fault_stats`` and ``mnc_fault_enc`` on
commit 4c72428, whose job-control RTL is that of 4afbf3a, and the other
units on commit 2ff2866, whose own files are those of 4afbf3a. On
4c72428 each kept check of those three passed and each merged check
failed, but their copy counts, failing copies and times were not
recorded, so their rows give the earlier runs on 2ff2866 and 666a729.
The merged check stops at the first failing copy partition.

======================= ========= ========================================= ========
unit                    netlist   result                                    time
======================= ========= ========================================= ========
``mnc_tmr_probe``       kept      PASS, 3 copies                            1 s
``mnc_tmr_probe``       merged    FAIL on ``u_state.u_copy0``               6 s
``mnc_fault_wdog``      kept      PASS, 3 copies                            6 s
``mnc_fault_wdog``      merged    FAIL on ``u_state.u_copy0``               7 s
``mnc_fault_log``       kept      PASS, 3 copies                            20 s
``mnc_fault_log``       merged    FAIL on ``u_state.u_copy0``               9 s
``mnc_fault_stats``     kept      PASS, 6 copies                            9 s
``mnc_fault_stats``     merged    FAIL on ``u_lag.u_copy0``                 8 s
``mnc_fault_dispatch``  kept      PASS, 3 copies                            75 s
``mnc_fault_dispatch``  merged    FAIL on ``u_state.u_copy0``               51 s
``mnc_fault_ports``     kept      PASS, 3 copies                            5 s
``mnc_fault_ports``     merged    FAIL on ``u_state.u_copy0``               6 s
``mnc_fault_enc``       kept      PASS, 6 copies                            19 s
``mnc_fault_enc``       merged    FAIL on ``u_state.u_copy0``               10 s
``mnc_fault``           kept      PASS, 21 copies, 25 of 25 partitions      1,327 s
``mnc_fault``           merged    FAIL on ``u_dispatch.u_state.u_copy0``    690 s
======================= ========= ========================================= ========

Every check gives its expected result. ``make formal-tmr`` has not been
run as a whole. To show that the amended rules still catch a changed copy,
the kept check was run on copies of netlists with planted changes: in
``mnc_fault_stats`` a bit of ``u_lag.u_copy1``'s input tied to 0, and
``u_state.u_copy1`` loading a neighbouring bit, and in ``mnc_fault`` (the
copy partition alone) an amended bit of ``u_lag.u_copy1`` tied to 1 and a
further bit of ``u_lag.u_copy0`` tied to 0. Each failed in the partition
of the changed copy, and in no other.

On ``mnc_fault`` the kept run has 25 partitions: one for each of the 21
copies, one for the outputs, and the next states of dispatch, the port
register and the statistics (``u_copy0.d_i``). eqy joins the next-state
logic of ``u_state``, ``u_log`` and the other registers with the
partition of the outputs where they share logic, so that partition holds
most of job control. With the next-state amends the partitions are 43 to
59 MB.

In the merged netlist of ``mnc_fault`` the copies of ``u_state``,
``u_dispatch`` and the statistics lag are gone by name, so only the copies
of ``u_log``, ``u_ports``, ``u_stats.u_state`` and ``u_wdog`` are matched,
and the run has 13 partitions. With the next-state amends the copies of
``u_log`` are proved there, and the check fails on the copies of
``u_ports`` and ``u_stats``.
