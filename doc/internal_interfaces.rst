Internal interfaces
===================

Every internal interface is a valid/ready stream of a packed struct from
``mnc_pkg``, or a fixed-latency port where the decoder's timing must not
depend on its partner. A transfer happens in a cycle where valid and ready
are both high. Valid never waits for ready, and a raised valid holds its
data until the transfer. Wide data (channel columns, hard-decision columns)
travels on its own port beside the struct, sized by ``Cfg.ZMax``.

All units take ``Cfg`` (``mnc_pkg::mnc_cfg_t``), ``clk_i`` and ``rst_ni``,
and the register state ``ctrl_i`` (``mnc_ctrl_t``) where they need it.
Every unit reports counted memory errors on an ``err_o`` port
(``mnc_err_t``, one event a cycle). The event names its job and carries
one error of each kind in ``corrected`` and ``uncorrectable``, and the
further errors of the same cycle in the counts ``more_corrected`` and
``more_uncorrectable`` (0 to 3 each), which are zero in a unit that sees at
most one error a cycle.

Job control and stages
----------------------

``mnc_fault`` sends every stage the same block command
(``mnc_blk_cmd_t``) on its own stream and receives a done record per
command. It owns the two channel-buffer slots and the two hard-decision
buffers and names them in each command.

================= ============== ======================== =====================================
stream            from → to      struct                   meaning
================= ============== ======================== =====================================
desc              regs → fault   ``mnc_desc_entry_t``     head of the highest-priority queue,
                                                          answered to a request (see below)
record            fault → regs   ``mnc_record_t``         completion record, ready low on a full ring
log               fault → regs   ``mnc_log_entry_t``      fault log entry (valid only, never dropped)
load_cmd          fault → ratrec ``mnc_blk_cmd_t``        load block ``cb`` into ``slot``/``half``
load_done         ratrec → fault ``mnc_load_done_t``      slot filled, column activity valid
dec_cmd           fault → dec    ``mnc_blk_cmd_t``        decode ``slot``, read out into ``hd_buf``
dec_done          dec → fault    ``mnc_dec_done_t``       iterations, converged, after read-out
unload_cmd        fault → crc    ``mnc_blk_cmd_t``        check block ``cb`` in ``hd_buf``/``half``
verdict           crc → fault    ``mnc_verdict_t``        CB check result (TB check for C = 1)
commit            fault → crc    ``mnc_commit_t``         emit the block, or discard it for a retry
wb_cmd            fault → ratrec ``mnc_blk_cmd_t``        write block ``cb`` of ``slot``/``half`` to
                                                          ``harq_addr``
wb_done           ratrec → fault ``mnc_load_done_t``      every write of the block has its response
unload_done       crc → fault    ``mnc_unload_done_t``    block left its buffer; on the last block
                                                          of a job, every output write has its
                                                          BRESP and ``tb_crc_ok`` is final
================= ============== ======================== =====================================

The desc stream is a request and an answer rather than a valid and ready
pair. Job control raises ``desc_req`` for one cycle when it can take a
descriptor and ``desc_pending`` shows that a queue holds one. In that cycle
the register unit pops the head of the highest-priority queue that holds an
entry, and exactly two cycles later it raises ``desc_valid`` for one cycle
with the entry, which job control must take. Job control sends no further
request until the answer has arrived. Both ``desc_req`` and ``desc_valid``
come from registers.

A stage that answers with status ``StageRetry`` is given the same command
again. A discarded block gets no unload_done, and an unload_done with
``StageRetry`` is followed by another one for the same block. A decode that
ends with kind ``FaultEccUncorr`` (an uncorrectable channel-buffer read)
reloads the slot before the block is decoded again. After a ``StageFatal``
verdict job control aborts the job and sends no commit. An ``rm_done``
with ``StageFatal`` is instead followed by the block's ``rm_cmd`` and
``enc_cmd`` again, as the job control chapter describes.

In dual-block mode one decode command (``dual`` set) covers blocks ``cb``
(lanes below ``ZMax/2``) and ``cb + 1`` (the upper half), both loaded into
one slot by two load commands with ``half`` 0 and 1. The unload commands
stay one per block, with ``half`` naming the lanes.

``abort_job_i[j]`` from ``mnc_fault`` makes every unit drop the work of job
``j``: queued commands are discarded, running stages stop at the next
safe point, and the unit reports ``idle_job_o[j]`` once it holds no state
and no outstanding memory access for the job. The abort is a level, held
until every unit reports idle. A command of a job under abort can be
withdrawn before its transfer, so a unit must not take it as held. A write client still sends every data beat
of each request that the DMA accepted, also after an abort.

Encode path
-----------

The codec build adds three stages for encode jobs. Each takes the block
command of job control on its own stream and answers with a done record,
under the same retry rule as the decode stages.

================= ================= ======================== ===================================
stream            from → to         struct                   meaning
================= ================= ======================== ===================================
tbin_cmd          fault → crc       ``mnc_blk_cmd_t``        read, attach CRCs to and segment
                                                             block ``cb`` of the transport block
tbin_done         crc → fault       ``mnc_load_done_t``      every information column of the
                                                             block has been passed to the encoder
enc_cmd           fault → enc       ``mnc_blk_cmd_t``        encode block ``cb``
enc_done          enc → fault       ``mnc_load_done_t``      codeword checked and passed to the
                                                             rate matcher
rm_cmd            fault → ratmatch  ``mnc_blk_cmd_t``        select, interleave and write block
                                                             ``cb``
rm_done           ratmatch → fault  ``mnc_unload_done_t``    block written; on the last block of
                                                             a job every write has its BRESP
info_col          crc → enc         ``mnc_col_t``            information column ``col`` of the
                                                             block, ``ZMax`` bits beside it
cw_col            enc → ratmatch    ``mnc_col_t``            codeword column ``col`` from 2 to
                                                             ``C_bg - 1``, ``ZMax`` bits beside it
enc_sched_cmd     enc → sched       ``mnc_sched_cmd_t``      one pass over every layer of ``bg``
enc_edge          sched → enc       ``mnc_edge_t``           edges of that pass in image order,
                                                             ``iter_last`` on the final edge
================= ================= ======================== ===================================

Lane ``j`` of column ``c`` carries bit ``c * Zc + j`` of the block, and lanes
at or above ``Zc`` are zero. Filler bits enter the encoder as zero. An
encoder done record with ``StageRetry`` reports a failed H·c check. The
command is then sent again, and the encoder encodes the block again from
the information bits it still holds, so the CRC stage is not repeated.
A column read with an uncorrectable error carries ``err``, and the
receiving stage drops that delivery. Job control sends ``rm_cmd`` for a
block before or while the encoder delivers the block's columns, never after
its ``enc_done``. ``enc_stop`` from the encoder closes an open schedule pass
at once.

DMA client ports
----------------

Read clients (``RdClientLlr``, ``RdClientHarq``, ``RdClientSched``,
``RdClientTb``) each have a request stream (``mnc_dma_req_t``: byte
address, byte length, job) and a data stream (``mnc_dma_rdata_t``). Stream
byte ``i`` arrives in byte lane ``i mod 16`` of data beat ``i / 16``,
whatever the start address, and ``last`` marks the final beat. A client
may queue its next request before the previous stream has finished. The
streams of one client are delivered in request order. A client must accept
the data of every stream it requested without waiting for any other DMA
stream, or for a unit that itself waits on DMA reads, so every reassembly
slot drains. Every accepted read request ends with exactly one beat that
has ``last`` set. After an unrecoverable error the stream ends early with a
beat that has ``err`` and ``last`` set.

Write clients (``WrClientTb``, ``WrClientHarq``, ``WrClientEnc``) have a
request stream (address aligned to 16 bytes, byte length, job), a data
stream of whole beats (``mnc_dma_wdata_t``, the last beat's unused bytes
are not written) and a response stream (``mnc_dma_wresp_t``) with one
response per request, sent after the request's last BRESP.

Decoder ports
-------------

``mnc_dec_ctl`` sends ``mnc_sched`` one ``mnc_sched_cmd_t`` per decode,
with the slot's column activity of both halves beside it. Its ``job``
field names the job whose decode reads the schedule, so that a schedule
error is charged to that job. ``mnc_sched``
then streams the edges (``mnc_edge_t``) of every layer active in either
half, iteration after iteration, until the decoder raises ``sched_stop``.
The edge's shift is already reduced modulo ``Zc``, ``layer`` is the
base-graph row, and ``half_active`` tells each half whether the layer is
active for it (``half_active[1]`` is 0 outside dual-block mode). An edge
read with an uncorrectable schedule error has ``err`` set, and the stream
ends with it.

The channel-buffer read port of ``mnc_ratrec`` has no ready. A request
(slot, column ``2 <= c < C_bg``) is answered exactly ``ChReadLatency``
cycles later with all ``ZMax`` lanes (int8 each) and an uncorrectable flag.
Lanes at or above ``Zc`` (within each half in dual-block mode) carry no
defined value and are ignored. The request addresses the RAMs in the cycle
it is made, so the decoder must drive it with little logic after its
registers. The answer leaves a register through the SECDED correction only.
The decoder has absolute priority on this port.
``ch_active[slot][half][column]`` holds the column activity of each slot
and half, valid from the slot's load_done until it is loaded again.

The hard-decision stream (``mnc_hd_ctl_t`` with ``ZMax`` bits beside it)
carries the information columns of one read-out in column order, lane
``j`` of column ``c`` being bit ``c * Zc + j`` of the block in the lower
half, or of the upper block at lane ``ZMax/2 + j`` in dual mode.

Shifter
-------

``mnc_shift`` (parameters ``ZMax`` and ``ElemWidth``) rotates a vector of
``ZMax`` elements with a fixed latency of ``ShiftLatency`` cycles and no
backpressure. Its ports are ``valid_i``, ``data_i``, ``zc_i``, ``split_i``,
``shift_i[1:0]``, ``valid_o`` and ``data_o``. In full mode output element
``j < Zc`` is input element ``(j + shift_i[0]) mod Zc``. In split mode each
half ``h`` of ``ZMax/2`` elements rotates on its own: output element
``h ZMax/2 + j`` is input element ``h ZMax/2 + (j + shift_i[h]) mod Zc``
for ``j < Zc``. Output elements at or above ``Zc`` within their half (or
within the vector in full mode) are zero. Shifts are below ``Zc``.
With the parameter ``RegisterOutput`` cleared the output register is left
out, so ``data_o`` and ``valid_o`` come one cycle earlier, from the merge
of the second cycle. The decoder's read shifter is built this way and
registers the rotated value after the old message has been subtracted.
With the parameter ``CheckControl`` set, the registered shift amounts and
lane masks carry a check bit, and ``valid_o`` stays low for a word whose
control registers fail the check.
