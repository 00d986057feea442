Schedule memory
===============

The decoder does not hold the base graphs in logic. ``mnc_sched`` loads a
schedule image from memory, keeps it in a SECDED-protected RAM that a
scrubber reads continuously, and streams the edges of each decode to the
decoder in processing order with the shift already reduced modulo ``Zc``.
The image is written by ``scripts/gen_schedule.py`` from the base graphs of
TS 38.212, section 5.3.2 (tables 5.3.2-2 and 5.3.2-3), and software places
it in memory and loads it through SCHED_BASE and SCHED_LOAD.

Image format
------------

The image is a sequence of 128-bit words at consecutive 16-byte addresses
from SCHED_BASE. Word ``i`` occupies bytes ``16 i`` to ``16 i + 15``, and
byte ``b`` of a word holds bits ``8 b + 7`` to ``8 b`` (little-endian). The
image contains a header word followed by one section per base graph, BG1
first:

================ ================================== ==========================
words            contents                           count
================ ================================== ==========================
0                header                             1
1 ..             BG1 layer words, processing order  ``L1`` (46)
then             BG1 edge words                     ``E1`` (346)
then             BG2 layer words, processing order  ``L2`` (42)
then             BG2 edge words                     ``E2`` (212)
================ ================================== ==========================

The image generated from the standard's tables has 647 words (10,352
bytes). Reserved bits are zero.

Header word:

========= ============================================================
bits      field
========= ============================================================
31:0      magic, ``0x53434E4D`` (bytes ``M``, ``N``, ``C``, ``S``)
47:32     format version, 1
63:48     total word count, header included
71:64     ``L1``, number of BG1 layers
79:72     ``L2``, number of BG2 layers
95:80     ``E1``, number of BG1 edge words
111:96    ``E2``, number of BG2 edge words
127:112   reserved
========= ============================================================

Layer word, one per layer in processing order:

========= ============================================================
bits      field
========= ============================================================
7:0       row ``r`` of the base graph
15:8      degree ``d``, the number of edges of the layer
23:16     degree class, 0 to 3
31:24     extension-parity column, 127 for none
47:32     index of the layer's first edge word within its section's
          edge words, always even
127:48    reserved
========= ============================================================

Edge word, one per edge:

================================ ==========================================
bits                             field
================================ ==========================================
7:0                              column ``c``
15:8                             row ``r`` of the layer
31:16                            reserved
``32 + 12 i + 11 : 32 + 12 i``   shift value ``V`` of lifting set ``i``
                                 (``i`` = 0 to 7, value 0 to 383)
================================ ==========================================

A layer's edges are the ``d`` edge words from its first edge index, in
processing order. A layer of odd degree is followed by one all-zero padding
word, so every layer starts on an even index and the RAM can hold it from
the first edge of a word. Padding words belong to no layer.

The degree class of a layer of degree ``d`` is:

===== ====================
class degree
===== ====================
0     ``d <= 4``
1     ``5 <= d <= 6``
2     ``7 <= d <= 10``
3     ``d >= 11``
===== ====================

The four core layers (rows 0 to 3) have no extension-parity column. Layer
``r >= 4`` has extension-parity column ``22 + r`` in BG1 and ``10 + r`` in
BG2, the degree-one column that only this layer touches.

Text form
^^^^^^^^^

Test inputs hold the image as text: one word per line as 32 hexadecimal
digits, most significant digit first, word 0 on the first line. A first
line starting with ``//`` is a comment and is skipped, which is also how
``$readmemh`` treats it. The generated image is
``dv/tests/cases/sched/sched_image.hex``, and it is regenerated with::

    python3 scripts/gen_schedule.py dv/tests/cases/sched/sched_image.hex

Generator
---------

The generator reads ``bg1.csv`` and ``bg2.csv`` from the ``codes`` folder
of the installed py3gpp package when it runs, so the project carries no
copy of the tables. It checks the row count and column range of each base
graph against the standard's dimensions and stops on a mismatch. The
output depends only on those tables and on the two options below, so it is
reproducible.

It chooses the layer order first and then the edge order of every layer.

Layer order. The four core layers come first in every iteration, because
they connect every information column and carry most of the information
the extension layers build on. Their order is the permutation that shares
the fewest columns between neighbours. The extension layers follow close
to row order. For each position the generator takes, among the next
``--window`` (4) extension rows not yet placed, the one that shares the
fewest columns with the layer before it, but a row is never placed more
than ``window - 1`` positions after its natural place. Short transmissions
activate the extension layers by row, so the active layers of any block
are still processed nearly in row order.

Edge order. A conflict is a column that a layer writes and the next layer
reads before the write has landed. The decoder reads one edge a cycle and
writes a layer's edges back in the same order once the layer has been
read. When layer ``B`` follows layer ``A``, ``B`` reads its edge ``f`` at
cycle ``f`` of its turn, while ``A`` writes its edge ``e`` at about cycle
``e`` plus the pipeline depth. The read sees the write when ``f - e`` is
at least that depth, which the generator takes as ``--latency`` (6) edges.
The figure is nominal, because the decoder resolves every conflict itself
and the image is correct for any pipeline depth. For every pair of
consecutive layers, the last and first of the iteration included, it sums
the shortfall ``max(0, latency - (f - e))`` over their shared columns. Each
layer starts with the columns it shares with the next layer at the front
and those it shares with the previous layer at the back, and pairwise swaps
of edges within a layer are then made while the total shortfall drops. The
edge order sets the hazard classification, and through the residue reads it
also changes decoded values (see the decoder arithmetic chapter), so the
reference models take the edge order from the image.

The optimization assumes every layer active. The generator prints the
figures for the image it writes:

==== ====== ========================= =========================
BG   edges  shortfall, natural order  shortfall, generated order
==== ====== ========================= =========================
1    316    360 (61 conflicts)        124 (29 conflicts)
2    197    251 (43 conflicts)        109 (30 conflicts)
==== ====== ========================= =========================

The natural order is rows in index order with edges in column order.

Schedule RAM
------------

The schedule RAM has ``Cfg.SchedWords`` words (512 in both shipped
configurations, a power of two from 64 to 512) of 158 data bits and 9 check
bits. The check bits are the extended Hamming code of ``mnc_secded_enc``,
so every word corrects one flipped bit and detects two.

================================== ========================================
words                              contents
================================== ========================================
0 to ``E1/2 - 1``                  BG1 edges, two a word
``E1/2`` to ``(E1 + E2)/2 - 1``    BG2 edges, two a word
``SchedWords - 32`` + 0 to 15      BG1 layer table, four entries a word
``SchedWords - 32`` + 16 to 31     BG2 layer table, four entries a word
================================== ========================================

Edge word ``k`` of a section is held in RAM word ``base + k/2``, in the low
half of the data when ``k`` is even. Each half holds one edge:

========= ==========================================================
bits      field
========= ==========================================================
6:0       column
78:7      shift value ``V`` of lifting set ``i`` at bits
          ``7 + 9 i + 8 : 7 + 9 i``
========= ==========================================================

Entry ``p`` of a layer table (processing position ``p``) is held in word
``p/4`` of the table at bits ``29 (p mod 4) + 28 : 29 (p mod 4)``. The
unused entries of the last table word and bits 157:116 are zero.

========= ================================================
bits      field
========= ================================================
5:0       row
7:6       degree class
14:8      extension-parity column, 127 for none
23:15     RAM word of the first edge
28:24     degree
========= ================================================

The ready flag, the load error flag, the layer count of each base graph
and the end of the edge region are held in a triplicated register
(``mnc_tmr_reg``). Words that no image wrote are never read.

Loading
-------

A pulse on ``load_i`` (SCHED_LOAD.START) makes a load pending. The load
starts once no edge stream is open, because the RAM is rewritten in place.
``busy_o`` is high from the cycle after the pulse up to and including the
cycle in which the result is known, so ``ready_o`` and ``load_err_o`` are
valid when it falls. ``ready_o`` is low from the start of the load.

The load reads the header word as one 16-byte DMA stream from
``ctrl_i.sched_base``, checks it, and then reads the remaining
``total - 1`` words as a second stream from ``sched_base + 16``. The beats
pass through a two-entry input register (``u_load.u_skid``) whose ready is a
register, so no path runs from the DMA's output queues into the loader's
control. The register takes one beat a cycle, and every word is converted
and written as it leaves it, so a load of the generated image takes 647
beats plus two DMA latencies and one cycle of the input register per
stream. The load fails, and ``load_err_o`` stays high until the next load starts, when:

* a stream ends with a beat that has ``err`` set,
* the header has the wrong magic or version, a layer count of zero or more
  than the rows of its base graph (46 for BG1, 42 for BG2), an edge word
  count of zero or an odd one, more edge words than the RAM holds below
  the tables, a total that does not match its counts, or nonzero reserved
  bits,
* a layer word has a row, degree class or extension-parity column out of
  range (rows 0 to 45 and columns 0 to 67 in the BG1 sections, rows 0 to
  41 and columns 0 to 51 in the BG2 sections), a degree of zero or above
  31, an odd first index, edges past the end of its section, or nonzero
  reserved bits,
* an edge word has a column or row out of range, a shift value of 384 or
  more, or nonzero reserved bits,
* the second stream ends before or after its last expected word.

A failed load leaves ``ready_o`` low, so no decode can start until a load
succeeds. A word whose staged data or address fails its parity check is not
written, and the load reads the whole image again once the second stream
has ended, so the result then follows one more pass. A body beat that fails
the lane parity of the input register is handled in the same way, and its
own checks are left to that pass. A header beat that fails it makes the
load read the header again.

Edge stream
-----------

``cmd_ready_o`` is high while no stream is open, an image is held and no
load is pending. With the command (``mnc_sched_cmd_t``: ``job``, ``bg``,
``zc``, ``dual``) the unit takes ``col_active_i``. It then reads the layer table of the base graph (12
words for BG1, 11 for BG2) and marks each position active for half ``h``
when its layer has no extension-parity column or
``col_active_i[h][x]`` is set for its column ``x``. Half 1 is active only
in dual mode. A layer active in either half is streamed.

The stream repeats the active layers in table order, iteration after
iteration, until ``stop_i``. Each edge carries:

================ ==========================================================
field            value
================ ==========================================================
``col``          column of the edge
``shift``        ``V mod Zc`` for the lifting set of ``zc``
``layer``        base-graph row of the layer
``deg_class``    degree class of the layer
``half_active``  bit ``h`` set when the layer is active for half ``h``
``layer_first``  first edge of the layer
``layer_last``   last edge of the layer
``iter_last``    last edge of the last active layer of the iteration
``err``          the edge is not valid, see below
================ ==========================================================

The shift is reduced in three pipeline stages without a divider. The
multiples ``m Zc`` (``m`` = 1 to 7) are registered when the command is
taken. Each stage compares the remainder with all multiples of ``Zc``
shifted left by 5, 2 and 0 at once and subtracts the largest that fits,
which takes the quotient bits 7 to 5, 4 to 2 and 1 to 0. A stage is
therefore one subtraction and a selection deep.

The first edge is valid 22 cycles (BG1) or 21 cycles (BG2) after the
command transfer, plus one cycle for each scrub or repair access that
falls into that time. Each RAM read gives two edges, and the reads go into
a prefetch FIFO of eight words whose credit counts the reads in flight.
Once the first edge is valid, ``edge_valid_o`` stays high for as long as
the decoder takes one edge a cycle, across layer and iteration boundaries.

``stop_i`` may be raised in any cycle. It empties the FIFO, drops the
reads in flight and closes the stream, so ``edge_valid_o`` is low in the
next cycle and a new command can be taken. Raising ``stop_i`` while no
stream is open has no effect.

RAM access
----------

The RAM has one port, and each cycle serves the first of these requests:

===== ==================================================== ==============
order request                                              when
===== ==================================================== ==============
1     load write                                           loading only
2     repair write of a corrected word                     after a correctable read
3     scrub read, forced                                   48 cycles after the last scrub read
4     decoder prefetch or table read                       FIFO credit left
5     scrub read                                           16 cycles after the last scrub read
6     encoder prefetch or table read                       codec build, FIFO credit left
===== ==================================================== ==============

The decoder prefetch reads at most one word for every two edges it
delivers, so the scrubber and the encoder get the cycles in which the
decoder's FIFO is full, and the decoder's cycle count per iteration does
not depend on an encode pass. The scrubber comes before the encoder,
because an encoder that took every free cycle would leave the scrubber
only its forced reads, which take cycles from the decoder. A forced scrub read or a repair write takes one cycle from the
prefetch, which the FIFO absorbs.

Encoder port
------------

The codec build (``Cfg.HasEncoder``) has a second stream for the encoder.
Its ports exist in every build. The decode-only build ties them off, and
``enc_cmd_ready_o`` and ``enc_edge_valid_o`` are then always low.

==================== ====== ===================== ==========================================
port                 dir    type                  meaning
==================== ====== ===================== ==========================================
``enc_cmd_valid_i``  in     ``logic``             pass command valid
``enc_cmd_ready_o``  out    ``logic``             no pass open, image held, no load pending
``enc_cmd_i``        in     ``mnc_sched_cmd_t``   ``job``, ``bg`` and ``zc`` of the pass
``enc_edge_valid_o`` out    ``logic``             edge valid
``enc_edge_ready_i`` in     ``logic``             edge taken, may be low in any cycle
``enc_edge_o``       out    ``mnc_edge_t``        edge of the pass
``enc_stop_i``       in     ``logic``             closes an open pass early (abort), holds
                                                  ``enc_cmd_ready_o`` low
==================== ====== ===================== ==========================================

One command gives one pass over every layer of ``bg`` in table order, with
the edges of each layer in image order. ``dual`` is ignored and the column
activity is not used, so every layer is streamed and ``half_active`` is
``01``. The fields are those of the decoder's edges, and ``iter_last`` marks
the final edge of the pass. The pass closes itself after that edge has been
taken, and ``enc_cmd_ready_o`` can rise again two cycles later. A pass also
ends on an edge with ``err`` set, which the encoder must answer with a
retry.

The encoder stream is a second instance of the decoder's stream logic with
its own layer list and FIFO. It reads only in cycles the decoder's stream
leaves free, so a pass takes longer while a decode runs. The schedule unit
testbench measures 338 cycles for a BG1 pass at ``Zc`` = 384 with the
encoder taking an edge every cycle and no decode running, and 316 cycles for
a BG2 pass beside a BG1 decode (``make test ONLY=sched``).

Scrubber
--------

While an image is held and no load runs, the scrubber reads the written
words in address order (the edge region, then the BG1 and BG2 tables, then
again from word 0). It reads when the port is free and at least 16 cycles
have passed since its last read, and it takes the port with priority after
48 cycles, so two scrub reads are never more than 50 cycles apart. A scrub
read that finds a single-bit error rewrites the word through the repair
write. A word without error is not written back.

Errors and reload
-----------------

Every read is checked. A single-bit error is corrected before the data is
used, the corrected word is written back by the repair write in one of the
next cycles, and ``err_o`` reports one event with ``corrected`` set and
kind ``FaultSchedErr``. This holds for decoder, table and scrub reads
alike.

A double-bit error reports an event with ``uncorrectable`` set and kind
``FaultSchedErr``, drops ``ready_o`` and makes a reload pending. When the
word belonged to the decoder's stream, its two edges have ``err`` set, and
so has every later edge of the stream. The flag is set as the edges enter
the prefetch FIFO, so the edges read before the failure are delivered
unchanged, and an edge that the decoder holds does not change until it is
taken. A failed stream that has nothing
left to deliver adds one edge with only ``err`` set, so the decoder never
waits on a stream that will not continue. When the error was found by the
scrubber or in the table read of an open stream, the stream fails in the
same way. The reload reads the image again from ``ctrl_i.sched_base`` once
the decoder has raised ``stop_i``, and ``ready_o`` rises when it succeeds.

The list of active positions built for a stream is held in flops with one
parity bit per entry and one over the activity mask. A parity error ends
the stream with an ``err`` edge and reports an uncorrectable event of kind
``FaultParity``. The image in the RAM is unaffected, so no reload follows,
and the next command builds the list again. A disagreement between the
copies of the triplicated register is reported as a corrected event of
kind ``FaultTmr``.

Every event is charged through ``err_o.job`` to the job whose stream read
the word, taken from the ``job`` field of the stream's command. A scrub
read belongs to no job. Its events are charged to the open decoder stream,
or else to the open encoder pass, or else to job 0.

Lockstep streams
^^^^^^^^^^^^^^^^

Each stream (the decoder's, and the encoder's in the codec build) runs as
two copies of ``mnc_sched_stream`` in lockstep. Both copies take the same
inputs, and the outputs follow copy 0. Every cycle the two copies are
compared on ``cmd_ready``, ``edge_valid``, the edge while it is valid,
``active``, the parity error, the read request and the read address while a
read is requested. Each copy is a kept module, so synthesis cannot merge
them.

On a disagreement the stream presents an edge with only ``err`` set in the
same cycle, holds it until ``stop_i``, issues no further reads and reports
an uncorrectable event of kind ``FaultTmr``. An edge that the decoder was
holding when the copies disagree is presented unchanged from a register
until it is taken, and the ``err`` edge follows it. The decoder then ends
the decode with a schedule error and job control decodes the block again.
The RAM is unaffected, so no reload follows. A disagreement while no stream
is open flushes both copies at once, and the next command builds both
again. An upset in any flop of a stream, the sequencer state, the position
and address counters, the read tags, the shift stages and the FIFO
included, is therefore reported before its edge is used.

The prefetch FIFO of each copy checks its count against its pointers. On a
mismatch it takes and gives no pair in that cycle and empties itself at the
next edge. Its error output is not compared, because the loss of a pair
always shows in the compared outputs. A FIFO that held a pair drops the
copy's ``edge_valid`` in the cycle of the error, and a pair refused in that
cycle is missing from the copy from the next cycle on. A FIFO that was empty
loses nothing, and the copy goes on in step with the other. One flipped bit
of the count or of a pointer in one copy therefore has this result:

=============================================== ==========================================
state of the stream at the flip                 result
=============================================== ==========================================
no stream open, or the list being built         none, no event
stream running, FIFO empty, no pair entering    none, or a disagreement in the same cycle
                                                if the flipped count withholds the copy's
                                                read request, ``err`` edge, uncorrectable
                                                ``FaultTmr`` event
pair entering the empty FIFO                    disagreement in the next cycle, ``err``
                                                edge, uncorrectable ``FaultTmr`` event
FIFO holding a pair                             disagreement in the same cycle, a held
                                                edge kept until taken, then the ``err``
                                                edge, uncorrectable ``FaultTmr`` event
=============================================== ==========================================

The comparison is built twice, each in its own kept module, and either
result counts. The pair's own state (the open flag, the job and the
disagreement flag) is triplicated.

Upset protection
^^^^^^^^^^^^^^^^

Every flop of the unit outside the RAM belongs to one of these classes:

=================================== ============================ ==============================
state                               protection                   result of one upset
=================================== ============================ ==============================
stream copies (``u_stream``,        lockstep pair, compared      uncorrectable ``FaultTmr``
``u_enc_stream``)                   every cycle                  event, ``err`` edge, block
                                                                 decoded again
pair state (``u_state``)            triplicated                  none, outvoted
image state (``u_held``)            triplicated                  none, outvoted
load pending, scrub timer and       triplicated                  none, outvoted
address, repair flag (``u_ctl``)
read owners and error flags         triplicated                  none, outvoted
(``u_read_ctl``)
corrected read word                 parity bit from the SECDED   uncorrectable ``FaultParity``
(``read_data_q2``)                  decoder                      event, the open streams fail
read address (``read_addr_q1``,     parity bit from the RAM      the repair of that read is not
``read_addr_q2``)                   address                      taken
repair address and data             parity bits of the read,     the repair is dropped, a
(``repair_addr_q``,                 checked at the write         corrected ``FaultParity``
``repair_data_q``)                                               event, the scrubber repairs
                                                                 the word later
loader control (``u_load.u_ctl``)   triplicated                  none, outvoted
loader input register flags         triplicated                  none, outvoted
(``u_load.u_skid.u_state``)
loader input register words         parity per byte, ``last``    a header beat is read again,
(``u_load.u_skid.main_q``,          and ``err`` held three       a body beat drops its word and
``spare_q``)                        times and voted              the load reads the image
                                                                 again, a corrected
                                                                 ``FaultParity`` event
loader staged word and address      parity bits from the         the word is not written and
(``wr_data_q``, ``wr_addr_q``,      conversion, checked at the   the load reads the image
``entries_q``, ``edge_q``)          write                        again, a corrected
                                                                 ``FaultParity`` event
error event register (``err_o``)    two copies                   one uncorrectable
                                                                 ``FaultParity`` event instead
=================================== ============================ ==============================

Every masked upset of a triplicated register is reported as a corrected
event of kind ``FaultTmr``, charged like the events of a scrub read.

The unit testbench (``make test ONLY=sched``) upsets the repair address
and the repair data in the cycle of their write, one copy of the control,
read and pair registers during a decode, and the list parity of one stream
copy while the decoder holds an edge. It checks that no wrong word is
written and the scrubber later repairs the word, that the edges are
unchanged and the held edge stays until taken, and the events. It also
raises two masked upsets in one cycle and checks the count, and upsets one
copy of the loader's control and one staged word of a load, after which
the load reads the image twice and the RAM ends equal to its contents
before the load. It then upsets a data bit of a header beat and of a body
beat in the loader's input register, and checks the number of image
requests (three and four), the RAM contents and the corrected event.
Every bit of the prefetch FIFO's count and pointers is flipped in either
copy of both streams, with no stream open, during the list build, while
the first reads are in flight, as the first pair enters the FIFO and while
the decoder or the encoder holds an edge. The testbench checks every edge
against the image, the held edge and the events, and requires the results
of the table above. While the first reads are in flight, only a flip of
count bit 3 (a count of 8) withheld the read request in that run.

Error counts
^^^^^^^^^^^^

``err_o`` carries one event a cycle in the order of the section above
(uncorrectable read, read word parity, disagreement of a pair, list parity,
corrected read, dropped repair, staged word or input beat, masked upset). The other events of the same
cycle are added to ``more_uncorrectable`` and ``more_corrected`` of the
event that goes out, saturated at 3, and are charged to its job.

Timing
^^^^^^

A synthesis of the unit alone at the slow corner
(``make synth SYNTH_TOP=mnc_sched SYNTH_KEEP=``) meets 15.625 ns with
1.64 ns of slack. The worst path runs from the schedule RAM through the
SECDED decoder into the parity bit of the corrected word
(``read_parity_q2``). The unit has 35,474 cells and 6,078 flops in that
run. The loader's
input register keeps the DMA's output queues and SECDED decoder off the
paths into the loader control, which otherwise miss the clock in the whole
build. The unit's figures in the whole build are given in the
implementation chapter.

Cover points
------------

The cover points of ``mnc_sched`` count the cycles in which a consumer
holds off an edge. A stream presents edges while it is open, and the
``err`` flag of the held edge tells a running stream from one that failed,
which ends on an ``err`` edge.

======================== ==================================================
cover point              counts cycles in which
======================== ==================================================
``c_edge_held``          the decoder holds off an edge of a running stream
``c_edge_held_err``      the decoder holds off the ``err`` edge of a failed
                         stream
``c_enc_edge_held``      the encoder holds off an edge of a pass
``c_enc_edge_held_err``  the encoder holds off the ``err`` edge of a failed
                         pass
======================== ==================================================

``c_edge_held_err`` is reached by the schedule unit's own tests only, and
``c_enc_edge_held_err`` by no test, because no test fails an encoder pass
while the encoder holds off its edges. Both are waived for the CI share of
coverage in ``dv/coverage_waivers.txt``.

The image requests have no cover point, because they are never held off. A
load sends each request only after the stream of the one before it has
ended, so at most one request waits in the DMA's queue of two. ``mnc_shift`` has no ready
and is never held off either.

Limitations
-----------

* The lockstep pair doubles the area of each stream. Its list of 46 layer
  entries is also held twice in the encoder stream of the codec build.
* One repair write is pending at a time. A second correctable word read
  while a repair is pending is corrected in use and left for the scrubber
  to rewrite.
* A word with a single-bit error that is read again before its repair
  write lands is reported twice.

Shifter
-------

``mnc_shift`` forms the rotation by ``s`` modulo ``Zc`` from two
zero-filled logarithmic shifts of the whole vector: element ``j`` is taken
from the shift down by ``s`` when ``j < Zc - s`` and from the shift up by
``Zc - s`` otherwise, and is zero from ``Zc`` upwards. Each shift stage
takes its control from the half that contains the output element. In
split mode each half's output below ``Zc`` only draws on elements of the
same half, so one pair of shifters serves both modes. The first cycle
registers the input vector, the two shift amounts of each half and the
output masks, and the second runs every shift stage and the merge into
the output register.
