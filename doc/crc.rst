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

The encode input stage (TB CRC attach, segmentation and filler
insertion) belongs to the codec build and is not part of this unit yet.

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
one cycle later, one column a cycle without backpressure. The write port
belongs to the decoder, and the read port to the unit. Job control must
not let the decoder write a buffer while a block in it is between its
unload command and its commit or the end of its emission. An assertion
checks this.

A read takes the word, corrects it per half and reports the halves that
the block uses: the upper half for ``half = 1``, both halves when ``Zc``
exceeds ``ZMax/2``, otherwise the lower half. A corrected error is
reported on ``err_o`` with ``corrected`` set. An uncorrectable one is
reported with ``uncorrectable`` set and kind ``FaultEccUncorr``, and it
makes the block fatal (see Errors). Corrected data is not written back,
so a lasting single upset is reported once per read pass.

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

A check passes when the register is zero after the last word. Because the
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
=========== ===================================================================

The verdict carries ``cb_crc_ok`` for the block (the TB check when
``num_cb = 1``), with ``status`` ``StageOk``, or ``StageFatal`` and kind
``FaultEccUncorr`` after an uncorrectable error in the pass, in which case
``cb_crc_ok`` is 0. The unit never reports ``StageRetry``, in the verdict
or in the unload-done record.

A commit with ``discard`` set ends the block at once, with no unload-done
record. Job control decodes the block again and sends a new unload
command for it, which may name the other buffer. A commit without
``discard`` starts the emit pass, except after a fatal verdict. Then
nothing is emitted and the block ends with a ``StageFatal`` unload-done
record. The ``cb`` of a commit must match the block.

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
                word count, uncorrectable flag, ``cb_crc_ok``
stream          next word address, residue (128 bits) and its length, TB CRC register
jobs            per job: outstanding requests, write-error flag, abort flag
request         the write request until the DMA takes it
=============== ========================================================================

The stream register is the checkpoint of the job's output at the start of
every block. It is set from ``out_addr`` when block 0 is committed, it
is loaded into the accumulator at the start of each emit pass, and it
takes the new address and residue when the pass ends. Only
its TB CRC field advances in between, word by word. A block is checked
before it touches the stream, so a discarded block leaves the checkpoint
as it was and the next attempt at the block starts from it. The pass
counters and the accumulator are plain registers: an upset there either
fails the block's check, which leads to a new decode, or fails the TB
check of the job.

A mismatch between the three copies of any register is reported on
``err_o`` as ``corrected`` with kind ``FaultTmr``.

Errors
------

===================================== ============= ================== ============================
event                                 ``err_o``     status             reported in
===================================== ============= ================== ============================
corrected buffer error                corrected     none
uncorrectable error in the check pass uncorrectable ``StageFatal``,    verdict, then unload-done
                                                    ``FaultEccUncorr``
uncorrectable error in the emit pass  uncorrectable ``StageFatal``,    unload-done of the block
                                                    ``FaultEccUncorr``
write response with ``err``           none          ``StageFatal``,    every later unload-done of
                                                    ``FaultSlvErr``    the job
TMR copy mismatch                     corrected     none
===================================== ============= ================== ============================

An emit pass that meets an uncorrectable error still sends every beat of
its request, so the DMA sees the promised length. When several events
fall in one cycle, ``err_o`` carries one of them, an uncorrectable error
first.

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

Verification
------------

No testbench of the unit is part of the project, and its behaviour at
the ports is left to the top-level tests. The concurrent assertions at the end of each module cover the
stream handshakes, request alignment, the word count of each request,
the accumulator bound and the buffer ownership rule above.
