Decoder core
============

``mnc_dec`` decodes one channel-buffer slot at a time with a block-parallel
layered min-sum decoder. It processes one edge (one circulant of the base
graph) per cycle on ``ZMax`` lanes, one lane per row of the lifted layer,
and the layers of an iteration one after the other. The values it computes
are defined in the decoder arithmetic chapter.

``mnc_dec`` contains three blocks:

=============== ===========================================================
block           contents
=============== ===========================================================
``mnc_dec_ctl`` command and done handshakes, edge issue, the hazard
                scoreboard (``mnc_dec_sb``), the offset tables and record
                valid bits (``mnc_dec_tables``), the write sequencer
                (``mnc_dec_wseq``), the iteration results and termination
                (``mnc_dec_iter``), the read-out and the fault handling
``mnc_dec_dp``  the lanes: P RAM, check-node record RAM, sign RAM, Q FIFO
                RAM, source select, old and new messages, the serial
                check-node update, normalization, row parity and flips
``mnc_shift``   the cyclic shifter on the read side, in split mode for
                dual-block decodes
=============== ===========================================================

Ports
-----

The ports are those of the instance in ``mnc_top``. Their protocols are in
the internal interfaces chapter. The table lists what the decoder does on
each.

====================== ====================================================
port                   use
====================== ====================================================
``cmd``                accepted only while idle and while the command's job
                       is not being aborted
``done``               one record per accepted command that is not aborted,
                       after the last read-out column has been taken
``sched_cmd``          raised in the cycle after the command is accepted,
                       with ``bg``, ``zc`` and ``dual`` of the command
``sched_col_active``   the activity of both halves of the command's slot,
                       held for the whole decode
``edge``               taken into a two-entry buffer while decoding
                       whenever it has room, and taken and dropped at any
                       other time, so an edge presented before the
                       ``sched_cmd`` handshake is lost. ``edge_ready``
                       depends on the buffer alone
``sched_stop``         high except while the ``sched_cmd`` handshake is
                       awaited and while the block is decoded, so it rises
                       once per decode and stays high while idle
``ch_rd``              one request per issued edge or read-out column that
                       reads a column ``c >= 2`` not yet written in some
                       half, with the command's slot
``hd``                 the information columns in order, one a cycle while
                       ``hd_ready`` is high
``idle_job``           bit ``j`` low from the acceptance of a command of job
                       ``j`` until its done handshake or its abort
``err``                one event per parity error of the decoder's own
                       memories (``uncorrectable`` set, kind
                       ``FaultParity``)
====================== ====================================================

Channel-buffer errors are counted by the unit that owns the buffer, so the
decoder reports them only in its done record.

Storage of soft values
----------------------

P is stored rotated. After a layer with shift ``s`` writes column ``c``,
lane ``j`` of the stored word holds the value of row ``(j + s) mod Zc``,
and the offset table keeps ``r_c = s``. A later read with shift ``s'``
rotates the stored word by ``(s' - r_c) mod Zc``, so the one shifter on the
read side serves every access and the write side needs none. The rotation
is formed as ``s' - r_c``, plus ``Zc`` when the difference is negative.

Each half of the lanes has its own offset table and written bits. A
column whose written bit is clear is read from the channel buffer with
offset 0 (columns 0 and 1 read as zero without a port access). The bits
are cleared at block start, so nothing is copied into P, and the P RAM
contents left by an earlier block or by reset are never read.

Each layer has a record valid bit per half, cleared at block start and
set when the layer's record is written. While it is clear the old message
of every edge of the layer is zero and the record and sign RAMs are not
checked, so the first iteration never depends on RAM contents.

Read pipeline
-------------

Edges enter a two-entry buffer, and the edge at its head issues. The
buffer keeps the hazard check of an edge out of the path from ``edge`` to
``edge_ready``, and adds one cycle between an edge being taken and its
earliest issue. It is emptied whenever the decoder is not decoding, which
drops the edges of an iteration that is not run. Cycles are counted from
the issue cycle ``I`` of an edge.

======= ===================================================================
cycle   action
======= ===================================================================
``I``   scoreboard check, offset and written lookup, rotation, channel
        request
``I+1`` P RAM read, if a half reads P
``I+2`` source select per half (P, channel value or zero), P parity check,
        shifter input, record and sign RAM read
``I+3`` old message from the record and sign, checked against their parity
``I+4`` shifter output ``r``, ``Q = sat(r - L_old)``, check-node update,
        push of ``Q``, the old message sign and ``sgn(r)`` into the Q FIFO
======= ===================================================================

The Q FIFO entry keeps ``sgn(r)`` because a saturated ``Q`` no longer
gives the sign of the value read, which the flip flag needs.

Write pipeline
--------------

A layer of degree ``d`` whose last edge issues in cycle ``T`` is written
in a fixed pattern. Edge ``k`` (0 to ``d - 1`` in processing order) is
written in its landing cycle ``W = T + 4 + k``.

=========== ===============================================================
cycle       action
=========== ===============================================================
``T+3``     ``α`` of the layer registered, from its degree class and the
            bin that holds at ``T+4``
``T+3+k``   Q FIFO read of edge ``k``
``T+4``     normalization of the layer's minima by ``α``, record RAM write,
            record valid bit set
``T+4+k``   new message and ``P = sat(Q + L_new)``, P RAM and sign RAM
            write, offset table and written bit update, row parity and flip
            accumulation
``T+4+d``   failed lanes of the layer added to the iteration count
``T+5+d``   end-of-iteration decision, if the layer ends an iteration
=========== ===============================================================

Normalization and the first write use the check-node state of the last
edge in the cycle of its update. To keep the multiplication off this path,
each lane scales ``|Q|`` of the last edge and both registered minima by
``α`` beside the compare, which then only selects two of the three scaled
values. Because ``(m * a + 8) >> 4`` is computed on the same operands, the
record is the same as when the minima are selected first. The remaining
path (old message register, ``Q``, compare, select, new message, add,
saturation, P parity, P RAM) is one of the longest of the decoder. The
paths that start at a RAM macro output are as long, because the macros'
read access at the slow corner takes 5 to 7 ns of the cycle: the Q FIFO
read through the new P value into the P RAM, and the sign and record
parity checks through the fault flush into the scoreboard.

Every write of a half that has stopped, or of a layer inactive for the
half, is masked: P, sign and record RAM, offset table, written and record
valid bits, failed-lane count and flip flag. In full mode half 0 decides
the mask of both halves.

Conflict rule
-------------

All conflicts are resolved by holding the edge at the head of the buffer,
so the results are exactly those of layered decoding in stream order. An
edge issues in the first cycle, after the previous edge's issue, in which
all of the following hold.

1. Column rule. Every write of the edge's column by an earlier edge has a
   landing cycle ``W <= I``. A read issued in the landing cycle is
   allowed, because the P RAM is read at ``I + 1`` and the offset lookup
   takes the landing write through a bypass.
2. Write-order rule. The last edge of a layer issues at ``T >= T_p + d_p``,
   where ``T_p`` and ``d_p`` are the last-edge issue cycle and degree of
   the layer before it in the stream, so each layer starts writing after
   the previous one has finished.
3. Iteration rule. If the layer before ended an iteration, the last edge
   issues at ``T >= T_p + d_p + 2``, so the first normalization of an
   iteration follows the decision on the previous one.
4. Capacity rule. Fewer than ``QFifoDepth`` edges are issued and not yet
   read from the Q FIFO. With the standard's graphs (degree at most 19)
   this rule never holds an edge.

The schedule must give every layer at least three edges and each column
at most once per layer. The base graphs of TS 38.212, section 5.3.2, meet
both.

A cycle model reproduces the decoder's timing from these rules alone,
given the cycles in which edges reach the head of the buffer. With an
edge presented in every cycle, the generated schedule image and every
layer active at ``Zc = 384``, the decoder takes 382 cycles per iteration
for BG1 and 243 for BG2, measured in the unit testbench and reproduced by
such a model. The limits are 395 and 246.

The scoreboard keeps, for each column, a pending bit, the position ``k``
of the pending write in its layer and one of four layer slots. The slot
holds ``T + 4`` of its layer once the last edge has issued, so the landing
cycle of any pending write is ``base + k``. The column rule compares it
with a free-running cycle counter. Forwarding can be added on the same
landing cycle: a read of ``I`` with ``W`` in ``I + 1`` to ``I + 2`` could
take the write data into the source select at ``I + 2``.

Cycles per block
----------------

With ``hd`` and ``done`` accepted at once and an edge presented in every
cycle from the first, a block takes

    ``L + T_end + d_end + K_b + 14``

cycles from the command handshake to the done handshake, one of them
spent in the edge buffer. ``L`` is the number of cycles from the
``sched_cmd`` handshake to the first edge (1 in the unit testbench, about
22 behind ``mnc_sched``), ``T_end`` the issue cycle of the last edge of
the last iteration counted from the first issue, ``d_end`` the degree of
that layer and ``K_b`` the number of information columns (22 for BG1, 10
for BG2). The next command is accepted in the
cycle after the done handshake.

Iterations and termination
--------------------------

The decoder counts the active layers of each half during the first
iteration and multiplies the thresholds by ``N`` once. During an iteration
each half keeps three results, cleared at the decision:

================ ==========================================================
result           contents
================ ==========================================================
failed lanes     ``F_t``, the sum of the failed lanes of every layer the
                 half writes, added the cycle after the layer's last write
core failure     set when a layer of base-graph row 0 to 3 (a core layer)
                 has a failed lane in the half, so it is clear when
                 ``G_t = 0``
flip             set when a write of the half flips a sign
================ ==========================================================

The half converged when its core failure and flip bits are both clear.
The failed-lane sum only chooses the next bin. After the last write of an
iteration each running half stops when it converged with early
termination enabled or when its iteration count equals ``max_iter``.
Otherwise it takes the next bin and counts on. A stopped half keeps its P
and offsets for the read-out. When no half runs, ``sched_stop`` is raised,
the edges already issued or buffered for the next iteration are dropped
(they have written nothing yet) and the read-out starts in the next
cycle.

Read-out
--------

The read-out issues the information columns in order through the read
pipeline with shift 0, so a written column is rotated by ``(0 - r_c) mod
Zc`` and an unwritten one comes from the channel buffer unrotated. Lane
``j`` of ``hd`` carries the sign of the shifter output, which is zero in
lanes at or above ``Zc`` of each half. Columns wait in a six-entry FIFO,
and a column issues only when its FIFO entry is reserved, so ``hd_ready``
low never stalls the pipeline. The done record follows the last column.

Dual-block mode
---------------

With ``dual`` set the shifter runs in split mode, each half selects its
own source and rotation, and each half keeps its own offsets, written and
record valid bits, bin, iteration count and result. The stream carries
every layer active in either half, and the conflict rules apply to the
stream as a whole, so each half gets exactly the values of its block
decoded alone.

Memories and protection
-----------------------

Sizes are given for ``ZMax = 384``. RAMs with a write mask have one mask
bit per half.

================= ======= ================================ ================
memory            words   word                             protection
================= ======= ================================ ================
P RAM             68      2 × (192 × 8 + 24 parity)        parity per 8
                                                           lanes
record RAM        46      2 × (192 × 15 + 48 parity)       parity per 4
                          (``n1``, ``n2``, ``idx``)        lanes
sign RAM          316     2 × (192 + 12 parity)            parity per 16
                                                           lanes
Q FIFO RAM        32      384 × 10 + 48 parity             parity per 8
                          (``Q``, old sign, ``sgn(r)``)    lanes
offset tables     2 × 68  written bit and 9-bit offset     parity per entry
================= ======= ================================ ================

The sign RAM is addressed by the edge's position in the iteration. A
parity error in a memory read that is used (P for a half reading P, record
and sign for a half with a valid record, every Q FIFO entry and the
looked-up offset entry) ends the decode.

Faults and abort
----------------

A fault stops the stream, drops everything in flight, skips the read-out
and sends a done record with status ``StageRetry``. Job control then
decodes the block again from its slot.

============================================ ==================
cause                                        kind
============================================ ==================
parity error in a decoder memory             ``FaultParity``
``ch_rd_err`` on a channel read in use       ``FaultEccUncorr``
edge with ``err`` set                        ``FaultSchedErr``
============================================ ==================

``abort_job[j]`` for the job of the current command stops the stream and
returns the decoder to idle without a done record, dropping any read-out
column not yet taken. An abort that arrives before the ``sched_cmd``
handshake is held until that handshake, because the command is never
withdrawn.
