Encoder and rate matcher
========================

The codec build (file list ``rtl/mnc_codec.f``, configuration
``MncCfgCodec``) adds two units on the encode path. ``mnc_enc`` encodes one
code block at a time with the quasi-cyclic structure of the base graph,
checks every codeword against the loaded schedule and passes the checked
columns on. ``mnc_ratmatch`` selects the block's ``E`` bits from ``k0``,
interleaves them for the modulation order and writes them through the DMA
write client ``WrClientEnc``. The code is that of TS 38.212 sections 5.3.2
and 5.4.2, for both base graphs, every lifting size from 2 to 384 and all
eight lifting sets. The CRC stage in front of the encoder and the
sequencing of encode jobs in job control are described in their own
chapters.

Encoder
-------

Ports
~~~~~

===================== ===== ======================= =============================================
port                  dir   type                    description
===================== ===== ======================= =============================================
``clk_i``             in    logic                   clock
``rst_ni``            in    logic                   asynchronous reset, active low
``cmd_*``             in    ``cmd_t``               encode command (``enc_cmd``)
``done_*``            out   ``done_t``              block checked and delivered (``enc_done``)
``info_*``            in    ``col_t`` and bits      information column from the CRC stage
``cw_*``              out   ``col_t`` and bits      codeword column to the rate matcher
``sched_cmd_*``       out   ``sched_cmd_t``         one pass over the base graph
``edge_*``            in    ``edge_t``              the edges of that pass
``abort_job_i``       in    ``[1:0]``               drop the work of job ``j``
``idle_job_o``        out   ``[1:0]``               nothing of job ``j`` is left in the unit
``err_o``             out   ``mnc_err_t``           buffer, voting and output check events, one
                                                    a cycle
===================== ===== ======================= =============================================

The type parameters ``cmd_t``, ``done_t``, ``col_t``, ``sched_cmd_t`` and
``edge_t`` default to ``mnc_blk_cmd_t``, ``mnc_load_done_t``,
``mnc_col_t``, ``mnc_sched_cmd_t`` and ``mnc_edge_t``. From the command the
unit reads ``job``, ``cb``, ``bg`` and ``zc``. The column streams carry
the header (``info_col_i``, ``cw_col_o``) and ``ZMax`` bits beside it
(``info_bits_i``, ``cw_bits_o``), with valid and ready. No input is
accepted while the unit is in reset or in the first cycle after it.

Codeword buffers
~~~~~~~~~~~~~~~~

The unit has two codeword buffers, each an ``mnc_ram_1r1w`` of 68 words.
Word ``c`` holds column ``c`` of the block, lane ``j`` in bit ``j``, and
each 128-bit third of the word carries its own SECDED check bits (9 bits,
``mnc_secded_enc``), so a word is 411 bits wide at ``ZMax = 384``. Every
read is corrected on the way out. A buffer is in one of six states, kept
with its job and block number in a voted register (``mnc_tmr_reg``):

=========== =====================================================================
state       meaning
=========== =====================================================================
free        holds nothing
loading     information columns are arriving
loaded      every information column is held, the block waits for a command
encoding    the encoding engine works on it
sending     its columns are being passed to the rate matcher
sent        every column has been passed on, and the codeword is kept
=========== =====================================================================

Column 0 of a block takes a free buffer. The other information columns
follow in order, and the column with ``last`` set (column ``Kb - 1``, with
``Kb`` 22 or 10) makes the buffer loaded. When that column carries ``err``,
the buffer is freed instead, because the CRC stage marks a delivery that
met an upset on its last column and sends the block again. A command is taken when a loaded
buffer holds its ``job`` and ``cb`` and the engine is idle, so a command may
arrive before its block has been loaded. One buffer can load while the
other is encoded or sent.

The unit's other control registers are held in a second voted register:
the waiting done record and its valid flag, the buffers handed to the
encoding and sending engines, the base graph of the block being encoded,
the read enable of each buffer, the registered ``abort_job_i`` and the
flag that ends the first cycle after reset. An upset there is outvoted and
reported as a corrected ``FaultTmr`` event.

Encoding
~~~~~~~~

The engine asks the schedule unit for one pass over every layer of ``bg``
and takes one edge a cycle. An edge is registered and then read from the
buffer, so the schedule unit's handshake does not reach the buffer macros
in the same cycle. The word is corrected, rotated by its shift through a 1-bit-wide ``mnc_shift`` (``ShiftLatency``
cycles) and added into an accumulator. The four core rows come first in
the schedule image, and their information edges are summed into
``lambda[0..3]``. The engine records the shift of the first parity column
(column ``Kb``) in each core row from the same edges.

At the first extension edge the pass is held until the core parity is
solved. With ``a`` the shift of column ``Kb`` in core rows 0 and 3, and
``b`` its shift in the remaining core row that holds it (row 1 of base
graph 1, row 2 of base graph 2), the solve is

=========== ===============================================================
column      value
=========== ===============================================================
``Kb``      ``p0`` = ``lambda0 + lambda1 + lambda2 + lambda3`` rotated by ``-b``
``Kb + 1``  ``p1`` = ``lambda0 + rot(p0, a)``
``Kb + 3``  ``p3`` = ``lambda3 + rot(p0, a)``
``Kb + 2``  ``p2`` = ``lambda1 + p1``, plus ``rot(p0, b)`` when row 1 holds column ``Kb``
=========== ===============================================================

where ``rot(x, s)`` is the rotation of the shifter (output lane ``j`` is
input lane ``(j + s) mod Zc``) and the sums are exclusive-or. The solve
takes seven cycles on the shared shifter and writes the four columns. The
pass then resumes. Each extension row sums its edges on columns below
``Kb + 4``, and at the row's last edge the sum is written as the row's own
parity column ``Kb + row``.

Check and retry
~~~~~~~~~~~~~~~

A second pass over the same layers sums every edge of every row, parity
columns included. A row whose sum is not zero fails the check. Only after a
check that passes are the columns handed to the sending engine, so a
codeword that fails the check is never delivered. The done record then
reads:

============== ===================== =====================================================
status         kind                  cause
============== ===================== =====================================================
``StageOk``    ``FaultNone``         codeword checked and every column delivered
``StageRetry`` ``FaultSelfCheck``    a row of the check pass was not zero
``StageRetry`` ``FaultSchedErr``     an edge with ``err`` ended a pass
``StageRetry`` ``FaultEccUncorr``    uncorrectable read of a parity column, or of any
                                     column while it was sent
``StageRetry`` ``FaultParity``       a column sent with bits that failed their parity in
                                     the output FIFO
``StageFatal`` ``FaultEccUncorr``    uncorrectable read of an information column
============== ===================== =====================================================

After a retry status the buffer returns to loaded with its information
columns, and the same command encodes the block again from them, so the
CRC stage does not resend the block. Job control counts the retries
against ``RETRY_LIMIT`` and faults the job past it. A fatal status means
the retained input is lost, and the job must be started again from its
transport block.

Sending
~~~~~~~

The sending engine reads columns 2 to ``C_bg - 1`` in order (66 for base
graph 1, 50 for base graph 2) through a four-entry FIFO, and sets ``last``
on the final one. A column read with an uncorrectable error is still sent,
with ``err`` set in its header, so the rate matcher drops the block. The
done record follows the last column. While one block is sent the engine
may already encode the next.

The engine's control registers (state, job, block and column numbers,
last column, both lost flags, and the flag and header of the read in
flight)
are held in one voted register (``mnc_tmr_reg``). An upset there is
outvoted and reported as a corrected ``FaultTmr`` event.

Every FIFO beat carries a parity bit for each 128-bit segment of its
column and one over its header, ``err`` included. Both are formed as the
read enters the FIFO and checked as the beat leaves it. The segment parity
is not taken over the corrected bits, because that tree would lengthen the
buffer read into the FIFO by about 2 ns. It is the parity of the segment's
stored check bits, which equals that of the data as written. It is
inverted when the decoder saw an odd error but fixed no data bit (a
syndrome of zero, a power of two or above the segment's last position),
because the error then lay in the check bits. A simulation assertion
(``a_read_parity``) compares it with the parity of the corrected bits on
every read. An upset in a free entry is overwritten by the next write and
has no effect.

A beat whose header fails its parity is withheld (``cw_valid_o`` low), so
the rate matcher never takes a wrong job, block, column or ``last``, and
the FIFO is emptied through ``flush_i`` at the next edge. A beat whose
bits fail the parity of a segment is sent with ``err`` set, as after an
uncorrectable read. The rate matcher drops the block, the engine sets its
lost flag, and the done record reads ``StageRetry`` with ``FaultParity``,
so the block is encoded again from its information columns. The mark can
rise while the column waits for ``cw_ready_i``. The bits are not checked
in front of ``cw_valid_o``, to keep the parity tree of a whole column off
the handshake into the rate matcher's fill.

The FIFO also compares its count with the distance of its pointers in
every cycle. An upset of the count or of a pointer breaks that equality,
and the FIFO then takes and delivers nothing for one cycle, raises
``error_o`` and empties itself, so every column it held is lost.

After a FIFO error or a withheld beat while a block is read or drained, the
engine drops the read in flight and starts the block again at column 2,
reading every column once more from the buffer. ``cw_valid_o`` can
therefore fall without a handshake. The rate matcher takes a delivery that
starts again at column 2 as a replacement of the block and drops its mark
of a marked column, and the engine clears its own lost flags in the same
way. If the engine is idle or holds its finish record, the FIFO was
empty and its flush is enough. A restart costs at most one more delivery
of the block.

The output stage reports on ``err_o``, for the job of the buffer last
handed to the engine:

========================= ================================= ===============
cause                     event                             done record
========================= ================================= ===============
voting mismatch           corrected, ``FaultTmr``           unchanged
FIFO error                corrected, ``FaultTmr``           unchanged
header parity failure     corrected, ``FaultParity``        unchanged
bits parity failure       uncorrectable, ``FaultParity``    ``StageRetry``,
                                                            ``FaultParity``
========================= ================================= ===============

The event of a marked beat is raised when the rate matcher takes it. A
lost flag from an uncorrectable read takes precedence, and the done record
then gives ``FaultEccUncorr``.

After its last column the buffer is kept in the sent state, because the
rate matcher can lose a block while it fills it. The next command decides:

* a command for the kept block's ``job`` and ``cb`` that no loaded buffer
  matches is taken when the sending engine is idle and no encode result
  waits, and the columns are sent again without a new encode, followed by
  a new done record;
* any other command that is taken frees the kept buffer, because job
  control sends the next block's command only after the rate matcher's
  ``StageOk`` for this one.

A loaded buffer is matched ahead of a kept one. Job control sends an
encode command only once the block's TB input is done, so a first command
always finds its block loaded, and a kept block of a finished job never
answers a command of a later job with the same job and block number. At
most one buffer is in the sent state. A kept buffer holds no
information columns of the next block, so the CRC stage's delivery of the
block after next waits for the next command. The rate matcher is the
slower stage, and ``make test ONLY=enc_chain@perf`` gives the same figure
with the kept buffer as without it.

Abort
~~~~~

``abort_job_i[j]`` is registered. While it is high, commands and
information columns of job ``j`` are taken and dropped, and loading,
loaded or sent buffers of job ``j`` are freed. A block that is being
encoded or sent runs to its end (at most one encode time and one column per
cycle of ``cw_ready_i``), and its result is dropped. ``idle_job_o[j]`` is
registered and high when no buffer holds job ``j`` other than in the sent
state and no done record of job ``j`` waits. A kept codeword is left out
because nothing waits on it, and a finished job would otherwise keep its
job context busy until the next command.

Cover points
~~~~~~~~~~~~

The cover properties at the end of ``mnc_enc_out`` count codeword
columns held by the rate matcher in the two states of the sending engine
that present a column.

===================== ==============================================================
cover point           what it counts
===================== ==============================================================
``c_held_reading``    a column held while the engine still reads the block's columns
``c_held_draining``   a column held after the last read, while the FIFO drains
===================== ==============================================================

The done record is never held, because job control ties its ready high.
A command taken in the cycle of a done record is counted by job control
(``c_enc_and_done``). The FIFO is empty after reset, so no column leaves
in the first cycle after it.

Rate matcher
------------

Ports
~~~~~

===================== ===== ======================= =============================================
port                  dir   type                    description
===================== ===== ======================= =============================================
``clk_i``             in    logic                   clock
``rst_ni``            in    logic                   asynchronous reset, active low
``cmd_*``             in    ``cmd_t``               rate-matching command (``rm_cmd``)
``done_*``            out   ``done_t``              block written (``rm_done``)
``cw_*``              in    ``col_t`` and bits      codeword column from the encoder
``out_req_*``         out   ``dma_req_t``           write request (address, byte length, job)
``out_data_*``        out   ``dma_wdata_t``         write data beats
``out_resp_*``        in    ``dma_wresp_t``         one response per request
``abort_job_i``       in    ``[1:0]``               drop the work of job ``j``
``idle_job_o``        out   ``[1:0]``               nothing of job ``j`` is left in the unit
``err_o``             out   ``mnc_err_t``           buffer, voting and pair events, one a cycle
===================== ===== ======================= =============================================

``done_t`` defaults to ``mnc_unload_done_t``, and the DMA types to the
``mnc_pkg`` structs. From the command the unit reads ``job``, ``cb``,
``last_cb``, ``bg``, ``zc``, ``kprime``, ``filler``, ``e``, ``ncb``,
``k0``, ``qm`` and ``out_addr``. These are held in a voted register for the
whole block. ``k0`` is the value of TS 38.212 table 5.4.2.1-2 for the
block's ``rv`` and ``Ncb``, ``E`` must be a multiple of ``Qm``, and
``out_addr`` (the job's output address) must be 16-byte aligned.

Sequence
~~~~~~~~

The unit handles one block at a time. A command is taken when the unit is
idle, and the block's codeword columns are taken after it. The command
must therefore be sent before or while the encoder delivers the block,
never after the encoder's done record. The block then goes through four
steps:

1. The fill writes the circular buffer into the packed buffer. Positions
   ``K' - 2 Zc`` to ``K - 2 Zc - 1`` (the fillers) and positions at or
   above ``Ncb`` are left out, so the packed buffer holds the ``L`` bits
   that bit selection can pick, in circular-buffer order. A column with
   ``err`` set marks the block, which is then filled again from the next
   delivery. A delivery that restarts at column 2 also replaces the block.
   A fill whose copies disagree ends the block at once (see Checked
   state).
2. ``E / Qm`` and ``(E / Qm) mod L`` are formed by a restoring divider of
   24 steps each, and ``k0`` is moved to packed order by subtracting the
   fillers below it. A ``k0`` among fillers that reach ``Ncb`` moves to
   packed position 0.
3. One write request is sent for the block (next section).
4. ``Qm`` streams read the packed buffer. Stream ``i`` starts at packed
   position ``(k0' + i E / Qm) mod L`` and reads ``E / Qm`` bits, wrapping
   at ``L``. Output bit ``j Qm + i`` of the block is bit ``j`` of stream
   ``i``, which is the bit interleaving of TS 38.212 section 5.4.2.2.

The done record follows the write response and reads:

============== ===================== =====================================================
status         kind                  cause
============== ===================== =====================================================
``StageOk``    ``FaultNone``         every beat of the block written
``StageRetry`` ``FaultSlvErr``       error response to the write request
``StageRetry`` ``FaultSelfCheck``    the two copies of the divider, stream reader or
                                     packer disagreed (see Checked state)
``StageFatal`` ``FaultEccUncorr``    uncorrectable read of the packed buffer
``StageFatal`` ``FaultSelfCheck``    the two copies of the fill disagreed, and nothing
                                     was written
============== ===================== =====================================================

The DMA has already sent a burst again after its first SLVERR, so job
control ends the job with FAULT on ``StageRetry`` with ``FaultSlvErr``.
After a ``StageRetry`` of another kind the unit keeps the block, and the
same command writes it again from the saved stream state without a new
fill. A command for another block drops the kept one. A fatal status means
that the packed buffer no longer holds the block. Job control then sends
the same command again and has the encoder deliver its kept codeword again,
and the unit fills the block anew. This is counted as a retry of the job.
The saved stream state changes only with ``StageOk``, so the block is
written from the same state as before.

Packed buffer
~~~~~~~~~~~~~

The packed buffer is two banks of ``mnc_ram_1r1w`` (100 words of 128 data
and 9 SECDED bits each at ``ZMax = 384``), even words in bank 0. The fill
packs columns into 128-bit words through a 512-bit accumulator, one word
a cycle. A stream read takes the word that holds its position and the next
one (always in the other bank), corrects both, and funnels out up to 32
bits, fewer where its share ends or the buffer wraps. The check of the
second word counts only when the chunk reaches into it. Each stream keeps
its bits in a 128-bit queue, and the streams are read in turn, each when
its queue has room for a chunk including the reads in flight. A group is
output when every stream holds its share of the group:

========== ========================== ================
``Qm``     bits per stream and group  bits per group
========== ========================== ================
1          32                         32
2          16                         32
4          8                          32
6          5                          30
8          4                          32
========== ========================== ================

Output stream
~~~~~~~~~~~~~

The blocks of a job are written from ``out_addr`` as one bit stream,
concatenated in block order without gaps. Stream bit ``b`` is bit ``b mod
8`` of byte ``b / 8``, which is the bit order of the TB output stream in
the rate recovery chapter. Exactly ``ceil(B / 8)`` bytes are written for a
job of ``B`` bits, and the last byte is padded with zeros.

A block starts with the bits that the previous block of its job left in
the packer (fewer than 128). Its write request starts at the beat that
holds those bits and covers every whole beat that the block completes.
The last block of a job also covers its final partial beat. A block that
completes no beat sends no request. The stream state at the start of the
next block (beat number, number of leftover bits and the bits) is saved
in a voted register per job when a block ends with ``StageOk``, and
reloaded at the start of every block, so a block that is written again
starts from the same state. Block 0 starts from an empty state.

Abort
~~~~~

``abort_job_i[j]`` is registered. A command, a kept block, a fill or the
divisions of a block of job ``j`` are dropped at once, and columns of job
``j`` are taken and dropped.
A block that has reached its write request runs to its write response,
because every accepted request must get all its data beats, and its done
record is dropped. ``idle_job_o[j]`` is high when the unit holds no block
of job ``j``.

Checked state
~~~~~~~~~~~~~

No single upset in the rate matcher may change written data without a
flagged done record. Control state is voted, and every stage that moves or
transforms bits is built twice and compared:

=============================== ================================= ======================================
state                           protection                        effect of one upset
=============================== ================================= ======================================
block parameters, saved stream  voted (``mnc_tmr_reg``)           outvoted, ``FaultTmr`` event
state of each job
sequencing (state, flags,       voted                             outvoted, ``FaultTmr`` event
``E / Qm``, step, length, beat
count), ``k0'`` and block size,
start state, write request,
end state, abort and idle
fill (accumulator, counters)    two copies, compared every cycle  ``StageFatal``, ``FaultSelfCheck``,
                                                                  filled again
divider                         two copies, compared              ``StageRetry``, ``FaultSelfCheck``
stream reader (pointers,        two copies, compared every cycle  ``StageRetry``, ``FaultSelfCheck``
shares, queues, funnel, check
pipeline)
packer (accumulator, counters,  two copies, compared every cycle  ``StageRetry``, ``FaultSelfCheck``
beat buffer)
=============================== ================================= ======================================

The first copy of each pair drives the unit, and the second is compared
with it on every output: the fill on its column handshake, buffer writes,
length and flags, the divider on its busy flag, quotient and remainder,
the reader on its buffer reads, check results and interleaved groups, and
the packer on its input handshake, end state and each valid beat. A
disagreement of the fill while it runs marks the block lost. Neither copy
is then trusted. The unit stops feeding the copies, takes and drops the
rest of the delivery up to the column with ``last``, and reports the block
without a write request. Because the voted sequencing sees the ``last``
column itself (``last_taken``), a copy that ends early or stalls cannot end
the block while columns of the first delivery still wait, which would
otherwise mix them into the second. A disagreement of the divider after its
start, or of the reader and packer from the cycle after their start until
the write response, flags the block for a rewrite, which the packed buffer
and the saved stream state make exact.

The write data is counted by the voted beat count of the block and not by
the packer, so the request always gets exactly its beats. Once a pair has
disagreed, the unit stops taking the packer's beats, sends zero beats until
the count is reached and waits for the response, so a copy that stalls or
runs on cannot hold the block. Beats that went out before the disagreement
was seen are rewritten by the retry.

The packer's beat buffer (a two-entry ``mnc_fifo``) checks its count
against its pointers. On a mismatch it takes and gives no beat in that
cycle and empties itself at the next edge. Its error output is not used,
because the loss of a beat always shows in the compared outputs. One
flipped bit of the count or of a pointer in one copy has this result:

========================================== ===========================================
state at the flip                          result
========================================== ===========================================
unit idle, buffer empty                    none, no event
block running, buffer empty, no beat       none, no event
formed
block running, buffer empty, a beat        the copy's packer holds the beat a cycle
formed                                     longer, disagreement on the valid beat in
                                           the next cycle, ``StageRetry`` with
                                           ``FaultSelfCheck``
block running, buffer holding a beat       disagreement on the valid beat in the same
                                           cycle, ``StageRetry`` with ``FaultSelfCheck``
========================================== ===========================================

When the driving copy's buffer is hit, the write data valid is low in the
cycle of the error and zero beats follow, as after any disagreement. The
DMA takes a beat only in a cycle in which it is valid.

Each pair is cleared by its own start (the fill whenever it is not
filling, the divider, reader and packer at the start of every division or
block), so a copy that an upset left running between blocks is in step
again before it is compared for the next block. Such a disagreement is
reported as an event and does not flag a block.

Cover points
~~~~~~~~~~~~

The cover properties at the end of ``mnc_ratmatch`` count write data held
by the DMA in the run state. After a pair has disagreed, the beats are
zeros counted out by the voted beat count.

====================== =============================================================
cover point            what it counts
====================== =============================================================
``c_beat_held``        a beat of the packer held by the DMA
``c_zero_beat_held``   a zero beat after a disagreement held by the DMA
====================== =============================================================

The write request is never held. After the first cycle after reset, the
DMA refuses a request only when the client's table of four requests is
full, and the rate matcher has at most
one request outstanding, because it waits for the response of a block's
only request before it ends the block. For the same reason a request and
a response never share a cycle. Its request and beats come from voted
state that the reset clears, so nothing is transferred in the first cycle
after reset.

Memory errors and voting
------------------------

Both units report corrected and uncorrectable buffer reads and voting
mismatches on ``err_o``. The encoder merges the events of one cycle into
one record (``corrected`` for corrected reads, mismatches, output FIFO
errors and withheld output beats, ``uncorrectable`` for uncorrectable
reads and marked output beats, ``kind`` ``FaultEccUncorr``,
``FaultParity`` or ``FaultTmr`` in that order of precedence), so two
events of one cycle count once. The rate matcher
also reports a pair that starts to disagree as an uncorrectable event of
kind ``FaultSelfCheck``, once as the disagreement starts, and counts the
further events of a cycle in ``more_corrected`` and ``more_uncorrectable``.
Its ``kind`` is ``FaultEccUncorr``, ``FaultSelfCheck`` or ``FaultTmr``,
in that order of precedence. The registered event of the rate matcher and
of the CRC attach stage is held twice (``u_err_reg``), and an event whose
copies differ leaves as one uncorrectable event of kind ``FaultParity``. The upset sites and their effect are:

================================ =================================================
site                             effect of one upset
================================ =================================================
codeword buffer word             corrected on the next read
encoder buffer table             outvoted, ``FaultTmr`` event
encoder control registers        outvoted, ``FaultTmr`` event
encoder output stage control     outvoted, ``FaultTmr`` event
encoder output FIFO count and    block sent again from column 2, ``FaultTmr``
pointers                         event
encoder output FIFO entry        when the entry holds a beat, block sent again
                                 from column 2 for a header bit, or encoded again
                                 after ``StageRetry`` for a data bit, with a
                                 ``FaultParity`` event
encoder accumulators and solve   wrong parity, caught by the check pass
packed buffer word               corrected on the next read
rate matcher voted state         outvoted, ``FaultTmr`` event
rate matcher fill                block filled again from the encoder after
                                 ``StageFatal``
rate matcher divider, stream     block written again after ``StageRetry``
reader and packer
rate matcher event register      one false or lost event, no effect on data
================================ =================================================

Throughput
----------

A BG1 block at ``Zc = 384`` must be encoded and rate-matched in no more
cycles than the decoder takes for one such block at 8 iterations (8 times
350 cycles, 2,800 cycles). The encoder takes two passes of 316 edges, the
solve and 66 columns. The rate matcher outputs 30 or 32 bits a cycle after
about 60 cycles of setup. The figures below are for ``Zc = 384``. The rate
matching is that of a BG1 block with ``E = 25,344`` and ``Qm = 2``,
counted from the last column taken, with the write response 100 cycles
after the last beat. The chained figure runs from the encode command to the
rate matcher's done record.

================================ ========== ==================================
figure                           cycles     make target
================================ ========== ==================================
encode, BG1                      725        ``make test ONLY=enc@perf``
encode, BG2                      471        ``make test ONLY=enc@perf``
rate matching, to the last beat  859        ``make test ONLY=ratmatch@perf``
rate matching, to done           962        ``make test ONLY=ratmatch@perf``
encode and rate matching, BG1    1,815      ``make test ONLY=enc_chain@perf``
================================ ========== ==================================

The chained figure is the one that the budget of 2,800 cycles applies to.
All figures are taken with a schedule model that gives one edge every
cycle. The schedule unit gives fewer while a decode runs, because the
decoder's prefetch comes first (its own figure is 338 cycles a pass for
BG1 ``Zc = 384`` with no decode), so the encode share grows by the same
amount. No figure with the schedule unit and a concurrent decode has been
measured.

Synthesis
---------

Each unit was synthesized alone at the slow corner and the 15.625 ns
clock, with ``make synth SYNTH_TOP=mnc_enc SYNTH_KEEP=
FILELIST=dv/unit/enc/lint.f`` and the same for ``mnc_ratmatch`` with
``dv/unit/ratmatch/lint.f``. The slacks are the synthesis estimate, with
ideal clocks and wires by fan-out, before any layout. The buffers map to the
PDK's two-port SRAM macros. The rate matcher's fill, divider, reader and packer modules
carry the ``keep_hierarchy`` attribute, so that synthesis keeps both copies
of each pair apart instead of merging them. The pairs and the voted state
double the rate matcher's flops and cells.

================ ========= ========= ================
unit             cells     flops     worst slack (ns)
================ ========= ========= ================
``mnc_enc``      71,786    9,670     3.14
``mnc_ratmatch`` 86,670    9,180     2.95
================ ========= ========= ================

The rate matcher's row was taken on commit 55086c9.

In the rate matcher the fill's take of column 3 is formed one cycle behind
the counts it starts from, and the fill loads the block geometry in three
steps during the three cycles of the refill wait, so the fill takes no
longer. The write request address is summed in two 20-bit halves, and the
low half with its carry is registered with the geometry, which the
divisions leave many cycles to settle. In the run of the table those two
paths have 8.13 ns and 7.35 ns.

The column handshake and a restart reach the fill late, from the voted
block sequencing and through the header check of the encoder's output
FIFO. The fill therefore forms its accumulator, count and length for an
appended column, for a restart and for no column from its registers and the
column bits, and the handshake and the restart only select among the three.
The stream reader likewise forms its position and its room to the wrap
after a whole chunk and after the last part of a share beside the compares
that size the chunk. In the run of the table the fill's accumulator has
4.52 ns and the reader's position 3.88 ns, and the worst path runs from
the packer's FIFO pointer through the reader's pop into its reserved
counts.

In the encoder the worst path runs from a codeword buffer macro through
the SECDED decoder into the data of the output FIFO. The segment parity
is not taken over the corrected bits, which gave 1.23 ns in a run that
differed only in that. The header check lies between the FIFO and
``cw_valid_o``, whose slack against the 6 ns output delay is 5.78 ns
(7.06 ns without the check, and 4.82 ns with the bits checked there as
well). A run with the check on the leaving beat gave 2.82 ns, on the
header parity that the uncorrectable flag enters last.

In the codec build (``make synth-codec`` on commit 55086c9) the path from
the output FIFO's read pointer into the rate matcher's fill has more than
3.7 ns. The encoder gives 1.33 ns, from the schedule unit's edge stream
into the engine's shift of the first parity column (``kb_shift_q``), and
the rate matcher 2.13 ns, from a packer's FIFO pointer into the reader's
queue fill. Neither has a failing endpoint.

The synthesis of the whole codec build is given in the implementation
chapter. A path inside a unit can be slower there than in the unit alone,
and paths between units are timed there only.

Tests
-----

================================== ===================================================================
test                               content
================================== ===================================================================
``enc@1``, ``enc@2``               26 blocks of both base graphs (``Zc`` 2, 7, 13, 15, 24, 36, 40, 52,
                                   56, 72, 80, 88, 104, 112, 120, 144, 176, 208, 240, 384, every
                                   lifting set, fillers), columns compared with py3gpp's encoder,
                                   random stalls on every stream, ``enc@2`` from a random start state
``enc@retry_upset``                the same with a schedule error in one block (retry from the held
                                   information), a second command for one delivered block (its kept
                                   codeword sent again), single upsets in both codeword buffers, check
                                   bits included, and in single copies of the voted buffer table
``enc@fifo_upset``                 the blocks of ``enc@1`` with every bit of the output FIFO's count
                                   and pointers flipped in turn while a block is read, while it drains
                                   and while the engine is idle or holds its finish record, each flip
                                   within a block restarting the delivery at column 2 with one
                                   corrected event
``enc@out_upset``                  the blocks of ``enc@1`` with every bit of the output stage's voted
                                   control register flipped in one copy in each of those three phases,
                                   and FIFO entry bits (every header bit, the header parity, data bits
                                   and the parity of each segment) flipped in entries that hold a beat
                                   and in free ones; a held header flip must restart the block at
                                   column 2 with a corrected ``FaultParity`` event, a held data flip
                                   must mark its column with an uncorrectable ``FaultParity`` event and
                                   end the delivery with ``StageRetry`` and ``FaultParity``, after
                                   which the block is encoded again, a free flip must change nothing,
                                   and every control flip must give a corrected event
``enc@reg_upset``                  the blocks of ``enc@1`` with every bit of the unit's voted control
                                   register flipped in one copy while a block is read, while it
                                   drains, while the output stage is idle and while a done record
                                   waits; every flip must leave the columns and done records
                                   unchanged and give exactly one corrected ``FaultTmr`` event
``ratmatch@1``, ``ratmatch@2``     20 jobs, 28 blocks: rv 0 to 3, every ``Qm``, limited ``Ncb`` with
                                   rv 3 wrapping, fillers, fillers that end a limited buffer with the
                                   ``k0`` of rv 3 among them, ``K' = 2 Zc`` (fillers from position
                                   0), repetition, ``C`` up to 4, a marked
                                   delivery that is filled again, a delivery cut short and started
                                   again, bytes compared with py3gpp's rate matcher and nothing
                                   written past the stream
``ratmatch@slverr_upset``          the same with one write error (the block is written again from
                                   the saved state) and single upsets in the packed buffer
``ratmatch@upset_state``           the same jobs with one flip forced into each fresh block, in turn
                                   a stream position, share, turn, queued bit and queue fill level,
                                   a read word and a funnel chunk in flight, the packer accumulator
                                   and count, the leaving beat and the beat buffer's count, a
                                   divider remainder and step count, the fill accumulator and word
                                   count, the driving fill's done flag and the checking fill's last
                                   flag, one copy of every voted register, and the checking
                                   reader's state between blocks, in either copy of a pair; a
                                   flagged block is written again and a lost one is delivered and
                                   filled again,
                                   every class but the voted state and the idle reader must be
                                   flagged at least once, the fill classes only as lost, and the
                                   bytes are compared with py3gpp's as before
``ratmatch@upset_fifo``            the jobs three times over, with one flip of a count or pointer bit
                                   of one packer's beat buffer while the unit is idle before each
                                   fresh block and one in the block's run, with a beat in the buffer,
                                   with the buffer empty, or with the buffer empty as a beat is
                                   formed, stepping through every bit of either copy; a flip with a
                                   beat in the buffer or as a beat is formed must flag the block,
                                   which is written again, the idle and empty cases must change
                                   nothing and report no event, and the bytes are compared with
                                   py3gpp's as before
``enc_chain@1``, ``enc_chain@2``   the 20 jobs of the rate-matcher cases through both units, from
                                   the information columns to the written bytes, with stalls on every
                                   stream, ``enc_chain@2`` from a random start state of the rate
                                   matcher
``enc_chain@fifo_upset``           the jobs of ``enc_chain@1`` with one flip of the output FIFO's
                                   count or pointers a block, in turn while reading, draining and idle,
                                   the restarted deliveries taken by the rate matcher and the bytes
                                   compared as before
``enc_chain@out_upset``            the same with a flip of a FIFO entry that holds a beat while
                                   reading or draining and of one copy of the output stage's control
                                   register while idle, a block with a marked column being encoded and
                                   filled again after the encoder's ``StageRetry``
``enc@perf``                       the encode figures, with no stalls
``ratmatch@abort``                 the jobs of ``ratmatch@1`` with block 1 of one job aborted in its
                                   fill and block 1 of another in its write, after which each job
                                   runs again from block 0 and its bytes are compared
``ratmatch@perf``                  the rate-matching figures, with no stalls
``enc_chain@perf``                 the chained figure, with no stalls
``make enc-selfcheck``             a copy of the design with one wrong lane in every extension parity
                                   column: every block fails its check twice, no column leaves the
                                   encoder, and an abort frees the held block
================================== ===================================================================

The expected values come from ``dv/gen/gen_enc_cases.py``, which writes
py3gpp's codewords and rate-matched streams into ``dv/tests/cases/enc``.
Both units and the CRC attach stage are instantiated in ``mnc_top`` when
``Cfg.HasEncoder`` is set. The codec build is ``mnc_top_codec`` with the
file list ``rtl/mnc_codec.f``, and its top-level tests (``codec_*`` in
``dv/tests.list``) run through ``dv/tb/tb_codec.f``.
