Rate recovery and output stream
===============================

Block parameters
----------------

For a decode job the descriptor gives BG, ``Zc``, ``K'``, the filler count
``F`` (``K = K' + F`` is ``22 Zc`` for BG1 and ``10 Zc`` for BG2), the
block count ``C``, ``E0``, ``E1``, the first block that uses ``E1``, rv,
``Qm`` and ``Ncb``. Block ``r`` has ``E_r = E0`` when ``r`` is below the
first ``E1`` block and ``E1`` otherwise. ``N`` is ``66 Zc`` for BG1 and
``50 Zc`` for BG2.

The starting position ``k0`` follows TS 38.212 section 5.4.2.1:

==== ============================== ==============================
rv   BG1                            BG2
==== ============================== ==============================
0    0                              0
1    ``floor(17 Ncb / (66 Zc)) Zc`` ``floor(13 Ncb / (50 Zc)) Zc``
2    ``floor(33 Ncb / (66 Zc)) Zc`` ``floor(25 Ncb / (50 Zc)) Zc``
3    ``floor(56 Ncb / (66 Zc)) Zc`` ``floor(43 Ncb / (50 Zc)) Zc``
==== ============================== ==============================

LLR input
---------

The LLRs of all blocks are one contiguous int8 array at the input address,
so block ``r`` starts at byte ``E_0 + ... + E_(r-1)`` and may start at any
byte. Each value ``x`` is saturated on entry to ``y = sat(x, 31)``.

Deinterleaving and bit selection
--------------------------------

Input value ``p`` of the block (``0 <= p < E``, in address order) belongs
to rate-matching output index ``n = (p mod Qm) * (E / Qm) + p div Qm``.
Index ``n`` is placed at circular-buffer position ``k_n``, where
``k_0, k_1, ...`` are the positions ``k0, k0 + 1, ...`` taken modulo
``Ncb`` with the filler positions ``K' - 2 Zc <= k < K - 2 Zc`` skipped.
When ``E`` exceeds ``Ncb - F`` the sequence wraps, so a position receives
more than one value (repetition).

Combining
---------

The block's slot starts at zero, or, when HARQ combining is requested,
with the block's stored HARQ region, in which a stored -128 is taken as
-127. The values are then added in
increasing ``p``: ``buf[k_n] = sat(buf[k_n] + y_p, 127)`` after every
addition, so repetition has one defined result. Finally every filler
position is set to +127. Positions that received nothing keep their start
value, which includes every position at or above ``Ncb``.

Channel buffer
--------------

Circular-buffer position ``k`` is codeword bit ``k + 2 Zc``, so it is held
in column ``c = k / Zc + 2``, lane ``j = k mod Zc``, as ``ch[c][j]`` in the
decoder chapter. A column is active when any of its lanes below ``Zc`` is
nonzero.

HARQ region
-----------

Region ``r`` of a job starts at the HARQ address plus ``r`` times ``Ncb``
rounded up to a multiple of 16 bytes. Byte ``k`` of the region holds
position ``k`` of the combined buffer (fillers included, as +127).

TB output stream
----------------

The decoded transport block is written from the output address as one bit
stream: the payload followed by the TB CRC, with every CB CRC and filler
removed. For ``C = 1`` that is the block's first ``K'`` bits. For
``C > 1`` it is the first ``K' - 24`` bits of each block in block order.
Stream bit ``b`` is bit ``b mod 8`` of byte ``b / 8``. The last byte is
padded with zeros, and exactly ``ceil(B / 8)`` bytes are written, where
``B`` is the stream length in bits.

CRCs
----

The CRCs are those of TS 38.212 section 5.1 (CRC24A, CRC24B and CRC16),
computed over the bits in stream order with a zero initial value and no
final inversion. A block passes its check when the CRC over all ``K'``
bits, parity included, is zero. For ``C > 1`` each block is checked with
CRC24B and the transport block with CRC24A. For ``C = 1`` the block is
checked with CRC24A, or CRC16 when the descriptor selects it.
