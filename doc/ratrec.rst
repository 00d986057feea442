Rate recovery unit
==================

``mnc_ratrec`` turns the LLR stream of one code block into the channel
buffer that the decoder reads. It takes one load command at a time, clears
its half or whole slot, preloads the block's stored HARQ region when
combining is requested, requests the block's ``E`` LLR bytes from the DMA,
and adds every value into its circular-buffer position in transmission
order. The values are those of the rate recovery chapter, bit for bit. The
unit also owns the two channel-buffer slots, serves the decoder's read
port, and writes a combined slot back to memory as the block's HARQ region.

Ports
-----

The port list is fixed by the ``u_ratrec`` instance in ``mnc_top``.

======================== ====== ================================================
port                     dir    meaning
======================== ====== ================================================
``load_cmd_*``           in     block command (``mnc_blk_cmd_t``)
``load_done_*``          out    slot loaded (``mnc_load_done_t``)
``llr_req_*``            out    LLR read request, one per block
``llr_data_*``           in     LLR read data, 16 bytes a beat
``harq_req_*``           out    HARQ region read request, one per combining
                                block
``harq_data_*``          in     HARQ region read data
``ch_rd_en_i``,          in     decoder read of one column of one slot
``ch_rd_slot_i``,
``ch_rd_col_i``
``ch_rd_data_o``         out    the column, ``ZMax`` lanes of int8,
                                ``ChReadLatency`` cycles after the request
``ch_rd_err_o``          out    the column had an uncorrectable word
``ch_active_o``          out    column activity per slot, half and column
``abort_job_i[j]``       in     drop the work of job ``j`` (level)
``idle_job_o[j]``        out    the unit holds nothing of job ``j``
``err_o``                out    corrected and uncorrectable buffer words
``wb_cmd_*``             in     write-back command (``mnc_blk_cmd_t``)
``wb_done_*``            out    region written (``mnc_load_done_t``)
``wb_req_*``             out    HARQ write request, one per block
``wb_data_*``            out    HARQ write data, 16 bytes a beat
``wb_resp_*``            in     HARQ write response
======================== ====== ================================================

Load sequence
-------------

A command is taken only in the idle state and never during reset or in the
first cycle after it. On acceptance the unit registers the block
parameters, raises the LLR request (address ``llr_addr``, length ``E``),
or with ``harq_combine`` the HARQ request (address ``harq_addr``, length
``Ncb``) first, and starts three things in parallel:

* the slot clear, one word address a cycle over the ``C_bg - 2`` columns of
  the base graph (66 or 50 cycles), which also writes +127 into every
  filler position,
* the stream setup: ``E / Qm`` and then ``(E / Qm) mod (Ncb - F)`` by a
  long divider of 24 steps each, then the start position of each of the
  ``Qm`` deinterleaver streams, one stream a cycle,
* the conversion of each stream's start position into column and lane by a
  7-step divider per stream.

With ``harq_combine`` the stored region is loaded next (see below). Data
beats are taken once the setup is done, and chunks are written once the
clear is done. After the last value has been written the unit sends
``load_done`` with status OK. The DMA stream needs no particular start
byte, because the DMA delivers stream byte ``i`` in lane ``i mod 16`` of
beat ``i / 16``. Bytes of the last beat beyond ``E`` are ignored.

Streams and positions
---------------------

Input value ``p`` belongs to stream ``s = p mod Qm``, and the values of one
stream arrive in increasing index ``m = p div Qm``. Stream ``s`` covers
rate-matching indices ``s E/Qm`` onwards, which are consecutive positions
of the circular buffer after the fillers are removed. Each stream therefore
walks the buffer in a straight line. The unit keeps, for each of the eight
streams, a position in the filler-free numbering ``v`` (``0 <= v < Ncb -
F``) together with its column, lane, bank and offset in the bank, and
advances it by the number of values taken, with no division. Stream 0
starts at the ``v`` of ``k0``: ``k0`` below the fillers, ``k0 - F`` above
them and ``K' - 2 Zc`` when ``k0`` is a filler position, or 0 when the
fillers reach ``Ncb``.

A run is the stretch of positions up to the next break. Breaks are the end
of a 32-lane bank, the end of the column (lane ``Zc``), the end of a half
in full-width mode, the first filler (``v = K' - 2 Zc``, where the
position jumps to column ``K_b``) and the end of the buffer (``v = Ncb -
F``, where it wraps to ``v = 0``). The wrap takes precedence when the
fillers end the buffer. ``v = 0`` is column 2, lane 0, except with ``K' =
2 Zc``, where the fillers start at position 0 and ``v = 0`` is column
``K_b``, lane 0.

Deinterleaving and chunks
-------------------------

The three data streams from and to the DMA (LLR, HARQ region and write-back
data) pass a two-entry register slice at the unit boundary, so neither
``valid`` nor ``ready`` crosses between the units without a register. The
slice and the split register behind it take three beats before the
engines start.

A beat is split into its streams: stream ``s`` takes the lanes
``(s - phase) mod Qm + t Qm``, where ``phase`` is the stream of lane 0 and
advances by 16 mod ``Qm`` a beat. The phase is therefore 0 except at
``Qm = 6``, and the lane of every slot is a constant of one of seven
combinations of ``Qm`` and phase, which the split decodes instead of
computing an index. Stream ``s`` has room for 16, 8, 4, 4, 3, 3, 2 and 2
values a beat for ``s`` = 0 to 7, the most any ``Qm`` gives it.

Each stream engine has a run generator and a placement stage. The run
generator keeps the distance from the current position to each break
(bank, column, half, first filler and end of the buffer) and produces one
run a cycle into a queue of four runs, so a run is the least of five
registered distances, each clipped at 33. The placement stage holds the
values of the current beat and a queue of two more beats, and places the
values into a chunk register of 32 lanes (one bank word) and a lane mask.
In one cycle it can finish its current chunk, fill and finish a second one,
and start a third. A finished chunk moves into the engine's queue of
pending chunks, three for streams 0 and 1 and two for the others. When the
values need more than that, or the queue has no room, the engine keeps the
rest. The unit takes a beat when every active engine has room in its beat
queue.

Write order
-----------

Repetition (``E > Ncb - F``) makes the result depend on the order of the
additions. The saturation rule asks for
increasing ``p``. All streams advance at the same rate, so within a bank
word the stream that is further ahead reached every shared position first,
and it also leaves the word first. Each pending chunk therefore carries the
key ``(m_exit, s)``, where ``m_exit`` is the stream index of the first
value after the chunk, and chunks are written in increasing key order. A
chunk that a stream leaves unfinished at the end of the block takes the key
it would have had if the stream had run on to its break.

The arbiter takes the pending chunk with the lowest key, but only when
that key is below every stream's lower bound for chunks still to come,
``(m + 1, s)`` for a stream that has taken ``m`` values, also while the
stream holds its unfinished last chunk. A chunk can therefore never be
overtaken by an older one that is still being filled. The keys are
compared in pairs in one cycle, and the chosen chunk waits in a queue of
two before the read-modify-write, so the bank ports see no arbitration. A
chosen chunk leaves its engine's queue in the following cycle.
No test case was found in which this bound holds a chunk back and changes
a value, so it is kept as a guard rather than shown to be needed.

HARQ preload
------------

Byte ``k`` of the stored region is position ``k``. The preload runs the
region through stream engine 0 as a stream of ``Ncb - F`` values that
starts at ``v = 0`` with ``Qm = 1``, so it shares the placement, the
chunk queue and the write pipeline with the LLRs. The filler bytes of each
beat are cut out before the engine, because the clear has already written
+127 at every filler position. Stored values are not saturated at ingress,
and each one is added to the cleared slot, so a position holds
``sat(stored, 127)``. The LLR stream starts after every preload chunk has
been written, so the additions follow in transmission order. The LLR
request is raised once the last beat of the region has been taken. The DMA
frees a reassembly slot only when its client takes the data, so an LLR
stream requested earlier would hold slots through the whole preload, and
a region of more than a few bursts would find none left.

A stored value of -128, which the codec never writes, is loaded as -127.
A stored filler byte is ignored, so fillers read +127 whatever the region
holds.

Read-modify-write
-----------------

A chunk is written in three stages: the grant reads its bank word, the next
cycle corrects the word (SECDED) and registers it, and the third cycle adds
each masked lane as ``sat(buf + y, 127)``, encodes the sum and writes it. A
grant
for the word that is being written in the same cycle does not read the
bank, because the RAM model forbids a read and a write of one address in a
cycle. It takes the written value from a register instead. A grant right
behind a write to the same word takes the newer value from the write stage.
The pipeline thus sustains one chunk a cycle with any address sequence.

Throughput
----------

The unit takes one beat (16 LLRs) a cycle while streaming for every ``Qm``
at ``Zc >= 16``, apart from a stall of a few cycles at the start of a
block. Below ``Zc = 16`` a beat spans more runs than an engine
finishes in a cycle, and the rate falls to about ``Zc`` LLRs a cycle.
Setup and drain add about 75 cycles to every block, and the DMA latency is
not hidden, because the next block's command is taken only after
``load_done``. A combining load first spends ``Ncb / 16`` cycles on the
preload and then waits one DMA latency for the first LLR beat.

The ``rate`` step of the unit testbench (``make test ONLY=ratrec``)
measured, with no gaps and no backpressure on the stream, the cycles from
the fourth to the last beat (the first three wait in the boundary slice and
the split register until the engines start) and the cycles from command to
``load_done``:

====== ==== ======= ====== ======= ==================
``Zc`` Qm   E       beats  cycles  command to done
====== ==== ======= ====== ======= ==================
384    8    8000    497    497     580
384    6    6000    372    372     452
384    1    5000    310    310     382
192    6    3996    247    247     328
128    4    3200    197    197     272
64     2    1200    72     72      144
52     4    3000    185    185     262
36     1    3000    185    187     257
24     2    2000    122    122     195
20     8    800     47     47      130
16     6    1800    110    110     195
16     8    1920    117    117     200
16     2    1920    117    117     191
16     4    640     37     37      114
16     4    400     22     22      100
8      2    576     33     63      145
4      2    774     46     171     262
2      4    604     35     255     375
2      2    120     5      19      131
2      1    70      2      2       102
====== ==== ======= ====== ======= ==================

At ``Zc = 36`` with ``Qm = 1`` the unit misses 16 LLRs a cycle by 1.1 %.
Every beat there completes about 0.9 chunks of stream 0, alternately of 32
and 4 lanes, and the pending queue fills while the slot clear runs at the
start of the block. The other rows at ``Zc >= 16`` take one beat a cycle.

Timing
------

A synthesis of the unit alone at the slow corner
(``make synth SYNTH_TOP=mnc_ratrec SYNTH_KEEP=``, commit 014b9d7) gives
334,267 cells and meets 15.625 ns with 1.12 ns of slack at worst, with
ideal clocks and before repair. The decoder read outputs leave the word
register through the correction and meet the 6 ns output delay that the
constraints give every port. The worst paths are these.

========================================================== =============
path                                                       worst slack
========================================================== =============
RAM read to the read-modify-write base parity              +1.12 ns
RAM read through the write-back correction to its word     +1.82 ns
register
engine count on hand (``used_q``) to the pending values    +2.12 ns
run queue to the engine's value register                   +2.12 ns
engine count on hand to the run queue                      +2.30 ns
decoder read word register to ``ch_rd_data_o`` (port       +2.77 ns
budget 6 ns)
========================================================== =============

Two runs of the same RTL give the same slacks, but between runs whose RTL
differed elsewhere in the unit, paths whose logic was the same moved by up
to 1.5 ns, so a margin of a few tenths of a nanosecond does not hold for
every change of the unit.

The decoder's read words are registered before their correction
(``dec_word_q``).
The split source and the engines' value count follow the load state one
cycle late in ``u_mode``, so the state decode reaches neither the split
register nor the chunk arbiter. The slot clear holds its filler bounds
relative to the column being cleared (``u_clear``). Synthesis builds the
adders and comparisons of these paths as ripple adders, so the long paths
keep few adders in series and use trees where many terms meet:

* Each stream engine counts the values on hand from the start of its head
  run (``used_q + cnt_q``) and compares them with run ends that come from
  registers. The stop of the cycle and the shift of the remaining values
  are chosen by a one-hot select among sums at most two adders deep, the
  lane enables do not wait for that choice, and the remaining values pass
  a logarithmic shifter.
* The carry into the upper 16 bits of an engine's keys and frontier is
  selected instead of rippled. The frontier's valid bit leaves the engine
  apart from its key, and the arbiter compares keys by a tree over their
  bits.
* The write-back registers every bank word as it arrives from the RAM
  read and its correction, with no logic in front of the register, and
  forms the queue's parity in the next cycle. The funnel works only from
  registers. It takes bytes from the current-piece register, never from the
  queue's output, and keeps the beat position where the current piece ends
  and where the beat ends (16, or the bytes left in the region on the last
  beat). The bytes of the cycle and the end of the beat are then plain
  comparisons of these positions with the registered fill, and a piece
  that spills into the next beat is shifted by ``16 - f`` bytes. The walk
  forms its three comparisons and both remainders of the region from
  registers side by side, and the decoder's grant only selects its next
  state.
* The error counts add the decoder read's bank flags by a tree, and each
  job's total is the sum of its owed count, that tree and the few single
  events of the cycle.

Channel buffer
--------------

Each slot is a separate set of RAM instances, so loading one slot never
touches the ports of the other. A slot has ``2 ceil(ZMax/64)`` banks (12 at
``ZMax = 384``), each ``mnc_ram_1r1w`` of 66 words of 266 bits: 32 lanes of
8 bits and a 10-bit SECDED check (``mnc_secded_enc``). Word address ``c -
2`` holds column ``c``. Banks 0 to ``ceil(ZMax/64) - 1`` hold the lower
half of the lanes (``j < ZMax/2``) and the others the upper half, each
half padded to whole banks when ``ZMax/2`` is not a multiple of 32. In
full-width mode lane ``j`` of the block is lane ``j`` of the vector, and in
dual mode lane ``j`` of the upper block is lane ``ZMax/2 + j``. A load
clears and writes only the banks of its half, or all banks when it is not
dual. Lanes at or above ``Zc`` stay zero. Corrected words are not written
back, so two upsets in one word while a block is held give an
uncorrectable read.

Decoder read port
-----------------

The decoder's request (``ch_rd_en_i``, ``ch_rd_slot_i``, ``ch_rd_col_i``)
addresses every bank of its slot in the cycle it is made, with no register
before the RAMs. The RAMs read the column at the next edge, and at the edge
after that the slot's bank words are registered with their check bits
(``u_buf.dec_word_q``, one word per bank, chosen by the request's
registered slot). One SECDED decoder per bank follows that register and
drives ``ch_rd_data_o``, so the answer arrives exactly ``ChReadLatency``
(2) cycles after the request with all ``ZMax`` lanes corrected and only the
correction between the register and the port. ``ch_rd_err_o`` is high with
the data when any bank word was uncorrectable. The data is defined only in
the cycle of the answer.

The valid and slot of the request follow it through both stages in a
triplicated register (``u_buf.u_ch_req``). A bit flip in the word register
is corrected by the word's SECDED code in the same way as a flip in the
RAM.

The decoder has absolute priority: a chunk write or a write-back read that
needs a bank of the same slot in the cycle of the request waits. The
decoder must not read the slot being loaded, which an assertion checks.

Every bank has its own read address. In a cycle without a decoder read of
the slot, a bank serves a write-back read first and a chunk write second.
The two need the same bank only when they work on the same half of one
slot, which job control never asks for. Each bank chooses between the
write-back read, the chunk write and the decoder's column without the
decoder's enable (``ch_rd_en_i``). The column address (``ch_rd_col_i -
2``) and the slot arrive earlier than the enable, which therefore only
drives the last gate of each bank's read enable and address. The request
arrives late in its cycle, so the outputs that depend on it within the
cycle are late as well: the bank read enables and addresses,
``wb_rd_ready_o`` and ``rmw_ready_o``. The logic behind the two readies
must stay shallow.

The channel RAMs set the wrapper's ``MacroReadAll`` parameter, so a bank's
read enable goes to its macros with no address test. A read of column 66 or
67 (words 64 and 65, held in the wrapper's flop bank) therefore also reads
the macros at word 0 or 1, and that macro word is discarded. The macros
have no collision handling, so a chunk write's read of word 64 or 65 waits
while the write stage writes word 0 or 1 of the same bank. The decoder and
the write-back never read a bank that is being written.

HARQ write-back
---------------

A write-back command stores the block held in ``slot`` (in the lower or
upper lanes by ``half`` when ``dual`` is set) as its HARQ region. Byte
``k`` of the region (``k < Ncb``) is circular-buffer position ``k``, which
is column ``k / Zc + 2``, lane ``k mod Zc`` of the block, fillers included
as +127. The unit uses the fields ``job``, ``cb``, ``slot``, ``half``,
``dual``, ``zc``, ``ncb`` and ``harq_addr`` of the command, and
``harq_addr`` must be a multiple of 16.

When the command is taken the unit raises one write request (address
``harq_addr``, length ``Ncb``). The data beats follow once the request has
been accepted, 16 bytes a beat in byte order, and the last beat carries the
remaining bytes with zeros above them. ``wb_done`` (status OK) is sent
after the request's write response.

The slot is read column by column from column 2, and within a column one
bank word at a time over the banks of the block's half, or of both halves
in full-width mode. A read gives up to 32 bytes, fewer at lane ``Zc`` and
at byte ``Ncb``. The walk counts down the lanes left in the column and the
bytes left in the region, so no division is needed. Each bank word is
corrected by the write-back's own SECDED decoder in the cycle after the
read, registered as it arrives, and placed in a queue of four pieces in
the next cycle. A read is issued only when its piece will find room,
counting the two reads still in flight. The oldest piece moves from the
queue into the current-piece register (``cur_q``) when that register is
empty or is emptied in the same cycle. A byte funnel moves, each cycle,
up to ``16 - f`` bytes of the current piece into the beat being
assembled, where ``f`` is the number of bytes already in it, and sends the
beat when it is full or holds the last byte of the region.

One block is read at a time. The next command is taken once the last beat
of the current block has been sent, while up to two blocks wait for their
write responses, which the DMA returns in request order.

The write-back can run while its block decodes, while the other slot loads
and, in dual mode, while the other half of its own slot loads. Job control
must not load a half of a slot that a write-back still reads, and must not
send the write-back of a half before that half's ``load_done``. An assertion
checks the first rule.

The testbench measured, with no decoder reads and no backpressure, the
cycles from the first to the last data beat:

====== ======= ====== =======
``Zc`` Ncb     beats  cycles
====== ======= ====== =======
384    25344   1584   1584
104    5200    325    425
52     2600    163    237
16     300     19     19
2      132     9      59
====== ======= ====== =======

At ``Zc = 384`` every piece is 32 bytes and the unit sends one beat a
cycle. At ``Zc = 52`` and ``104`` the column ends inside a bank word, and
every piece that ends inside a beat costs one more cycle. At ``Zc = 2`` a
column gives 2 bytes a cycle. The DMA's write engine carries about 0.55
beats a cycle, so it sets the rate of a long write-back, not the unit.

Column activity
---------------

A flag per slot, column and bank records whether the last write to that
word left any lane nonzero. ``ch_active_o[slot][half][c]`` is the OR of the
flags of the half's banks, or of all banks for a slot loaded in full-width
mode, in which case both halves show the same bits. Columns 0 and 1 read
as inactive. The bits are valid from ``load_done`` until the slot is loaded
again.

Errors, abort and reset
-----------------------

============================ ==================================================
event                        result
============================ ==================================================
LLR or HARQ beat with        the engines are cleared, the pipeline drains, and
``err``                      ``load_done`` has status FATAL, kind SLVERR
uncorrectable word read by   ``err_o`` event, ``load_done`` status RETRY, kind
a chunk write                ECC_UNCORR
upset found in a load        the engines are cleared, the stream is drained,
                             ``load_done`` status RETRY, kind ECC_UNCORR
upset found in a write-back  the region is sent, ``wb_done`` status RETRY, kind
                             ``FaultParity``, unless the response has ``err``
                             or a word read was uncorrectable
corrected word (either port) ``err_o`` event, data corrected
uncorrectable decoder read   ``ch_rd_err_o`` and an ``err_o`` event
``abort_job_i`` for the      engines cleared, the remaining beats of the stream
loading job                  taken and dropped, no ``load_done``
``abort_job_i`` with         ``load_done`` withdrawn
``load_done`` waiting
command for an aborted job   taken and dropped
write response with ``err``  ``wb_done`` status FATAL, kind SLVERR
uncorrectable word read by   ``err_o`` event, the word's bytes are sent as
the write-back               zeros, ``wb_done`` status FATAL, kind ECC_UNCORR
                             unless the response has ``err``
``abort_job_i`` for the      reads stop, every remaining beat of the request is
writing job                  sent (zero data), also for a request not yet
                             accepted, the response is taken, no ``wb_done``
``abort_job_i`` with         ``wb_done`` withdrawn
``wb_done`` waiting
write-back command for an    taken and dropped
aborted job
============================ ==================================================

Every corrected and every uncorrectable word that the unit reads is
counted once on ``err_o`` for the job of the read: each bank word of a
decoder read, each chunk-write read and each write-back read. A masked
upset of a triplicated register counts as one corrected error of the
loading job. The decoder's flags are registered per bank and counted in
the next cycle, which keeps the count off the RAM read path.

The event sent in a cycle takes its job from the decoder's read, else from
a chunk-write event, else from a write-back event, else from a masked
upset. A chunk-write or write-back event that cannot go out waits in one
register per source, and an event that finds its register still full is
counted in the cycle it arrives. The event carries up to four errors of
each kind of its job (``corrected`` and ``more_corrected``,
``uncorrectable`` and ``more_uncorrectable``). The errors of a cycle that
do not fit, or that belong to the other job, are kept in an owed count per
job and kind (``u_owed``, triplicated, 5 bits, saturating at 31). They go
out with the next events of their job, or in an event of their own when no
other event is sent. Its kind is ``FaultEccUncorr`` when it carries an
uncorrectable error, ``FaultTmr`` when a masked upset alone chose it, and
``FaultNone`` otherwise.

``idle_job_o[j]`` is high when neither the load nor the write-back holds a
block of job ``j``, and no write response or ``wb_done`` of job ``j`` is
outstanding.

Reset clears every control register and the activity flags, not the slot
contents. Neither command port is ready during reset and in the first cycle
after it.

Upset protection
----------------

No single upset in the unit may change a loaded slot or a stored HARQ
region without a flag. Every state element belongs to one of the classes
below. A load that detects an upset flushes its engines, takes and drops
the rest of its stream, and ends with ``load_done`` status RETRY, kind
ECC_UNCORR, before the decoder reads the slot. A write-back that detects
one sends the rest of its region and ends with ``wb_done`` status RETRY,
kind ``FaultParity``, so job control writes the region again from the
held slot.

=================================== ============================== ==========================
state                               protection                     result of one upset
=================================== ============================== ==========================
load control (``u_load.u_ctl``):    triplicated, voted every cycle none, outvoted
state, block parameters, beat       (``mnc_tmr_reg``)
counters, filler cuts
dividers (``u_load.u_div_e``,       triplicated                    none, outvoted
``u_load.u_div_l``)
boundary slices (``u_llr_skid``,    data parity per byte; ``last`` load RETRY, or write-back
``u_harq_skid``, ``u_wb_skid``)     and ``err`` held three times;  RETRY with the word sent as
                                    valid flags triplicated        zeros; flags and valid
                                                                   outvoted
run generator control               triplicated                    none, outvoted
(``u_run.u_ctl``)
run position (``u_run.pos_q``)      duplicated and compared        load RETRY
run queue (``u_run.queue_q``)       parity per entry               load RETRY
engine counters and chunk headers   duplicated and compared        load RETRY
(``u_stream`` control, keys,        (``u_shadow``)
columns, banks and masks of
``pend_q``)
values in beat queues, chunk        parity per value, from the     load RETRY, found at the
registers, pending and chosen       split to the bank write        bank write
chunks
queue pointers (beats, chosen       triplicated                    none, outvoted
chunks, write-back pieces)
value counts in the beat queues     held three times and voted     none, outvoted
chosen chunk address, bank and      parity from the engine to the  load RETRY
mask, read-modify-write stages      bank write
write-back read word (``word_q``)   registered twice and compared  write-back RETRY
                                    a cycle later
                                    (``u_word_copy``)
write-back pieces                   parity per byte, byte count    write-back RETRY; count
                                    held three times               outvoted
write-back walk, funnel counters    triplicated                    none, outvoted
and pending responses
(``u_wb.u_ctl``, ``u_wb.u_resp``)
split register (``split_q``)        values as above, counts held   load RETRY; counts and
                                    three times, valid flag        valid outvoted
                                    triplicated
split (ingress saturation and       built twice (``u_split``,      load RETRY
gather) and its checking copy       ``u_split_check``), the copy
(``split_copy_q``)                  registered beside ``split_q``
                                    and compared a cycle later
channel-buffer words                SECDED                         corrected, or as in the
                                                                   error table
corrected bank word and forwarded   parity per lane from the bank  load RETRY
sum (``w_base_q``, ``last_gran_q``) decoder or the adder to the
                                    write stage
read-modify-write valid flags and   triplicated (``u_stage``)      none, outvoted
forwarding select
decoder read request and its stage  triplicated (``u_ch_req``)     none, outvoted
flags
decoder read words (``dec_word_q``) SECDED of each word            corrected, or as in the
                                                                   error table
saturating adder                    built twice and compared       load RETRY
slot clear counter and filler       triplicated (``u_clear``)      none, outvoted
bounds
split source and engine value       triplicated (``u_mode``)       none, outvoted
count
column activity flags               triplicated                    none, outvoted
(``u_activity``)
held error events (``u_held_err``)  triplicated                    none, outvoted
owed error counts (``u_owed``)      triplicated                    none, outvoted
write-back funnel bytes (``cur_q``, parity per byte from the       write-back RETRY
``acc_q``, ``out_data_q``)          piece queue, checked as the
                                    beat leaves
=================================== ============================== ==========================

Every masked upset of a triplicated register of ``mnc_ratrec_buf`` counts
as a corrected event (see above).

The engines report a detected upset one cycle after it happens, and the
block is flushed then, so a value that passed the upset in that cycle is
never kept.

The unit testbench flips, each in one load or write-back of its own: the
corrected bank word and the second adder's sum at the write stage, and the
forwarded sum in the cycle a chunk of case 23 reads it (load RETRY), one
copy of the stage flags, the clear counter and the activity flags (load
OK, slot and activity unchanged), a byte of ``out_data_q``, ``cur_q`` and
``acc_q`` and a bit of ``word_q`` (write-back RETRY, then written again
correctly). It also
makes chunk-write events meet a full register and checks the count, and
reads one column whose words in six banks (four in the 96-lane build) are
all corrected, then three of them uncorrectable, and checks both counts. In
two more loads it flips a split value together with its parity as the
split register takes it, and one bit of ``split_copy_q`` while it waits
for the engines (load RETRY each). The top-level upset tests draw upsets
over every class, and ``upset_split`` repeats the two split upsets in
jobs, which must end OK with one retry and the model's output.

The error event register (``err_o``, ``u_buf.u_err_reg``) is held twice.
An event whose copies differ leaves as one uncorrectable event of kind
``FaultParity``, which job control logs. The chunk-write and write-back
events are registered the same way (``u_load_err_reg``, ``u_wb_err_reg``)
before they join the others, so they leave one cycle later than a
decoder-read event. Formed in one cycle from the RAM read, they missed the
clock by 0.25 ns in synthesis of the unit.

The values get their parity inside the split, after the ingress
saturation, so the parity cannot show a wrong value formed there. The
split is therefore built twice, each copy with its own source select,
and the checking copy (``u_split_check``) keeps its hierarchy in synthesis
so that the copies are not merged. The checking copy's values and counts are registered beside
``split_q`` in ``split_copy_q`` on the same load. While ``split_valid`` is
high the two registers are compared, the counts after their vote, and a
difference is registered (``split_mismatch_q``) and joins the other upset
sources of the load in the next cycle. The load then ends with RETRY. A
beat is never left unchecked, because the load cannot finish while
``split_valid`` is high and the flag takes priority over the end of the
load in the cycle after. A flip in the checking copy also costs a retry.

Cover points
------------

The cover points of the unit count the cycles in which a consumer holds
off a handshake that the unit drives, in each state where that can happen.

=============================== ===========================================
cover point                     counts cycles in which
=============================== ===========================================
``c_slot_write_held_preload``   a chunk write of the HARQ preload waits for
                                the clear of the slot
``c_slot_write_held_load``      a chunk write of the LLR load waits for the
                                clear of the slot
``c_wb_data_held``              the DMA holds off a write-back beat
``c_data_held``                 a write-back beat waits for room in
                                ``u_wb_skid`` (``mnc_ratrec_wb``)
``c_data_held_aborted``         the same, for the zero beats of an aborted
                                block
``c_rd_held``                   a write-back read waits for a decoder read
                                of the same slot (``mnc_ratrec_wb``)
=============================== ===========================================

The other handshakes that the unit drives are never held off, so they have
no cover point:

* ``load_done`` and ``wb_done``, because job control takes every done
  record in the cycle it is presented.
* The LLR, HARQ and write-back requests. The unit sends one LLR and one
  HARQ request per block and has at most three write-back requests
  outstanding (one block being read and two waiting for their responses),
  and the DMA queues two read requests and four write requests per
  client.
* The decoder's channel reads, because the port has no ready and the
  decoder has absolute priority.
* A chunk write is held off by a decoder read or a write-back read of the
  same bank only when the decoder reads the slot being loaded or a load
  meets a write-back of the same half. Both are excluded by assertions, so
  only the clear holds a chunk write off.

Verification
------------

The testbench (``dv/unit/ratrec``) drives the unit alone. It models the DMA
client streams with random gaps and random request and done backpressure,
reads every column of each loaded slot through the decoder port while the
next block loads into the other slot, and checks the data, ``ch_rd_err_o``
and the column activity. It also serves the HARQ region stream for
combining loads, runs an LLR stream that ends with ``err``, an abort in
mid-stream, a single and a double bit error injected into a slot word, a
reset in the middle of a load followed by a command in the first cycle
after it, and the rate table above.

Every block of the first pass is also written back after its check, while
the next group loads into the other slot and the decoder port reads random
columns of the same slot in 70 % of the cycles. The write client model
takes requests and beats with random backpressure, answers after 2 to 60
cycles, and checks alignment, the beat count and ``last``. Each region is
compared byte for byte with the expected buffer, and no byte past ``Ncb``
may be written. This covers ``Zc`` from 2 to 384, limited ``Ncb``, HARQ
combined blocks and both halves in dual mode. Directed steps then run a
write response with ``err``, a write-back that reads the double bit error,
an abort after 40 beats (every beat of the request sent, no ``wb_done``,
then the same block written back correctly), a write-back of the lower
half while the upper half of the same slot loads, and the write-back rate
table above.

The vectors in ``dv/tests/cases/ratrec`` are written by
``dv/unit/ratrec/gen_vectors.py`` with NumPy and py3gpp. They cover every
``Qm`` and rv, fillers, a limited ``Ncb`` with rv 3 wrapping, ``k0`` inside
the fillers, fillers that end a limited buffer with ``k0`` on or after the
first of them, ``K' = 2 Zc`` with a wrap and with HARQ combining,
repetition with values near saturation, streams that walk the buffer in
step or a few positions apart (so chunks of one word follow each other into
the write pipeline), HARQ combining onto stored regions
(with repetition near saturation and in dual mode), ``Zc`` from 2 to 384,
both base graphs and both halves in dual mode. The expected buffers
come from the chapter's rule computed in Python. py3gpp's LDPC rate
recovery checks the same cases independently, with these differences:

* py3gpp does not saturate. The comparison uses unsaturated sums of the
  values after the ingress saturation to 31, and the script reports how
  many positions the order of saturation changes (10 to 56 in the
  near-saturation cases).
* py3gpp has no HARQ combining. For combining cases the stored region is
  added to its result.
* py3gpp returns ``N`` values in circular-buffer order (index ``k`` is
  codeword bit ``k + 2 Zc``) and marks fillers as infinity, which is mapped
  to +127.
* py3gpp's public function takes ``Ncb = N`` and derives ``Zc`` and ``F``
  from the transport block. One case goes through it, and the others call
  its internal per-block function with the case's ``Zc``, ``F``, ``Ncb``
  and ``k0``.
* py3gpp fails when ``E`` is a multiple of ``Ncb - F`` with repetition,
  so those four cases are checked against the chapter's rule only.
