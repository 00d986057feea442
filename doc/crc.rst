Decode output stage
===================

``mnc_crc`` takes the decoder's hard decisions, checks every code block
against its CRC and writes the decoded transport block to memory. The
decoder writes each read-out into one of two hard-decision buffers. Job
control then sends one unload command per block. The unit reads the block
from its buffer as a bit stream, checks it at 128 bits a cycle and returns
a verdict. Job control answers with a commit, which either discards the
block for a new decode or releases it into the TB output stream. For a
released block the unit reads the buffer a second time, appends the
block's payload bits to the stream, runs the TB CRC over the stream and
writes it through the DMA write client ``WrClientTb``. It ends each block
with an unload-done record, which frees the buffer half.

The unit handles one block at a time, in command order. The bit order,
the CRC rules and the stream format are those of the rate recovery
chapter (sections TB output stream and CRCs). The stream handshakes
follow the internal interfaces chapter.

The encode input stage of the codec build (TB CRC attach, segmentation
and filler insertion) is the separate unit ``mnc_crc_attach``, described
under Encode input stage below.

Ports
-----

===================== ===== ===================== =============================================
port                  dir   type                  description
===================== ===== ===================== =============================================
``clk_i``             in    logic                 clock
``rst_ni``            in    logic                 asynchronous reset, active low
``unload_cmd_*``      in    ``mnc_blk_cmd_t``     unload command stream from job control
``verdict_*``         out   ``mnc_verdict_t``     CB check result (TB check for ``C = 1``)
``commit_*``          in    ``mnc_commit_t``      emit or discard the checked block
``unload_done_*``     out   ``mnc_unload_done_t`` block has left its buffer
``hd_valid_i``        in    logic                 hard-decision column valid
``hd_ready_o``        out   logic                 high whenever the unit is out of reset
``hd_ctl_i``          in    ``mnc_hd_ctl_t``      buffer and column of the read-out
``hd_bits_i``         in    ``[ZMax-1:0]``        column bits, lane ``j`` in bit ``j``
``out_req_*``         out   ``dma_req_t``         write request (address, byte length, job)
``out_data_*``        out   ``dma_wdata_t``       write data beats
``out_resp_*``        in    ``dma_wresp_t``       one response per request
``abort_job_i``       in    ``[1:0]``             drop the work of job ``j``
``idle_job_o``        out   ``[1:0]``             nothing of job ``j`` is left in the unit
``err_o``             out   ``mnc_err_t``         memory and voting events, one a cycle
===================== ===== ===================== =============================================

The module takes ``Cfg`` and the DMA client types ``dma_req_t``,
``dma_wdata_t`` and ``dma_wresp_t`` as parameters, with the ``mnc_pkg``
structs as defaults. From the unload command it reads ``job``, ``cb``,
``num_cb``, ``last_cb``, ``hd_buf``, ``half``, ``zc``, ``kprime``,
``crc16`` and, for block 0, ``out_addr``, which must be 16-byte aligned.
No input is accepted while the unit is in reset or in the first cycle
after it.

Hard-decision buffers
---------------------

Both buffers sit in one ``mnc_ram_1r1w`` of 44 words. Column ``c`` of
buffer ``b`` is word ``c + 22 b``. A word holds the two halves of the
column, each of ``ZMax/2`` lanes with its own SECDED check bits, so that
an error in one block of a dual pair is never charged to the other.

========== ==================== =================== ==============
``ZMax``   data bits per half   check bits per half word width
========== ==================== =================== ==============
384        192                  9                   402
96         48                   7                   110
========== ==================== =================== ==============

The hard-decision stream is registered at the input, encoded and written
one cycle later, one column a cycle without backpressure. The write valid
and address are triplicated, because a wrong address would place data with
good check bits into a held block.

The parity of each half of the column is taken ahead of the input register
and kept in its own flop (``wr_parity_q``). When the encoder finds that a
half of the register no longer matches its parity, the half is written
with its two lowest Hamming check bits inverted. Every read of that word
then reports the half as uncorrectable, so the check pass asks for a new
decode before the block can be committed. An upset of a parity flop
poisons a good half in the same way and costs one retry. The write port
belongs to the decoder, and the read port to the unit. Job control must
not let the decoder write a buffer while a block in it is between its
unload command and its commit or the end of its emission. An assertion
checks this.

A read takes the word, corrects it per half and reports the halves that
the block uses: the upper half for ``half = 1``, both halves when ``Zc``
exceeds ``ZMax/2``, otherwise the lower half. A corrected error is
reported on ``err_o`` with ``corrected`` set. An uncorrectable one is
reported with ``uncorrectable`` set and kind ``FaultEccUncorr``. In the
check pass it makes the verdict ask for a new decode, and in the emit
pass it makes the block fatal (see Errors). Corrected data is not written
back, so a lasting single upset is reported once per read pass.

Bit extraction
--------------

Bit ``k`` of a block is column ``k / Zc``, lane ``k mod Zc`` (plus
``ZMax/2`` for ``half = 1``). The unit walks the columns in order with a
counter of the bits still to take. Each column read takes
``min(Zc, remaining)`` lanes, masks the others to zero and shifts the
result into an accumulator of ``128 + ZMax`` bits at its fill level, so
no division is needed and filler or parity lanes never enter the stream.

The accumulator hands out its low 128 bits as one word whenever it holds
at least 128 bits and the receiver is ready. A column is appended only
while the accumulator holds fewer than 128 bits after that cycle's word,
so the fill level stays below ``128 + ZMax``. Reads are issued ahead,
with one column in the RAM output and one in a register, and the pipeline
stalls by holding the RAM output. At ``Zc = 384`` a column feeds three
words and the unit hands out one word a cycle. Below ``Zc = 128`` it
appends one column a cycle.

A pass has a length and a start state. The check pass takes ``K'`` bits
from an empty accumulator and pads the last word with zeros. The emit
pass starts from the stream residue and takes ``K' - 24`` bits when
``num_cb > 1`` or ``K'`` bits when ``num_cb = 1``. On the last block of a
job it also hands out the final partial word, zero-padded. On other
blocks the bits left below one word become the new residue.

CRC engines
-----------

Each engine advances a CRC register by one 128-bit word in one cycle. The
next state of every register bit is the exclusive OR of a fixed set of
data and state bits. The sets are computed at elaboration from the serial
definition (zero initial value, no final inversion), with stream bit
``b`` of the word, bit ``b mod 128``, entering first.

========= ==================== ===========================================
engine    generator            used for
========= ==================== ===========================================
CRC24A    ``0x864CFB``         TB check, and CB check when ``C = 1``
CRC24B    ``0x800063``         CB check when ``C > 1``
CRC16     ``0x1021``           TB and CB check when ``C = 1`` and ``crc16``
========= ==================== ===========================================

A check passes when the register is zero after the last word, in both
copies of the check described under Upset protection. Because the
last word is padded with zeros after the data, the register then holds the
remainder of ``M(x) x^p`` for ``p`` padding bits. Every generator has a
constant term, so that remainder is zero exactly when the remainder of
``M(x)`` is zero, and the padding does not change the verdict.

The three engines are shared. In the check pass they take the
accumulator word and the block CRC register. Otherwise they take the word
at the head of the output FIFO and the TB CRC register, which advances
only when that word is accepted by the DMA.

Verdict and commit
------------------

=========== ===================================================================
state       action
=========== ===================================================================
idle        ``unload_cmd_ready`` high, a command starts the check pass
check       check pass, block CRC register advances a word a cycle
verdict     ``verdict_valid`` high until accepted
commit      ``commit_ready`` high for a commit of this job
emit        request issued, emit pass, words handed to the DMA
drain       on the job's last block, wait for every write response of the job
done        ``unload_done_valid`` high until accepted
redo        after an unload-done record with ``StageRetry``, restart the emit pass
=========== ===================================================================

The verdict carries ``cb_crc_ok`` for the block (the TB check when
``num_cb = 1``) and a status.

=============== ==================== ==================================================
``status``      ``kind``             cause
=============== ==================== ==================================================
``StageOk``     ``FaultNone``        the check ran, ``cb_crc_ok`` is its result
``StageRetry``  ``FaultEccUncorr``   an uncorrectable buffer word in the check pass
``StageRetry``  ``FaultSelfCheck``   the two copies of the block check disagree
=============== ==================== ==================================================

With ``StageRetry`` the ``cb_crc_ok`` bit is 0. Job control answers it
with a discard and decodes the block again from the slot it still holds,
so the decoder writes fresh hard decisions into a free buffer. The slot
is not loaded again, because the error lies in the hard-decision buffer
and not in the channel buffer.

A commit with ``discard`` set ends the block at once, with no unload-done
record. Job control decodes the block again and sends a new unload
command for it, which may name the other buffer. A commit without
``discard`` starts the emit pass, except after a ``StageRetry`` verdict,
which job control must always discard. Such a commit emits nothing and
ends the block with a ``StageFatal`` unload-done record. The ``cb`` of a commit must match the block.

The unload-done record follows the end of emission, when every word of
the block has been accepted by the DMA. On the job's last block
(``last_cb``) it waits in addition for the response of every write
request of the job, and it then carries ``job_last`` and the final
``tb_crc_ok``, which is 0 when the record is fatal. On other blocks
``tb_crc_ok`` is 0.

The next unload command is taken only after the unload-done record or the
discard, so the output of a job starts after every request of the
previous job has been issued and, because of the drain state, answered.

Output stream
-------------

The emitted words go through a two-entry FIFO to the DMA write client.
Each emitted block issues at most one request, before its data.

=============== ================================================================
field           value
=============== ================================================================
address         output address plus 16 times the words written so far in the job
length          ``16 floor((r + L) / 128)`` bytes, on the last block ``ceil((r + L) / 8)``
job             the block's job
=============== ================================================================

Here ``r`` is the residue of the stream in bits (0 on block 0) and ``L``
the emitted length of the block. A block with a length of 0 issues no
request and only adds to the residue. Every beat is whole except the last
beat of the last request, and ``last`` marks the final beat of each
request. A job writes exactly ``ceil(B / 8)`` bytes, with the unused bits
of the last byte zero.

The FIFO holds data only. ``last`` is formed at its output by comparing
the voted count of beats accepted in the pass (``u_words_tmr``) with the
pass's word count, so no unchecked flop decides where a burst ends.

The FIFO (``u_out_fifo``, an instance of ``mnc_fifo``) compares its count
with the distance of its pointers in every cycle. On a mismatch it raises
its error output for one cycle, empties itself and loses the words it
held. In the emit pass the unit then marks the pass as lost in the block
register. From the next cycle the words of the extractor are taken and
dropped, and the request is completed with filler beats until the beat
count reaches the pass's word count, so the DMA still receives every beat
of the request and ``last`` stays on the final one. The fillers are zero,
except one taken in the cycle of the error itself, which carries the
word at the FIFO's read pointer. The pass then ends as on a parity
mismatch, with kind ``FaultSelfCheck``, and is repeated from the stream
checkpoint (see Upset protection). Outside the emit pass the FIFO is
empty, so the error costs nothing and is ignored.

The TB CRC runs over every word accepted by the DMA, with CRC24A, or
CRC16 when ``num_cb = 1`` and ``crc16`` is set. Because it follows the
words as they leave the unit, an upset between the buffer and the DMA
shows as a failed TB check. For ``num_cb = 1`` this repeats the block's
own check on the delivered bits.

Checkpoints and triplicated state
---------------------------------

The control state that outlives a pass sits in ``mnc_tmr_reg``
instances: the sequence state, the block parameters and error flags, the
stream checkpoint, the per-job counters and the pending write request.

=============== ========================================================================
register        contents
=============== ========================================================================
block           state, ``job``, ``cb``, flags, ``zc``, ``kprime``, output word address,
                word count, uncorrectable, check-mismatch, emit-retry, self-check and
                lost-pass flags, ``cb_crc_ok``
stream          next word address, residue (128 bits) and its length, TB CRC register,
                TB CRC at the start of the emit pass
jobs            per job: outstanding requests, write-error flag, abort flag
request         the write request until the DMA takes it
=============== ========================================================================

The stream register is the checkpoint of the job's output at the start of
every block. It is set from ``out_addr`` when block 0 is committed, it
is loaded into the accumulator at the start of each emit pass, and it
takes the new address and residue when the pass ends. Only
its TB CRC field advances in between, word by word. A block is checked
before it touches the stream, so a discarded block leaves the checkpoint
as it was and the next attempt at the block starts from it. An emit
pass that is repeated (see Upset protection) restores the TB CRC register from its copy taken at the start
of the pass, and the address and residue were not yet moved.

A mismatch between the three copies of any register is reported on
``err_o`` as ``corrected`` with kind ``FaultTmr``.

Errors
------

===================================== ============= ================== ============================
event                                 ``err_o``     status             reported in
===================================== ============= ================== ============================
corrected buffer error                corrected     none
uncorrectable error in the check pass uncorrectable ``StageRetry``,    verdict
                                                    ``FaultEccUncorr``
block check copies disagree           none          ``StageRetry``,    verdict
                                                    ``FaultSelfCheck``
emit parity mismatch                  none          ``StageRetry``,    unload-done, followed by a
                                                    ``FaultParity``    second one for the block
TB CRC copies disagree after the emit none          ``StageRetry``,    unload-done, followed by a
pass                                                ``FaultSelfCheck`` second one for the block
output FIFO error in the emit pass    none          ``StageRetry``,    unload-done, followed by a
                                                    ``FaultSelfCheck`` second one for the block
output FIFO error outside the emit    none          none
pass
uncorrectable error in the emit pass  uncorrectable ``StageFatal``,    unload-done of the block
                                                    ``FaultEccUncorr``
write response with ``err``           none          ``StageFatal``,    every later unload-done of
                                                    ``FaultSlvErr``    the job
TMR copy mismatch                     corrected     none
===================================== ============= ================== ============================

An emit pass that meets an uncorrectable error still sends every beat of
its request, so the DMA sees the promised length. Several events in one
cycle form one ``err_o`` event. It counts the corrected halves and the TMR
mismatches in ``corrected`` and ``more_corrected`` (saturating at four in
all) and the uncorrectable halves in ``uncorrectable`` and
``more_uncorrectable``. Its kind is ``FaultEccUncorr`` when an
uncorrectable half is among them, ``FaultNone`` for a corrected buffer
error and ``FaultTmr`` for mismatches alone.

Upset protection
----------------

A single upset anywhere in the unit either is masked, or leads to a new
decode of the block before it is committed, or repeats the block's
output from the stream checkpoint, or fails the job's TB check. Except
for the gap named at the end of this section, it never changes the
delivered data without one of these. The protection of every class of
state is listed below.

=========================== ======================= ============================================
state                       protection              effect of an upset
=========================== ======================= ============================================
hard-decision RAM           SECDED per half word    one bit corrected, two bits give a
                                                    ``StageRetry`` verdict (check pass) or a
                                                    fatal block (emit pass)
buffer input data register  parity per half         half written uncorrectable, ``StageRetry``
                                                    verdict with ``FaultEccUncorr``
input parity flops          none                    good half written uncorrectable, one retry
buffer write valid, address ``u_write_tmr``         masked, ``FaultTmr`` event
pass control and counters   ``u_control_tmr``       masked, ``FaultTmr`` event
block state and parameters  ``u_block_tmr``         masked, ``FaultTmr`` event
stream checkpoint           ``u_stream_tmr``        masked, ``FaultTmr`` event
per-job counters            ``u_jobs_tmr``          masked, ``FaultTmr`` event
write request               ``u_request_tmr``       masked, ``FaultTmr`` event
beat counter                ``u_words_tmr``         masked, ``FaultTmr`` event, and it places
                                                    ``last``
block CRC register          two copies              ``StageRetry`` verdict, ``FaultSelfCheck``
TB CRC engines and register checking copy of the    ``StageRetry`` unload-done, pass repeated
                            advance
column and accumulator      emit parity             check pass: block check fails; emit pass:
                                                    ``StageRetry`` unload-done, pass repeated
output FIFO data            emit parity             ``StageRetry`` unload-done, pass repeated
output FIFO count and       count compared with the in the emit pass ``StageRetry``
pointers                    pointers' distance      unload-done and pass repeated, otherwise
                                                    masked
parity registers            none                    false mismatch, pass repeated
``err_o`` event register    two copies              one uncorrectable ``FaultParity`` event
                                                    instead of the event, logged
abort and idle registers    none                    one cycle of a wrong abort or idle view
=========================== ======================= ============================================

The triplicated registers are ``mnc_tmr_reg`` instances inside
``mnc_crc``, except ``u_extract.u_control_tmr`` and
``u_hd_buf.u_write_tmr``, which sit in the submodules.

The block check runs twice. The shared engines advance ``block_crc_q``,
and ``u_check_shadow`` (``mnc_crc_check``) runs its own three engines and
register on the same words. At the verdict the two registers must be
equal. Because the shared engines also serve the output stream, the two
copies differ in structure. ``mnc_crc_check`` still keeps its own
hierarchy in synthesis (``keep_hierarchy``) so that the copies are not
merged.

The emit pass is checked by parity. The extractor keeps the parity of
every bit it takes into the pass, the residue it starts from and each
corrected column as it leaves the RAM. The unit keeps the parity of every
word accepted by the DMA. At the end of the pass the word parity must
equal the input parity with the parity of the new residue removed. On a
mismatch the stream checkpoint is not advanced and the TB CRC is
restored. The unload-done record then carries ``StageRetry`` and kind
``FaultParity``, with ``job_last`` and ``tb_crc_ok`` at 0, and the unit
repeats the emit pass, which issues the same request again and overwrites
the same bytes. Job control counts the retry and waits for the second
record. An odd number of wrong bits is found this way. The TB CRC, which
runs over the accepted words, still catches the rest as a failed TB
check.

The copy of the block check also checks the TB CRC in the emit pass. When
the pass starts, ``u_check_shadow`` is loaded with the TB CRC that the pass
starts from (zero on block 0, otherwise the checkpoint), and it advances
with CRC24A, or CRC16 when ``num_cb = 1`` and ``crc16`` is set, on every
word accepted by the DMA. It selects that word with a multiplexer of its
own. At the end of the pass its register must equal the TB CRC register.
On a difference the pass ends as on a parity mismatch, with kind
``FaultSelfCheck``, or ``FaultParity`` when the parity failed as well. A
transient in the shared engines while they advance the TB CRC therefore
repeats the block's output, and so does an upset of the copy's register,
which costs a retry that was not needed.

One gap remains. An uncorrectable buffer word in the emit pass ends the
job with FAULT, although the job control chapter decodes a block again
from its slot. The block has been committed by then, and job control
releases a slot once all its blocks are committed (for a job without
HARQ_STORE at once), so the slot is in most cases loaded with a later
block already. A single upset cannot cause this case, because the check
pass read the same word shortly before and the input parity poisons a bad
half before the check pass. It needs two upsets in one word between the
passes.

Abort
-----

The abort input is registered. From the cycle after ``abort_job_i[j]``
is seen high until the unit is idle for job ``j`` and the input is low,
unload commands and commits of job ``j`` are accepted and dropped. A
command or commit accepted in the cycle of the abort itself is handled
like the other work of the job. A block of job ``j`` in the check pass
stops at once. A pending verdict or unload-done record is withdrawn. A
block in its emit pass runs to the end of the pass, because the DMA
expects every beat of an issued request.

``idle_job_o[j]`` is registered. It is high when, in the previous cycle,
no block of job ``j`` was in the unit and every write request of job
``j`` had its response. A command accepted in the cycle of an abort
therefore shows in ``idle_job_o`` two cycles after the abort. The abort
flag and the job's write-error flag are cleared once the job is idle.

Performance
-----------

In simulation with no backpressure, a block of ``K' = 8448`` bits at
``Zc = 384`` (66 words) reached its verdict 72 cycles after the unload
command, and a block other than the last sent its unload-done record 72
or 73 cycles after the commit. On the last block the write-response
latency of the memory is added. Both passes hand out close to one word a
cycle at large ``Zc``.

Synthesis of the unit alone at the slow corner (``make synth
SYNTH_TOP=mnc_crc SYNTH_KEEP=``) met the 15.625 ns clock with a worst
slack of 0.91 ns, in 27,987 cells with 3,134 registers. The worst path
runs from the buffer RAM through the SECDED correction into the parity of
a column (``u_extract.lanes_parity_q``). The filler beats of a lost pass
are zeroed by the registered flag alone, because zeroing them also in the
cycle of the error puts the beat count compare in front of the CRC
engines, which left 0.10 ns (``u_block_tmr`` to ``u_check_shadow``).

Cover points
------------

The cover properties at the end of ``mnc_crc`` count backpressure on the
TB output stream. The stream moves only in the emit pass, where the beat
comes from the output FIFO or, after a FIFO error, is a filler beat.

===================== ==============================================================
cover point           what it counts
===================== ==============================================================
``c_request_held``    the write request held by the DMA
``c_word_held``       a data beat held by the DMA with one word in the output FIFO
``c_word_held_full``  the same with the FIFO full, which stops the extractor
``c_filler_held``     a filler beat of a lost pass held by the DMA
===================== ==============================================================

Verdicts and unload-done records have no cover point, because job control
never holds them. Its ready for unload-done records is tied high. Its
verdict register is empty whenever the unit reaches the verdict state,
because the commit that job control forms from that register must reach
the unit before the next unload command. A command is taken only in the
idle state and answered only in the verdict and done states, so a command
and an answer never share a cycle. The write request and its response
are counted by the DMA (``c_tb_request_and_response``). Every output
valid comes from the block state, the request register or the FIFO, which
the reset clears, so nothing is transferred in the first cycle after
reset.

Verification
------------

Most of the unit's behaviour at the ports is left to the top-level tests.
The testbench ``dv/unit/crc`` (``crc@upset``) runs the hard-decision buffer
and the event register on their own. It writes 400 runs of random columns
into random buffers, with a flip of one data bit or of one parity flop in
one column of about two thirds of the runs, placed after the column was
registered and before it was written. Every column is read back, and the
flipped half must read as uncorrectable and the other half must read
clean and equal to what was written. It then sends 4,000 random events
through the event register with a flip of a bit of either copy in a
quarter of them, and each flipped event must leave as a single
uncorrectable ``FaultParity`` event. On a copy of the buffer without the
poisoning of the check bits the test failed (278 errors). The top-level
class runs ``upset_class_crc_input`` and ``upset_class_err_events`` place
upsets in the input register and the event registers during a job.

The second testbench of ``dv/unit/crc`` (``tb_out.sv``, test ``crc@fifo``)
runs the whole unit against a model of the written transport block. It
makes jobs of one to three blocks with ``Zc`` of 24, 64, 104, 208 or 384
and random ``K'``, with a valid CRC24A over the transport block and a
valid CRC24B on every block of a segmented job, and writes each block into
the hard-decision buffer with random bits in the lanes that the block does
not use. Its write client takes requests and beats at random and answers
each request after a random delay. Every verdict must be ``StageOk`` with
``cb_crc_ok`` set, and the last unload-done record must carry ``job_last``
and ``tb_crc_ok``. After each job the memory must hold exactly the bytes of
the transport block and no other byte, ``last`` must mark the final beat
of every request, and ``err_o`` must never be valid. Six clean jobs come
first. Then every bit of the output FIFO's count and of both pointers (two
bits each) is flipped in one block of a job in four phases: the unit idle
before the command, the check pass, the emit pass with at least one word
in the FIFO (with the write client ready in 30 % of the cycles), and the
emit pass with the FIFO empty while the extractor still has words to give
(at ``Zc = 24``). The FIFO's error output must rise in the cycle of the
flip. The first two phases must end without a repeated pass, and the two
emit phases with exactly one ``StageRetry`` record of kind
``FaultSelfCheck``. A clean job of three blocks of 8,448 bits follows. On
a copy of the unit with the FIFO's error output left unconnected, the
test failed at the first emit-phase flip, where the pass ended with fewer
beats than its request (assertion ``a_last_beat``).

``crc@zmax96`` runs the same testbench at 96 lanes, with ``Zc`` of 24, 64
or 96 and a final clean job at ``Zc`` = 96. In both runs every check pass
must append exactly one column per column of its block, and below
``Zc = 128`` in as many consecutive cycles. The run fails if no pass was
judged.

The top-level run ``upset_crc_fifo`` draws 10 upsets in the FIFO's count
and pointers at random cycles of random jobs. All 10 ended correct without
a repeated pass, because none of them met an emit pass. The flop list of
that run held bit 0 of each pointer but not its wrap bit. The present list
holds both bits of each pointer.

The retry paths were run once
each on a copy of the top-level testbench, with the ``multi_cb`` test and
an upset forced on block 1 (an accumulator bit in the emit pass, a bit of
``block_crc_q`` in the check pass, two bits of one hard-decision word in
the check pass). In all three the job's output and records matched the
model, except the retry and error counts, which the test does not expect.
``upset_output_retry`` injects three flips of the hard-decision input
register and three of the output FIFO data, each ending with the model's
output and a retry in the record. ``upset_tb_crc`` flips one bit of the
shared engines' next state while they advance the TB CRC over an accepted
word of block 0, and in a second job one bit of the checking copy's
register in the emit pass. Both jobs must end OK with the model's output
and exactly one retry. The concurrent assertions at the end of
each module cover the stream handshakes, request alignment, the word count of each request,
the accumulator bound and the buffer ownership rule above.

Encode input stage
==================

``mnc_crc_attach`` is the first stage of an encode job. For every block
command on ``tbin_cmd`` it reads the block's part of the transport block
through the DMA read client ``RdClientTb`` into a beat buffer, runs the TB
CRC and the block CRC over it and passes the block to ``mnc_enc`` as
``Kb`` information columns (22 for BG1, 10 for BG2), with the CRC bits and
the filler zeros in place. It ends each block with a done record on
``tbin_done``. The unit takes one block at a time, in command order.

Ports
-----

===================== ===== ===================== =============================================
port                  dir   type                  description
===================== ===== ===================== =============================================
``clk_i``             in    logic                 clock
``rst_ni``            in    logic                 asynchronous reset, active low
``cmd_*``             in    ``cmd_t``             block command (``tbin_cmd``)
``done_*``            out   ``done_t``            every column of the block passed
                                                  (``tbin_done``)
``rd_req_*``          out   ``dma_req_t``         read request of ``RdClientTb``
``rd_data_*``         in    ``dma_rdata_t``       read data beats of ``RdClientTb``
``info_valid_o``      out   logic                 information column to the encoder
``info_ready_i``      in    logic                 the encoder takes the column
``info_col_o``        out   ``col_t``             ``job``, ``cb``, ``col``, ``last``, ``err``
``info_bits_o``       out   ``[ZMax-1:0]``        column bits, lane ``j`` in bit ``j``
``abort_job_i``       in    ``[1:0]``             drop the work of job ``j``
``idle_job_o``        out   ``[1:0]``             nothing of job ``j`` is left in the unit
``err_o``             out   ``mnc_err_t``         buffer and voting events, one a cycle
===================== ===== ===================== =============================================

The type parameters default to ``mnc_blk_cmd_t``, ``mnc_load_done_t``,
``mnc_col_t``, ``mnc_dma_req_t`` and ``mnc_dma_rdata_t``. From the command
the unit reads ``job``, ``cb``, ``num_cb``, ``bg``, ``zc``, ``kprime``,
``crc16`` and ``llr_addr``, which holds the job's IN_ADDR at any byte
alignment. The filler count is not read, because the block is padded with
zeros up to ``K = Kb Zc`` and job control has checked ``K' + F = K``.
``rd_data_ready_o`` is high whenever the unit is out of reset. No command
is accepted while the unit is in reset or in the first cycle after it.

Block contents
--------------

With ``C = num_cb``, ``L_CB`` 24 for ``C > 1`` and 0 otherwise and
``L_TB`` 16 when ``crc16`` is set and 24 otherwise, every block carries
``n = K' - L_CB`` bits of the stream ``B``, which is the transport block
of ``A = C n - L_TB`` bits followed by its TB CRC. The unit derives these
quantities for block ``r``:

=============== ==============================================================
quantity        value
=============== ==============================================================
``s``           ``r n``, the first bit of ``B`` in the block
``m``           ``min(s + n, A) - s``, or 0 when ``s >= A``: transport block
                bits read from memory
``w``           ``n - m``: TB CRC bits in the block, from TB CRC bit ``max(s, A) - A``
request         address ``IN_ADDR + floor(s / 8)``, length
                ``ceil((s + m) / 8) - floor(s / 8)`` bytes, no request when ``m = 0``
pad             ``(-m) mod 128``
=============== ==============================================================

Block bit ``k`` is column ``k / Zc``, lane ``k mod Zc``. Bits 0 to
``m - 1`` are transport block bits ``s`` to ``s + m - 1``, where bit ``b``
is bit ``b mod 8`` of byte ``b / 8``. The ``w`` TB CRC bits follow, then
the CRC24B of the block when ``C > 1``, then zeros up to ``K``. A CRC is
appended with the coefficient of its highest power first, as in TS 38.212
section 5.1. Normally only the last block holds TB CRC bits, all
``L_TB`` of them. A short ``n`` can split the TB CRC between two blocks,
and the rule above covers that case as well. Lanes at or above ``Zc``
are zero, and ``last`` is set on column ``Kb - 1``.

Sequence
--------

=========== =====================================================================
state       action
=========== =====================================================================
idle        ``cmd_ready_o`` high; a command of an aborted job is taken and dropped
setup       five cycles that form the quantities above, one adder or multiplier
            deep each
start       the request is made pending, and the CRC pair and packer are cleared
run         read, CRC and columns, until the last column is taken and the read
            has ended
done        ``done_valid_o`` high until accepted
drain       after an abort, wait until the pending request is taken and its
            stream has ended
=========== =====================================================================

The beat buffer is one ``mnc_ram_1r1w`` of 68 words, enough for the 1,057
bytes of the longest block. Each word holds a 128-bit beat with 9 SECDED
check bits (``mnc_secded_enc``). Beats are written in arrival order, and
the read is requested only in the start state, when the whole buffer is
free, so the unit accepts every beat of its stream without waiting for the
encoder.

Every beat is registered before its check bits are formed, and it is
written into the buffer one cycle after it was taken. The DMA delivers
its read data through the correction of its own output queue, and that
path followed by the encoder did not fit the clock in the codec build. The
staged data is held in two copies (``u_read.g_beat``), which are compared
when the beat is written, and its ``valid``, ``last`` and ``err`` flags
are voted (``u_read.u_beat_tmr``). The beat count, the end of the stream
and the bus error are taken from the staged beat, so a beat is counted
only once it is in the buffer.

The word source (``u_read``, module ``mnc_crc_attach_read``, which also
makes the request and drives the buffer ``u_buf``) reads the buffer one beat ahead of its
use and forms 128-bit words from two adjacent beats through a funnel
shift, so that the block's memory bits start after ``pad`` leading zeros
and end exactly on a word boundary. Both beats are corrected by their own
SECDED decoder on the way. The older beat is held as it was read, with
the errors already reported for it, so that its decoder reports only
errors that arose while it was held. The ``m`` memory bits thus fill ``(pad + m) / 128`` words. One more word carries the ``w``
TB CRC bits and the CRC24B, and zero words follow until the packer has
formed every column. A word is taken by the packer and, if it is a memory
word, by the CRC pair in the same cycle.

CRC pair
--------

The two copies (``g_crc[0]``, ``g_crc[1]``, module ``mnc_crc_attach_crc``)
each hold a TB CRC register and a block CRC register and advance them by a
128-bit word a cycle with ``mnc_crc_step`` (CRC24A, or CRC16 when
``crc16`` is set, and CRC24B). Because both start from zero, the leading
zeros of the padded first word change neither CRC. The TB CRC of a block
after the first starts from the checkpoint, which is first stepped back by
``pad`` bits, eight bits a cycle, so that the padded words advance it by
exactly ``m`` bits. When ``C > 1``, the ``w`` TB CRC bits then enter the
block CRC one bit a cycle. The word with the CRC bits is built from copy 0
and compared with copy 1 in the same cycle.

Checkpoint
----------

The TB CRC carries from block to block of a job in ``u_checkpoint_tmr``.
Block 0 starts from zero. When the copies have been compared, the TB CRC
of copy 0 is taken into ``u_tb_final_tmr``, and the checkpoint takes that
value only when the block's done record is accepted with ``StageOk``. A
block that ends with ``StageRetry`` therefore leaves the checkpoint as it
was, and the repeated command starts from the same state. Commands of a
second encode job arrive only after the first job's blocks have left the
encode path, so the unit keeps one checkpoint.

Done record
-----------

============== ================== ==========================================================
``status``     ``kind``           cause
============== ================== ==========================================================
``StageOk``    ``FaultNone``      every column of the block passed without ``err``
``StageFatal`` ``FaultSlvErr``    the read ended with a beat that has ``err``
``StageRetry`` ``FaultEccUncorr`` an uncorrectable beat in the buffer
``StageRetry`` ``FaultSelfCheck`` the two CRC copies or the two staged beat copies disagree
``StageRetry`` ``FaultParity``    the block parity does not match at the last column
============== ================== ==========================================================

The first matching row in the table decides. Once a delivery has started,
the unit always sends all ``Kb`` columns. From the cycle a check has
failed, every column carries ``err``, and the last column carries it in
every case of the table except ``StageOk``. The encoder must drop a
delivery with ``err`` on any column, as the internal interfaces chapter
requires. After a bus error the missing beats are read as zeros.

Upset protection
----------------

Control state sits in ``mnc_tmr_reg`` instances, and data carries check
bits or the block parity. The parity is the exclusive OR of every word
loaded into the word register, taken before the register. For a word from
the beat buffer, 32 partial sums of 4 bits are registered beside the word
and folded into the parity in the next cycle, which keeps the parity tree
off the buffer read path. The packer
keeps the exclusive OR of every column taken by the encoder, and the last
column is checked against the word parity from its own output register
before it is taken. Every bit past the block is zero, so the two must
match.

=========================== ========================== ============================================
state                       protection                 effect of an upset
=========================== ========================== ============================================
staged beat data            two copies                 ``StageRetry``, ``FaultSelfCheck``
staged beat flags           ``u_read.u_beat_tmr``      masked, ``FaultTmr`` event
beat buffer                 SECDED per beat            one bit corrected and reported, two bits give
                                                       ``StageRetry``, ``FaultEccUncorr``
buffer output, held beat    SECDED per beat            as the beat buffer
block command and geometry  ``u_block_tmr``            masked, ``FaultTmr`` event
request, beats, read-ahead  ``u_read.u_read_tmr``      masked, ``FaultTmr`` event
word counts and CRC steps   ``u_source_tmr``           masked, ``FaultTmr`` event
packer control              ``u_pack.u_control_tmr``   masked, ``FaultTmr`` event
sticky check results        ``u_error_tmr``            masked, ``FaultTmr`` event
TB CRC checkpoint           ``u_checkpoint_tmr``,      masked, ``FaultTmr`` event
                            ``u_tb_final_tmr``
abort view                  ``u_abort_tmr``            masked, ``FaultTmr`` event
CRC registers               two copies                 ``StageRetry``, ``FaultSelfCheck``
word register               block parity               ``StageRetry``, ``FaultParity``
pad bits of the first word  masked at the CRC input    none, the packer drops them
packer accumulator          block parity               ``StageRetry``, ``FaultParity``
column register             block parity               ``StageRetry``, ``FaultParity``
parity registers            none                       false mismatch, block repeated
``err_o``                   two copies                 one uncorrectable ``FaultParity`` event
                                                       instead of the event, logged
``idle_job_o``              none                       one cycle of a wrong idle view
=========================== ========================== ============================================

A mismatch between the three copies of a voted register is reported on
``err_o`` as ``corrected`` with kind ``FaultTmr``. Several events in one
cycle form one event, counted in ``corrected`` and ``more_corrected`` or
``uncorrectable`` and ``more_uncorrectable``. Its kind is
``FaultEccUncorr`` when an uncorrectable beat is among them,
``FaultNone`` for a corrected beat and ``FaultTmr`` for mismatches alone.

The parity finds an odd number of wrong bits. A single upset in the word
register reaches both CRC copies and the columns alike, so the appended
CRC agrees with the wrong data and only the parity finds it. The
protection therefore covers single upsets per block attempt. The encoder
drops a delivery whose last column carries ``err``, and the unit sends the
block again (encoder chapter).

Abort
-----

``abort_job_i`` is registered through a voted register. A command of job
``j`` that arrives while the abort is seen is taken and dropped. A block
of job ``j`` stops its columns and its done record at once and waits in
the drain state until its request has been taken and its read stream has
ended, because the DMA delivers every beat of an issued request.
``idle_job_o[j]`` is registered and high when the unit held no block of job
``j`` in the previous cycle.

Performance
-----------

In the no-stall run of the unit testbench (``make test
ONLY=crcattach@perf``, with a memory model that answers at once), a block
of ``K' = 8448`` bits at ``Zc = 384`` (66 words) sent its done record 84
cycles after its command was taken, the last block of a three-block job
109 cycles after it, and a block with a single word 26 cycles after it.
The setup, the step-back of the TB CRC, the staged beat and the serial TB
CRC bits add to the word count. Because the next command is taken only
after the done record, the read latency of the memory adds to every block.
With the first beat of every read 100 cycles after its request (``make
test ONLY=crcattach@latency``), the same blocks took 184, 208 and 126
cycles.
This is well below the encoding time of a block, so the stage does not
set the rate of an encode job.

Synthesis of the unit alone at the slow corner (``make synth
SYNTH_TOP=mnc_crc_attach SYNTH_KEEP= FILELIST=dv/unit/crcattach/lint.f``
on commit 55086c9) met the 15.625 ns clock with a worst slack of 1.51 ns,
in 37,552 cells with 3,666 registers. The beat buffer became five 64-word
RAM macros and four words of flops. The worst path runs from the buffer
RAM through the SECDED correction and the funnel into the word parity.
The packer's accumulator follows with 1.83 ns, from the voted block state
through the select of the output handshake, whose fan-out to the 512 bits
takes about 6 ns of buffers. The staged beat reaches the buffer with more
than 10 ns of slack. The read data port is not timed in a synthesis of the unit alone,
because the constraints give its inputs no delay, so the path from the
DMA that the staged beat shortens shows only in the codec build.

Cover points
------------

The cover property at the end of ``mnc_crc_attach`` counts information
columns held by the encoder. The encoder takes the first column of a block
only when one of its two buffers is free and none is loading, and takes
every later column of the block at once, so only a first column can be
held.

=================== ==============================================================
cover point         what it counts
=================== ==============================================================
``c_first_held``    a block's first column held while both encoder buffers are taken
=================== ==============================================================

The done record is never held, because job control ties its ready high.
A read request is made only in the start state, after the block's
previous stream has ended, so a request never meets read data of the same
client. The column register is cleared by the reset, so no column leaves
in the first cycle after reset.

Verification
------------

The unit testbench ``dv/unit/crcattach`` runs the cases of
``dv/tests/cases/crcattach``, written by ``dv/gen/gen_crcattach_cases.py``
from py3gpp. Its ``nrCRCEncode`` attaches the TB CRC and the CRC24B, and
the cases that follow the segmentation rules are also compared with
``nrCodeBlockSegmentLDPC``. The cases cover ``C = 1`` with CRC16 and
CRC24A, ``C`` from 2 to 4 with CRC24B, fillers, BG1 and BG2, ``Zc`` 2, 4,
7, 48, 52, 104, 120, 192, 208, 240, 288, 320 and 384, block starts in the
middle of a byte, blocks whose memory bits end on a word boundary, a TB CRC
split between two blocks and IN_ADDR at odd byte offsets. Every stream stalls at random. One case ends its second block's
read with ``err`` and must give ``StageFatal``. One case is aborted in the
middle of a block and one while its second block is set up.

===================== ====================================================================
test                  what it checks
===================== ====================================================================
``crcattach@1``       every case, every column and request against the expected values
``crcattach@2``       the same from a random start state of the unit
``crcattach@upset``   one upset per block attempt in a voted copy, a staged beat copy, the
                      beat buffer, the held beat, the word register (pad bits of the first
                      word included), the accumulator, the column register or a CRC
                      register, or two bits of one buffered beat; a delivery without
                      ``err`` must be right, and a ``StageRetry`` record must follow a
                      delivery with ``err``
``crcattach@perf``    no stalls, prints the cycles per block
``crcattach@latency`` as ``crcattach@perf`` with a read latency of 100 cycles
===================== ====================================================================

Over these five tests (``make coverage ONLY=crcattach``) the unit's line
coverage was 99.1 % and its branch coverage 97.0 %. The lines not run are
the default branch of the block sequence and an abort while the done
record waits. The branches not taken are, in addition, an abort whose read
is still running and two events of one kind in one cycle.

In the upset run the assertions ``a_info_stable`` and ``a_column_lanes``
are turned off, because a flipped bit in the column register breaks them
on purpose and must be found by the parity instead.

``make crcattach-faults`` plants six faults, each on its own copy of the
design, and runs ``crcattach@1`` and the upset test with seeds 3, 7 and 11
against each: no block parity check, no comparison of the CRC copies, no
step-back of the TB CRC, no masking of the pad bits at the CRC input, no
``err`` on the columns after a failed check and no comparison of the
staged beat copies. A copy must build, and a run fails at its first error,
because the simulator stops there. The target passes when every fault
makes at least one run fail. All six were caught, the CRC comparison on
two of the three upset seeds and the others on all three.
