Decoder core
============

``mnc_dec`` decodes one channel-buffer slot at a time with a block-parallel
layered min-sum decoder. It processes one edge (one circulant of the base
graph) per cycle on ``ZMax`` lanes, one lane per row of the lifted layer,
and the layers of an iteration one after the other. The values it computes
are defined in the decoder arithmetic chapter.

``mnc_dec`` contains three blocks:

==================== ==========================================================
block                contents
==================== ==========================================================
``mnc_dec_ctl``      the read pipeline stages, the read classification
                     (``mnc_dec_look``, with two copies of the scoreboard
                     ``mnc_dec_sb`` and the offset tables and record valid bits
                     ``mnc_dec_tables``), the read-out, and the two blocks
                     below
``mnc_dec_block``    the command and done handshakes, the triplicated block
                     state, the cycle counter, the fault handling and the error
                     events
``mnc_dec_lockstep`` two copies each of the edge buffer and issue rules
                     (``mnc_dec_issue``), the write sequencer
                     (``mnc_dec_wseq``) and the iteration results and
                     termination (``mnc_dec_iter``), compared in every cycle
``mnc_dec_dp``       the lanes: P RAM, check-node record RAM, sign RAM, Q FIFO
                     RAM, residue RAM and residue shifter, source select with
                     forwarding, old and new messages, the serial check-node
                     update, normalization, two copies of the row parity and
                     settled bits (``mnc_dec_row``), flips, and the lane-sum
                     checks of both shifters (``mnc_dec_rot_check``)
``mnc_shift``        the cyclic shifter on the read side, in split mode for
                     dual-block decodes
==================== ==========================================================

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
``edge``               taken into a three-entry buffer while decoding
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
``err``                one event per cycle in which a read of the decoder's
                       own memories fails its parity (``uncorrectable`` set,
                       kind ``FaultParity``, further failing reads of the
                       cycle in ``more_uncorrectable``), and one per cycle
                       in which a copy of the block state is outvoted
                       (``corrected`` set, kind ``FaultTmr``)
====================== ====================================================

Channel-buffer errors are counted by the unit that owns the buffer, so the
decoder reports them only in its done record.

Value widths
------------

Every width of the lanes follows from four fields of the configuration
struct (``PWidth``, ``MsgMagWidth``, ``FracBits`` and ``MsgOffset``),
which set ``V_max``, ``M``, ``f`` and ``o`` of the decoder arithmetic
chapter, and from the 4-bit α code. ``L_max`` is the largest message
magnitude that any α code gives. The table gives the widths of the
shipped builds (``PWidth`` 9, ``MsgMagWidth`` 6, ``FracBits`` 1,
``MsgOffset`` 2).

=============================== ========================================= ====== ===============
value                           range                                     bits   localparam
=============================== ========================================= ====== ===============
scaled channel value            ``ch * 2^f``, -254 to 254                 9      ``ValueWidth``
``P``, ``Q``, ``r``             ``-V_max`` to ``V_max``, -255 to 255      9      ``ValueWidth``
``|Q|``, minima, ``n1``, ``n2`` 0 to ``M``, 0 to 63                       6      ``MagWidth``
scaled minimum                  ``m * a - 16 o``, -32 to 913              11     ``ScaledWidth``
largest message                 ``max(((M * a) >> 4) - o, 0)``, 0 to 57   5 of 6 ``TopWidth``
residue ``D``                   ``-2 L_max`` to ``2 L_max``, -114 to 114  8      ``ResWidth``
write sum                       ``-(V_max + 3 L_max)`` to                 10     ``SumWidth``
                                ``V_max + 3 L_max``, -426 to 426
=============================== ========================================= ====== ===============

A channel value is shifted left by ``f`` bits where the source select
takes it from the channel slot, fillers included, so ``P`` spans the same
LLR range as the channel slot and the channel slot and HARQ regions keep
their units. ``Q = sat(r - L_old)`` and the write sum are formed in the
write sum's width, which holds both exactly.

The largest message register keeps only the bits that some α code sets
and another clears. A constant function runs the normalization of ``M``
for all 16 codes, and the other bits are restored as constants where the
register is read. With the shipped values the largest message is
``4 a - 3`` for codes 1 to 15 and 0 for code 0, so bit 1 is always clear
and bits 0 and 2 to 5 are stored.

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

Edges enter a three-entry buffer, and the edge at its head issues. The
buffer keeps the hazard check of an edge out of the path from ``edge`` to
``edge_ready``. Its head is a register of its own, which is zero while the
buffer is empty. An edge taken from ``edge`` goes into one of the two
entries behind the head and reaches the head one cycle later at the
earliest, because ``edge`` arrives too late in the cycle to select the
scoreboard entry of the next head. Two cycles therefore pass between the
first edge of a block being taken and its issue. With an edge offered in
every cycle, the entry behind the head is refilled at every issue, so the
buffer costs no cycle per issue. It is emptied at a flush and whenever the decoder is not
decoding, which drops the edges of an iteration that is not run. The
column looked up in the offset tables is the head edge's column ORed with
the read-out column, because the first is zero outside the run and the
second is zero outside the read-out. This keeps the voted block state off
the lookup. The scoreboard looks up the head edge's column alone, and its
lookup is registered (see the conflict resolution below). Cycles are
counted from the issue cycle ``I`` of an edge.

======= ===================================================================
cycle   action
======= ===================================================================
``I``   scoreboard check and read class, offset and written lookup,
        rotation, channel request
``I+1`` P RAM read, if a half reads P
``I+2`` source select per half (P, forwarded value, scaled channel value
        or zero), P parity check, shifter input, record and sign RAM read
``I+3`` old message from the record and sign, checked against their
        parity, shifter output ``r``, ``Q = sat(r - L_old)``, ``|Q|``
        limited to the largest message, ``sgn(r)`` and the old message sign
        registered
``I+4`` check-node update, push of ``Q``, the old message sign and
        ``sgn(r)`` into the Q FIFO
======= ===================================================================

The read shifter has no output register. Its second cycle ends in the
subtraction of the old message, so that the check-node update starts from
registered ``Q`` and ``|Q|``. ``sgn(r)`` is registered with them and gives
``hd`` in the read-out.

The Q FIFO entry keeps ``sgn(r)`` because a saturated ``Q`` no longer
gives the sign of the value read, which the flip flag needs. It keeps the
old message sign for the residue of the layer's own writes.

Each lane registers a parity bit over ``Q``, the old message sign and
``sgn(r)`` beside them. It is formed from both candidate values of ``Q``
before the old sign selects one, so the select and the parity run side by
side. In the next cycle the bit is compared with the parity of the
registered lane, and ``|Q|`` is compared with the magnitude of the
registered ``Q``. ``|Q|`` has no parity bit of its own because the limiter
already ends the longest path into these registers. A mismatch counts
while stage ``I+4`` holds an edge or a read-out column, and it reaches the
hold flag through the datapath's registered check.

The read shifter is checked by the exclusive-or of the used lanes of each
half (the lane sum), taken before and after the rotation. The input sum is
taken over groups of eight lanes at ``I+2`` and registered. A half that
takes the value written in the same cycle is left out of it, because that
value ends the longest path of the decoder, and its sum is taken at ``I+3``
from the forward register, which holds the same value then. The output sum
is taken over groups of eight lanes at ``I+3`` beside the subtraction and
registered. Both sums are compared at ``I+4``, while the stage holds an edge
or a read-out column. A single wrong bit in a used lane of the shifter's
input register changes the output sum, so it is always found.

The shifter's control rank (the two shift amounts and the two lane masks of
each half) carries one check bit. The bit is formed from the shift amounts
and ``Zc`` alone, because a half's take-down mask holds as many ones as its
upward shift amount and its in-range mask holds ``Zc`` ones. The parity of
the whole rank is compared with the bit in the shifter's second cycle, and
a mismatch clears the shifter's valid. The sequencer flags a cycle in which
stage ``I+3`` holds a word and the shifter's valid is clear. The residue
shifter has the same check bit, and a residue RAM write without the
shifter's valid is flagged.

Write pipeline
--------------

A layer of degree ``d`` whose last edge issues in cycle ``T`` is written
in a fixed pattern. Edge ``k`` (0 to ``d - 1`` in processing order) is
written in its landing cycle ``W = T + 4 + k``.

=========== ===============================================================
cycle       action
=========== ===============================================================
``T+3``     ``α`` of the layer registered, from its degree class and the
            bin that holds at ``T+4``, and the layer's old record (``n1``,
            ``n2``, ``idx`` per lane, zero while its record valid bit is
            clear) held for its writes
``T+3+k``   Q FIFO read of edge ``k``, and residue RAM read if the edge was
            read by residue
``T+4``     normalization of the layer's minima by ``α``, record RAM write,
            record valid bit set
``T+4+k``   new message and ``P = sat(Q + L_new + D)``, P RAM and sign RAM
            write, offset table and written bit update, row parity, settled
            lanes and flip accumulation, residue ``L_new - L_old`` of the edge and the
            sign it writes into the residue shifter if a later read of its
            column went ahead
``T+5+k``   the written value held in the forward register
``T+6+k``   rotated residue written into the residue RAM
``T+4+d``   failed lanes and extension check of the layer taken into the
            iteration results
``T+5+d``   core decision, if the layer is the last core layer of an
            iteration, and end decision, if the layer ends an iteration
            (core decision first when both fall together)
=========== ===============================================================

``D`` is zero except for an edge read by residue (see below). The old
record is held in registers because the record RAM takes the layer's new
record at ``T+4``, before the layer's writes. One set of registers is
enough, because the next layer's last edge issues at ``T + d`` or later and
so loads them in or after the cycle of this layer's last write.

Normalization and the first write use the check-node state of the last edge
in the cycle of its update. To keep the multiplication off this path, each
lane scales ``|Q|`` of the last edge and both registered minima by ``α``
beside the compare, which then only selects two of the three scaled values.
Because ``max(((m * a) >> 4) - o, 0)`` is computed on the same operands,
the record is the same as when the minima are selected first. The offset
is subtracted from the product before the shift (``(m * a - 16 o) >> 4``,
zero when negative), which gives the same value without a subtraction
after the multiplier. The new message is added to ``Q + D`` as its ones'
complement with a carry in, so no negation precedes the adder. Each lane's
share of the P parity is taken from the sum beside the saturation, so the
parity tree does not wait for the saturated value. ``Q`` itself is formed
in the shifter's second cycle for both signs of the old message, and the
sign read from the sign RAM only selects between the two, which keeps that
macro's read off the adders.

The remaining path (registered ``α`` through its fan-out to every lane,
scaling, select, new message, add, saturation, P parity, P RAM) is one of
the longest of the decoder. The paths that start at a RAM macro output are
as long, because the macros' read access at the slow corner takes 5 to 7 ns
of the cycle: the Q FIFO read through the new P value into the P RAM and
into the source select of a forwarded read, the record and sign reads into
the ``Q`` registers, and the parity checks through the fault flush.
``Q + D`` is added beside the new message, so the residue adds one adder to
the P path, not two.

The adders of these paths are written out as prefix trees, and the
normalization's product as a carry-save sum of its four partial products
and the offset ahead of one prefix adder, because synthesis builds ripple
adders where its estimate of the layout sees time to spare. Synthesis
still remaps much of them (see the implementation chapter). ``|Q|`` is
limited from the unsaturated difference, which gives the same magnitude
because ``M`` is below ``V_max``, so the saturation stays off its path,
and the parity bit of ``Q`` is taken from the difference beside the
saturation as the P parity is. The residue of a write is the ones'
complement of the new message plus the negated old message and a carry,
so it needs no negation after the normalization either.

Every write of a half that has stopped, or of a layer inactive for the
half, is masked: P, sign and record RAM, offset table, written and record
valid bits, failed-lane count, flip flag and residue (which is then zero).
In full mode half 0 decides the mask of both halves.

Conflict resolution
-------------------

A read of column ``c`` conflicts with the writes of ``c`` by earlier edges
of the stream that have not yet landed. The sequencer classifies every read
in the cycle it would issue, from the landing cycles of those writes alone,
and resolves the conflict by forwarding, by residue update or, when
neither applies, by holding the edge at the head of the buffer (a stall).
The classification uses the stream as a whole, so in dual-block mode it
does not depend on the half.

Let ``W`` be the landing cycle of the newest earlier write of ``c`` (none
if ``c`` has not been written in this decode) and ``W'`` that of the write
of ``c`` before it. Both are known when the read is classified, because
every earlier layer has issued its last edge. The read of an edge at
position ``k`` in its layer is classified in a candidate cycle ``t`` as
follows, in this order:

1. Stall, if ``W' > t``.
2. Fresh, if there is no such write or ``W <= t``. The P RAM is read at
   ``t + 1`` and so sees every write landed up to ``t``. The offset lookup
   takes a write landing at ``t`` through a bypass.
3. Forwarded, if ``W = t + 1`` or ``W = t + 2``. The value that the write
   stores is taken into the source select at ``t + 2``, from the write
   stage itself (``W = t + 2``) or from the forward register that holds it
   for one cycle (``W = t + 1``). In dual-block mode, a read with
   ``W = t + 1`` whose writing layer is inactive in one half is a stall
   instead, because that half would read the P RAM in the cycle of the
   write, which the RAM macros do not allow.
4. Residue, if ``W >= t + 3`` and the edge is not its layer's last edge or
   ``t >= W - k``. The read takes the P value that the RAM holds, which is
   the value before the newest write.
5. Stall otherwise.

A stalled edge is classified again in the next cycle. Rule 1 holds a read
for at most two cycles, because the write before the newest one always
lands by the third cycle after the last edge of the reader's previous
layer. A residue read always has the layer just before its own in the
stream as its intervening layer, because a write by an earlier layer lands
at most two cycles after the first possible read of the reader's layer.

A forwarded half is rotated by ``s - s_w``, plus ``Zc`` when negative,
where ``s_w`` is the shift of the writing edge, because the forwarded word
is in the order in which the write stores it. A half that the writer does
not write (its layer inactive for the half in dual-block mode) reads P or
the channel with its own offset as a fresh read does. A half that stopped
may read a forwarded value that it never stored, which is harmless because
it writes nothing further.

An edge issues in the first cycle, after the previous edge's issue, in
which its read is not a stall and all of the following hold.

1. Write-order rule. The last edge of a layer issues at ``T >= T_p + d_p``,
   where ``T_p`` and ``d_p`` are the last-edge issue cycle and degree of
   the layer before it in the stream, so each layer starts writing after
   the previous one has finished.
2. Iteration rule. If the layer before ended an iteration or is the last
   core layer of an iteration, the last edge issues at
   ``T >= T_p + d_p + 2``, so the first normalization after it follows the
   decision on the previous layers. The last core layer is the fourth layer
   of base-graph rows 0 to 3 in the iteration, and the schedule must place
   the four core layers first in every iteration.
3. Residue rule. The last edge of a layer issues at ``T >= W_r - k_r`` for
   every edge of the layer read by residue, with ``W_r`` its intervening
   write and ``k_r`` its position. The edge's own write then lands at
   ``W_r + 4`` or later, after the rotated residue has been stored. Rule 4
   of the classification is the same condition for the last edge itself.
4. Capacity rule. Fewer than ``QFifoDepth`` edges are issued and not yet
   read from the Q FIFO. With the standard's graphs (degree at most 19)
   this rule never holds an edge.

The schedule must give every layer at least three edges and each column
at most once per layer. The base graphs of TS 38.212, section 5.3.2, meet
both.

Residue update
--------------

When edge ``e`` of layer ``B`` reads column ``c`` by residue, layer ``A``
before it writes ``c`` with its edge ``e_A`` (shift ``s_A``) after the
read. ``e_A`` computes, at its own write, the residue ``D = L_new - L_old``
of its messages per lane, with ``L_old`` from the held old record and the
old sign of its Q FIFO entry. The residue of a half whose write is masked
is zero. The residue and the sign that ``e_A`` writes are rotated by
``s_e - s_A`` in a second instance of the shifter and stored in the
residue RAM at the Q FIFO address of ``e``, and the two write enables of
``e_A`` are kept beside it. When ``e`` is written, its residue is read with
its Q FIFO entry and added, ``P = sat(Q + L_new + D)``, and its flip flag
compares with the stored sign in each half that ``e_A`` wrote. The exact
values are in the decoder arithmetic chapter.

The scoreboard keeps, for each column, a pending bit, the position ``k``
of the pending write in its layer, one of four layer slots, the shift and
the two half write enables of the writing edge, the landing cycle of the
write before it and its pending bit, and a residue mark with the Q FIFO
address and rotation of the reader. A slot holds ``T + 4`` of its layer
once the last edge has issued, so the landing cycle of any pending write
is ``base + k``. The classification compares it with a free-running cycle
counter. When a write of a marked column lands, its residue goes to the
residue shifter and the mark is cleared. The Q FIFO address of an edge is
known at issue, because it is the number of edges issued since the last
flush, modulo ``QFifoDepth``.

The scoreboard's entry for the head column is held in a register, so that
the read class starts at a flop and not at the column select. The entry
also holds the number of cycles to the landing of the newest write and of
the write before it, which are counted down by one in every cycle, so the
class needs no addition. In every cycle the entry for the next cycle is
formed twice: from the held entry, and from the column of the edge that
becomes the head if the head moves (the buffer's entry behind the head,
zero while it is empty). Every column forms its counts for the next cycle
ahead of the column select. The updates that
the scoreboard makes in that cycle (the issue, a landing write, the end of
an earlier write and a layer base) are applied to both, and the move (an
issue or an empty head) selects one of them at the end of the cycle. The
count-down relies on the cycle counter stepping by one in every cycle. A
flush leaves the entry stale for one cycle, in which the head is empty, so
that the flush, which an issue can raise through a parity error, stays off
the column select. The entry is compared in every cycle but a stale one
with the columns at the head column, off the issue path, and the result
is registered before it reaches the hold flag.

The scoreboard clears its pending, based, earlier-write and mark bits in
the cycle after the flush, not in the flush cycle, because a memory parity
error raises the flush late in its cycle. Nothing issues, lands or sets a
base in that cycle, because the flush has emptied the edge buffer and the
write stage. The positions, slots, shifts, enables, landing cycles, bases
and residue addresses are written at every issue or base, with or without
a flush, because they have a meaning only while one of those bits is set.

Timing and path counts
----------------------

A cycle model reproduces the decoder's timing and the class of every read
from these rules alone, given the cycles in which edges reach the head of
the buffer. Behind ``mnc_sched`` an edge is at the head in every cycle
from the cycle after the first edge of a decode is taken, so the timing and the classes are a
function of the schedule, the lifting size and the active layers of the
stream. An edge that reaches the head late can change the class of later
reads and so, through the residue, the decoded values. The unit testbench
presents an edge in every cycle.

The read classes of each iteration are counted by ``mnc_dec_paths``
(instance ``u_paths`` of ``mnc_dec_ctl``), a monitor that exists for the
testbench only and is left out of synthesis. Every issued read of a decode counts once under its class, and
a read that was stalled in at least one cycle before it issued counts
under ``stalled`` as well.

=================== =======================================================
counter             reads of the iteration
=================== =======================================================
``path_fresh``      issued fresh
``path_forward``    issued forwarded, from either stage
``path_residue``    issued by residue
``path_stalled``    held by a stall in at least one cycle
``path_cycles``     cycles from the issue of the previous iteration's last
                    edge (or the first issue) to that of this iteration's
                    last edge
=================== =======================================================

The counts of an iteration are copied into ``path_last`` when its last edge
issues, and with the plusarg ``+dec_paths`` (test ``dec@paths``) the simulator prints one line
per iteration. The limits at ``Zc = 384`` with every layer active are 395
cycles per iteration for BG1 and 246 for BG2. The measured figures are in
the performance chapter.

Cycles per block
----------------

With ``hd`` and ``done`` accepted at once and an edge presented in every
cycle from the first, a block takes

    ``L + T_end + d_end + K_b + 15``

cycles from the command handshake to the done handshake, two of them
spent in the edge buffer. ``L`` is the number of cycles from the
``sched_cmd`` handshake to the first edge (1 in the unit testbench, about
22 behind ``mnc_sched``), ``T_end`` the issue cycle, counted from the
first issue, of the last edge of the layer whose decision stops the block
(the last core layer of the iteration or its last layer), ``d_end`` the
degree of that layer and ``K_b`` the number of information columns (22 for BG1, 10
for BG2). The next command is accepted in the
cycle after the done handshake.

Iterations and termination
--------------------------

The decoder counts the active layers of each half during the first
iteration and multiplies the thresholds by ``N`` once. The product of each
threshold with ``Zc`` is registered before the product with the layer
count, so that the two multipliers take a cycle each. During an iteration
each half keeps these results, cleared at the end decision:

================ ==========================================================
result           contents
================ ==========================================================
failed lanes     ``F_t``, the sum of the failed lanes of every layer the
                 half writes, counted the cycle after the layer's last write
core failure     set when a layer of base-graph row 0 to 3 (a core layer)
                 has a failed lane in the half, so it is clear when
                 ``G_t = 0``
core flip        set when a write of a core layer of the half flips a sign
extension        set when a lane of an extension layer of the half fails
failure          and is not settled (``E_t``)
extension flip   set when a write of a core column by an extension layer of
                 the half flips a sign (``X_t``)
================ ==========================================================

A lane is settled when the write of the layer's extension-parity column
gives it a message of the largest magnitude for the layer's ``α``. The
datapath keeps a settled bit per lane beside the row parity, and an
extension-parity column is recognized by its index (26 and above for BG1,
14 and above for BG2), which is also how its flips are left out. At the end
decision the half also keeps whether its extension results were clear, for
the core decision of the next iteration.

The failed-lane counts and the sign flips come from the lanes late in the
cycle, so they are registered as they arrive and added to the results one
cycle later. The flips of a layer's last write are then in the results in
the cycle of its decision, and the end decision takes the bin from ``F_t``
with the held count of the layer added.

The row parity and the settled bits are kept in two copies
(``mnc_dec_row``), because a parity bit cannot follow an or and would add a
tree to the path from the new sign. The copies are compared over the used
lanes in every cycle after a write, which includes the cycle in which the
failed lanes are added. The largest message of each half is registered at
the normalization, without its constant bits (see the value widths above),
with a parity bit over the stored bits, which is checked at every write of
an extension-parity column after the layer's first write.

At the core decision the half converged when its core failure and core
flip are clear and the extension results of the previous iteration were
clear, which never holds in the first iteration. At the end decision it
converged when all four bits are clear. A running half that converged at
the core decision stops there when early termination is enabled or its
iteration count equals ``max_iter``. At the end decision a running half
stops when it converged and early termination is enabled, or when its
iteration count equals ``max_iter``, and otherwise takes the next bin from
the failed-lane sum and counts on. A stopped half keeps its P and offsets
for the read-out, and its writes of the rest of the stream are masked. When
no half runs, ``sched_stop`` is raised, the edges already issued or
buffered are dropped (their layers have written nothing yet) and the
read-out starts in the next cycle.

Read-out
--------

The read-out issues the information columns in order through the read
pipeline with shift 0, so a written column is rotated by ``(0 - r_c) mod
Zc`` and an unwritten one comes from the channel buffer unrotated. Lane
``j`` of ``hd`` carries the sign of the shifter output, which is zero in
lanes at or above ``Zc`` of each half. Columns wait in a six-entry FIFO,
and a column issues only when its FIFO entry is reserved, so ``hd_ready``
low never stalls the pipeline. The done record follows the last column.

The FIFO (``u_readout.u_hd_fifo``, an instance of ``mnc_fifo``) compares its
count with the distance of its pointers in every cycle. On a mismatch it
raises its error output for one cycle and empties itself, and the columns
it held are lost. During the read-out the error counts as a failed check,
so the decode ends with ``StageRetry`` and kind ``FaultSelfCheck``, and job
control decodes the block again. Outside the read-out the FIFO holds no
column that is still needed, so the error is ignored and the decoder goes
on as before. When a read-out ends in a fault, the FIFO is emptied in the
same cycle as the read pipeline, so no column of the failed read-out
leaves the decoder after its done record.

Dual-block mode
---------------

With ``dual`` set the shifter runs in split mode, each half selects its
own source and rotation, and each half keeps its own offsets, written and
record valid bits, bin, iteration count and result. The stream carries
every layer active in either half, and the reads are classified on the
stream as a whole. A half therefore gets the values of its block decoded
with the pair's stream, which can differ from the same block decoded alone
where a read goes by residue. A forwarded read takes the forwarded value
in each half that the writer writes, rotated by the writer's shift, and
reads the other half with that half's own offset.

When one half stops, the other runs on with the same stream. The stopped
half's writes are masked, so its P, offsets and record stay as they were
at its last iteration, and its done fields are those of that iteration.

Memories and protection
-----------------------

Sizes are given for ``ZMax = 384``. RAMs with a write mask have one mask
bit per half.

================= ======= ================================ ================
memory            words   word                             protection
================= ======= ================================ ================
P RAM             68      2 × (192 × 9 + 24 parity)        parity per 8
                                                           lanes
record RAM        46      2 × (192 × 17 + 48 parity)       parity per 4
                          (``n1``, ``n2``, ``idx``)        lanes
sign RAM          316     2 × (192 + 12 parity)            parity per 16
                                                           lanes
Q FIFO RAM        32      384 × 11 + 48 parity             parity per 8
                          (``Q``, old sign, ``sgn(r)``)    lanes
residue RAM       32      2 × (192 × 9 + 24 parity)        parity per 8
                          (``D`` and the written sign)     lanes
offset tables     2 × 68  written bit and 9-bit offset     parity per entry
================= ======= ================================ ================

The parity groups are counted in lanes, so a group covers every bit of
its lanes at any width, and the number of check bits does not change with
the widths. The lane sums of both shifters are as wide as a lane, so the
sum check covers every bit of a lane. The decoder's memories carry parity
and no SECDED code.

The sign RAM is addressed by the edge's position in the iteration, and the
residue RAM by the Q FIFO address of the residue read. A parity error in a
memory read that is used (P for a half reading P, record and sign for a
half with a valid record, every Q FIFO entry, the residue of an edge read by
residue and the looked-up offset entry) ends the decode.

Upsets in flops
---------------

The flops whose upset can change the decoded word, the done record or the
progress of a decode are checked, except for the few listed at the end of
this section. Control state with few bits is kept in two
copies that are compared in every cycle, because a parity bit for each of
its many small registers would cost about as much. Wide datapath registers
carry parity per group of lanes, usually the check bits that the RAM they
came from or go to already computes, because a copy would double them. The
block state, which the done record is read from, is triplicated so that it
never has to be withdrawn.

Each copy of a controller is a kept instance, so that synthesis cannot
merge the pair, and copy 0 drives the outputs. The copies see the same
inputs, so they disagree only after an upset, in the first cycle in which
the upset reaches one of the compared outputs. Fields that have no meaning
in a cycle (the side data of an idle write, the landing cycle of a column
with no pending write, the address of an absent residue) are cleared before
the compare. An empty edge buffer presents a zero edge and a read pipeline
stage without an edge is zero, so that the compare and the stage parity see
defined values.

A disagreement or a failed register check sets a hold flag one cycle
later. The flag is cleared at block start. While it is set, the decode ends
with ``StageRetry`` and kind ``FaultSelfCheck`` as a memory parity error
does, and a done record that is already presented changes to the same
status, so the block is never reported good. Job control then decodes the
block again from its slot. A check that fails while no block is decoded is
forgotten at the next block start.

Block start brings the two copies of each controller back to one state, so
that the decode after a retry runs in step. Every register of a copy that a
compared output shows is cleared at block start, or by the flush that block
start raises, unless it is written before it is shown. A register left
different would make the copies disagree early in every later decode, before
the first write that could align it, and each retry would fail in the same
way until a reset. An upset in a copy therefore costs one retry of the block
in which it is seen.

=============== ================================= =================================
controller      cleared at block start            written before it is compared
=============== ================================= =================================
edge issue      issue gate, edge position,        gate cycle (written when the gate
                iteration start, slot,            is set and read only while it
                first-iteration flag, core layer  is), edge index (shown as zero
                count, Q FIFO address (flush),    until the first issue), the two
                edge buffer head and valid bits   edge buffer entries behind the
                (outside the run state)           head (shown only when valid)
write sequencer Q FIFO pointers and count, pop    Q FIFO side data (pushed before
                state and position, held layer,   it is popped), write stage,
                write valid, count and decision   count enables and layer flags
                strobes (all by the flush)        (loaded in every cycle)
iteration state layer count, fail counts and      scaled thresholds and their
                flags, running, iteration, bin,   products with ``Zc`` (loaded in
                convergence                       every cycle)
=============== ================================= =================================

The unit test ``dec@upsets`` flips one flop of each class in a decode, and
the top-level runs ``upset_dec_lockstep``, ``upset_dec_look``,
``upset_dec_registers`` and ``upset_dec_block`` draw upsets among them.
``upset_dec_resync`` draws upsets in both copies of the write sequencer's
pop position and of the issue gate cycle. It and ``upset_dec_lockstep``
require every upset to end correct, so that a copy left apart after a retry
fails the run. For the shifters, the row parity, the settled bits and the
largest message, ``dec@upsets`` also requires the class's own check to fire
within eight cycles of the flip. ``upset_dec_shifter`` flips one bit each in the read shifter's input
register and control rank, a row parity bit, a settled bit and the largest
message, in a cycle in which the decoder uses the register, and requires the
model's output with one retry more than the model's record.

``dec@upsets`` then flips every bit of the read-out FIFO's count and of
both its pointers (three, four and four bits) three times each: while the
decoder is idle, more than 100 cycles into a decode while the FIFO is
empty, and in the read-out while the FIFO holds at least one column. The
FIFO's error output must rise in the cycle of the flip and fall in the
next. A flip in the read-out must end the decode with ``StageRetry``. The
other two must leave the model's result for the decode in progress, or
for the decode issued after an idle flip. No error event may be reported
in any of them.

The top-level run ``upset_hd_fifo`` draws 10 upsets in the FIFO's count
and pointers at random cycles of random jobs. All 10 ended correct without
a retry, because every one of them met the FIFO empty. That run drew from
a generated flop list without the wrap bit of the pointers, so it drew the
three index bits of each pointer only. The present flop list
(``dv/tb/mnc_tb_upset_flops.svh``) holds the 4-bit pointers, wrap bit
included.

============================== ============================== ================ ============================
state                          protection                     effect           case in ``dec@upsets``
============================== ============================== ================ ============================
scoreboard (pending, based,    two copies (``g_sb``),         block retried    ``UpsetPending``
slot, position, shift, half    compared at every lookup and
enables, layer bases, earlier  landing, registered entry
write, registered entry)       compared with the columns in
                               every cycle
residue marks (mark, Q FIFO    in the scoreboard copies,      block retried    ``UpsetMark``
address, rotation) and residue compared at the landing write
write pipeline
edge buffer, issue rules, edge two copies (``mnc_dec_issue``) block retried    ``UpsetIssueAddr``
positions, layer slot, Q FIFO
address
write sequencer (Q FIFO        two copies (``mnc_dec_wseq``)  block retried    ``UpsetPopPointer``
pointers, side data, layer,
count and decision strobes)
iteration state (running,      two copies (``mnc_dec_iter``)  block retried    ``UpsetIterCount``
count, bin, failed lanes, core
and extension results,
thresholds)
read pipeline stages           one parity bit per stage,      block retried    ``UpsetStage``
                               checked in every cycle
record valid bits              one parity bit per layer over  block retried    ``UpsetRecordValid``
                               both halves, checked at the
                               record read and update
forward register               P RAM check bits, checked at a block retried    ``UpsetForward``
                               read from the register
held old record                record RAM check bits held     block retried    ``UpsetHeldRecord``
                               with it, checked at a write
                               whose residue is stored
normalized record (``n1``,     record RAM write check bits    block retried    ``UpsetNormRecord``
``n2``, ``idx``, product sign) and sign parity per 16 lanes,
                               checked at every write after
                               the first
check-node update registers    record RAM layout check bits   block retried    ``UpsetCheckNode``
(``min1``, ``min2``, ``idx``,  and sign parity per 16 lanes,
product sign)                  checked at every update after
                               the first
``Q`` registers (``Q``,        one parity bit per lane, and   block retried    ``UpsetQValue``,
``|Q|``, ``sgn(r)``, old       ``|Q|`` compared with the                       ``UpsetQMagnitude``,
message sign)                  magnitude of ``Q``, checked                     ``UpsetOldSign``,
                               at every stage ``I+4`` edge                     ``UpsetReadSign``
                               and read-out column
read shifter data              sum of the used lanes before   block retried    ``UpsetReadShift``
                               and after the rotation,
                               compared at stage ``I+4``
read shifter control rank      one check bit, checked in the  block retried    ``UpsetReadShiftControl``
                               shifter's second cycle
residue shifter                sum of the used lanes before   block retried    ``UpsetResidueShift``
                               and after the rotation
residue shifter control rank   one check bit, checked in the  block retried    ``UpsetResidueShiftControl``
                               shifter's second cycle
row parity and settled bits    two copies (``mnc_dec_row``),  block retried    ``UpsetRowParity``,
                               compared after every write                      ``UpsetSettled``
largest message of each half   one parity bit per half over   block retried    ``UpsetLargest``
                               its stored bits, checked at
                               extension-parity column writes
residue write enables          one parity bit, checked where  block retried    ``UpsetResidueHalves``
                               the residue is read
read-out column counter,       one parity bit on the counter  block retried    ``UpsetReadoutColumn``
output FIFO data               and on each entry, columns
                               checked in order and counted,
                               counter checked to be zero
                               while the stream runs
read-out FIFO count and        count compared with the        block retried in ``FIFO``, every bit,
pointers                       pointers' distance in every    the read-out,    three phases
                               cycle (``mnc_fifo``)           otherwise masked
block state, command, cycle    triplicated (``u_control``)    masked, one      ``UpsetBlockState``
counter, alpha, done record                                   ``FaultTmr``
                                                              event
============================== ============================== ================ ============================

The sum check of the residue shifter relies on a rotation within the first
``Zc`` lanes of each half keeping the exclusive-or of those lanes, so it
finds every single upset in a used lane of the shifter's data registers and
every upset of a lane mask that changes a stored value. It is made in the
cycles in which the residue RAM is written, so an upset of the shifter's
own valid bits is found too. The sum before the shifter is registered per
group of four lanes, because the shifter's input is computed late in its
cycle. Lanes at or above ``Zc`` are cleared at the
output and never reach a stored value. An upset of a registered shift
amount or lane mask is found by the control rank's check bit, so the sum
check does not depend on it.

Faults and abort
----------------

A fault stops the stream, drops everything in flight, including the
columns in the read-out FIFO, skips the rest of the read-out and sends a
done record with status ``StageRetry``. Job control then
decodes the block again from its slot.

============================================ ==================
cause                                        kind
============================================ ==================
parity error in a decoder memory             ``FaultParity``
failed check of a decoder flop               ``FaultSelfCheck``
edge with ``err`` set                        ``FaultSchedErr``
``ch_rd_err`` on a channel read in use       ``FaultEccUncorr``
============================================ ==================

When several causes meet in one cycle, the kind is the first of the table
that applies.

``abort_job[j]`` for the job of the current command stops the stream and
returns the decoder to idle without a done record, dropping any read-out
column not yet taken. An abort that arrives before the ``sched_cmd``
handshake is held until that handshake, because the command is never
withdrawn.

Cover points
------------

Each read class is a cover point per base graph and mode, so that the
coverage report gives the number of reads of every class for BG1 and BG2,
in single-block and in dual-block mode. The base graph and the dual bit are
those of the running block (``cmd_q``). A read counts in the cycle in
which its edge issues, and a stall counts once for every cycle in which the
read of the head edge is classified as a stall. The points are
written out one by one in ``mnc_dec_ctl``, because the coverage tool
merges the points of a generate loop into one.

======================== ==================================================
cover point              counts
======================== ==================================================
``c_fresh_MODE``         reads issued fresh
``c_forward_held_MODE``  reads issued with the value of the forward
                         register (``W = t + 1``)
``c_forward_now_MODE``   reads issued with the value of the write stage
                         (``W = t + 2``)
``c_residue_MODE``       reads issued by residue
``c_stall_MODE``         cycles in which the read of the head edge is a
                         stall
``c_fresh_landed``       fresh reads of a column whose newest write is
                         still pending and lands in the read's cycle or
                         before it
``c_residue_limit``      cycles in which a layer's last edge, whose read
                         is not a stall, is held by the write-order,
                         iteration or residue rule
``c_forward_one_half``   forwarded reads in dual-block mode that take the
                         forwarded value in one half only
``c_sched_cmd_held``     cycles in which ``sched_cmd`` waits for the
                         schedule unit (``mnc_dec_block``)
======================== ==================================================

``MODE`` is ``bg1``, ``bg2``, ``bg1_dual`` or ``bg2_dual``.

Of the handshakes that the decoder drives, only ``sched_cmd`` can be held
off, mostly while the schedule unit reloads its image. The others have no cover
point. Job control takes every done record in the cycle it is presented,
because its ``done`` ready is tied high. The CRC unit's ``hd_ready`` is low
only in reset and in the first cycle after it, when the read-out FIFO is
empty. The channel-buffer read and the shifters have no ready.

The CI share of coverage (``make coverage-ci``) misses three of the stall
points, which are waived in ``dv/coverage_waivers.txt``. ``c_stall_bg2``
and ``c_stall_bg1_dual`` are reached by the decoder's unit tests only.
``c_stall_bg1`` is reached by no test. With the BG1 image, no single-block
read stalled in the tests run for it: the CI share, ``dec@1``, ``dec@2``,
``dec@paths``, ``dec_paths``, ``dual``, ``dual_fail``, ``dual_random``,
``cases``, ``fillers``, ``fillers_qm``, ``repetition``, ``ncb_rv3``,
``harq_order``, ``harq_random``, ``harq_after_fail`` and
``first_block_random``. Whether another set of active layers can stall a
BG1 read has not been worked out.
