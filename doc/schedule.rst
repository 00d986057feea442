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

============================ ==============================================
bits                         field
============================ ==============================================
7:0                          column ``c``
15:8                         row ``r`` of the layer
31:16                        reserved
``32 + 12 i + 11 : 32 + 12 i`` shift value ``V`` of lifting set ``i``
                             (``i`` = 0 to 7, value 0 to 383)
============================ ==============================================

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
reads before the write has landed. With the decoder reading one edge a
cycle, the layer after ``A`` reads its edge ``f`` about ``f - e`` edges
after ``A`` writes its edge ``e`` back, and the generator takes
``--latency`` (6) edges as the distance needed. For every pair of
consecutive layers, the last and first of the iteration included, it sums
the shortfall ``max(0, latency - (f - e))`` over their shared columns. Each
layer starts with the columns it shares with the next layer at the front
and those it shares with the previous layer at the back, and pairwise swaps
of edges within a layer are then made while the total shortfall drops. The
edge order does not change any decoded value (see the decoder arithmetic
chapter), only the hazard classification.

The optimization assumes every layer active. The generator prints the
figures for the image it writes:

==== ====== ========================= =========================
BG   edges  shortfall, natural order  shortfall, generated order
==== ====== ========================= =========================
1    316    360 (61 conflicts)        124 (29 conflicts)
2    197    251 (43 conflicts)        109 (30 conflicts)
==== ====== ========================= =========================

The natural order is rows in index order with edges in column order.
