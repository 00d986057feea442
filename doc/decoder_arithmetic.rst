Decoder arithmetic
==================

This chapter defines the values that the decoder computes, exactly enough
for a bit-exact model. It is written in the natural (unrotated) order of
each column. The hardware stores P rotated and keeps a rotation offset per
column, which gives the same values.

Notation
--------

``Zc`` is the lifting size, ``C_bg`` the number of base-graph columns (68
for BG1, 52 for BG2) and ``K_b`` the number of information columns (22 for
BG1, 10 for BG2). ``sat(x, m)`` clamps ``x`` to ``[-m, m]``. ``sgn(x)`` is 1
when ``x < 0`` and 0 otherwise, so zero counts as positive.

The arithmetic has four constants, each set by a field of the
configuration struct. Every build ships with the values below.

=========== ========================================== =============== =====
constant    meaning                                    field           value
=========== ========================================== =============== =====
``f``       fractional bits added to received values   ``FracBits``    1
``V_max``   limit of ``P`` and ``Q``                   ``PWidth``      255
``M``       limit of a message magnitude               ``MsgMagWidth`` 63
``o``       offset taken off a scaled minimum          ``MsgOffset``   2
=========== ========================================== =============== =====

``V_max`` is ``2^(PWidth - 1) - 1`` and ``M`` is ``2^MsgMagWidth - 1``.
The largest message magnitude that any α code gives is
``L_max = max(((M * 15) >> 4) - o, 0)``, which is 57 with these values.

Inputs
------

The channel slot holds one int8 value ``ch[c][j]`` in ``[-127, 127]`` for
every column ``2 <= c < C_bg`` and lane ``j < Zc``. Columns 0 and 1 are
punctured and read as zero. The decoder takes every channel value scaled,
as ``u[c][j] = ch[c][j] * 2^f``, which lies in ``[-254, 254]``, so ``P``
covers the same range in LLR units as the channel slot. Rate recovery and
the HARQ regions keep the channel-slot units.

The schedule gives, for each base graph, the layers in processing order
and, for each layer ``l``:

* its degree class ``dc(l)`` in 0 to 3,
* its extension-parity column ``x(l)``, or none for the four core layers,
* its edges in processing order, each a column ``c`` and a shift value
  ``V``, of which the decoder uses ``s = V mod Zc`` for the block's
  lifting set.

The α table holds a 4-bit code ``a[d][b]`` for each degree class ``d`` and
bin ``b``, meaning ``a/16``. The three bin thresholds ``T0``, ``T1`` and
``T2`` are 8-bit values in units of 1/256.

Active layers
-------------

A layer is active when it has no extension-parity column, or when column
``x(l)`` holds a nonzero value in some lane ``j < Zc`` of the block. An
inactive layer is not processed, writes nothing and is left out of every
count below. Skipping it changes no value of any other column, because its
check-node minimum is zero.

State
-----

* ``V[c][j]``: the current soft value of every column, saturated to
  ``[-V_max, V_max]``.
* ``w[c]``: the written flag of every column, clear at block start. A read
  of a column with ``w[c]`` clear returns ``u[c][j]`` (zero for columns 0
  and 1).
* The record of every layer, per lane ``j``: magnitudes ``n1`` and ``n2``
  (0 to ``L_max``), the edge index ``idx`` of the first minimum and a sign
  ``g[e][j]`` per edge. In the first iteration every layer's old message is
  zero.

Layer update
------------

For an active layer ``l`` with edges ``e = 0 .. d-1``, in the schedule's
order, and for every lane ``j < Zc`` (row ``j`` of the layer):

1. The read value of edge ``e`` is ``r_e = V[c_e][(j + s_e) mod Zc]`` (or
   the scaled channel value, see above).
2. The old message is ``L_old_e = 0`` in the first iteration, and otherwise
   the magnitude ``n2`` if ``e = idx`` else ``n1``, negated when
   ``g[e][j] = 1``.
3. ``Q_e = sat(r_e - L_old_e, V_max)``.
4. ``mag_e = min(|Q_e|, M)``. ``m1`` is the smallest ``mag_e``, ``idx``
   the first edge in processing order that attains it, and ``m2`` the
   smallest ``mag_e`` over the other edges (so ``m2 = m1`` when two edges
   share the minimum). ``S`` is the XOR of ``sgn(Q_e)`` over all edges.
5. With ``a = a[dc(l)][bin]``: ``n1 = max(((m1 * a) >> 4) - o, 0)`` and
   ``n2 = max(((m2 * a) >> 4) - o, 0)``. The scaled minima are rounded
   down and then reduced by ``o`` steps, so the update is an offset
   min-sum as well as a normalized one. Rounding to nearest would keep the
   smallest minima at full size, so the least reliable messages would not
   be attenuated at all.
6. ``g[e][j] = S xor sgn(Q_e)``. The new message ``L_new_e`` has magnitude
   ``n2`` if ``e = idx`` else ``n1``, negated when ``g[e][j] = 1``.
7. ``V[c_e][(j + s_e) mod Zc] = sat(Q_e + L_new_e + D_e[j], V_max)`` and
   ``w[c_e]`` is set. ``D_e`` is zero except for an edge read by residue
   (below). The sum is formed exactly (it lies in
   ``[-(V_max + 3 L_max), V_max + 3 L_max]``, which is ``[-426, 426]``) and
   saturated once. The record of the layer is replaced by ``n1``, ``n2``,
   ``idx`` and ``g``.

The decoder chapter classifies every read of the stream as fresh,
forwarded, residue or stalled, from the schedule, the lifting size and the
active layers. A fresh, forwarded or stalled read sees the writes of all
earlier layers. A residue read sees the writes of all earlier layers except
the write of its column by the layer just before it in the stream.

Residue reads
-------------

Let edge ``e`` of layer ``B`` (column ``c``, shift ``s_e``) be read by
residue, and let edge ``a`` of layer ``A``, the layer before ``B`` in the
stream, write ``c`` with shift ``s_a``. Then:

1. ``r_e`` is read from ``V[c]`` as it was before ``A`` wrote ``c`` (the
   scaled channel value if ``w[c]`` was clear then).
2. When ``A`` is written, lane ``j`` of edge ``a`` gives
   ``R[j] = L_new_a[j] - L_old_a[j]``, with ``L_old_a`` the old message of
   step 2 (zero while ``A`` has no record) and ``L_new_a`` its new message
   of step 6. ``R[j]`` lies in ``[-2 L_max, 2 L_max]``, which is
   ``[-114, 114]``, and is not saturated. The limit is reached only with
   the α code 15 in the layer's class and bin and a saturated message
   whose sign changes. It is zero in every lane when the
   write of ``A`` is masked for the half (the layer inactive for the half,
   or the half stopped).
3. ``D_e[j] = R[(j + s_e - s_a) mod Zc]``, which is ``R`` of the row of
   ``A`` that holds the same bit of ``c`` as row ``j`` of ``B``. The sign
   that ``A`` wrote to that bit is carried with it for the flip flag of
   ``e`` (see below).

Steps 3 to 6 and the checks use ``r_e`` as read. The result differs from
strictly sequential layered decoding in three ways:

* The check-node update of ``B`` sees ``Q_e`` formed from the value before
  ``A``'s update, so its minima, ``idx`` and signs can differ.
* ``A``'s update enters through its message change ``R`` and not through
  the value it wrote, so a saturation in ``A``'s write (of ``Q_a`` or of
  ``Q_a + L_new_a``) is not seen by ``B``.
* ``B``'s write is saturated once, over the three terms.

``A``'s own write of ``c`` is unchanged, and ``B``'s write replaces it. A
forwarded read gives exactly the value of a fresh read.

Checks and termination
----------------------

While a layer is written, lane ``j`` of the layer fails when the XOR of
``sgn`` of the values written by its edges is 1. A write flips a sign when
``sgn`` of the written value differs from ``sgn`` of the column's value
just before the write. For a fresh or forwarded read this is ``sgn(r_e)``.
For a residue read it is ``sgn`` of the value that ``A`` wrote to the same
bit of ``c``, or ``sgn(r_e)`` in a half where the write of ``A`` is
masked. Only flips of core columns (``c < K_b + 4``) are counted.

In an extension layer, lane ``j`` is settled when the new message of the
layer's extension-parity column has the largest magnitude that the layer
can give, ``top = max(((M * a) >> 4) - o, 0)`` with the layer's ``a``. A
lane of an extension layer fails its extension check when it fails and is
not settled.

The core layers (the layers without an extension-parity column) lead every
iteration in the schedule's layer order. Over iteration ``t``:

* ``G_t`` is the number of failed lanes over the core layers,
* ``flip_t`` is set when a write of a core layer flipped a sign,
* ``E_t`` is set when a lane of an active extension layer fails its
  extension check,
* ``X_t`` is set when a write of an active extension layer flipped a sign.

The block is decided twice in every iteration:

==================== ===================================== ==================
decision             the block converged when              window
==================== ===================================== ==================
core decision, after ``G_t = 0``, ``flip_t`` clear, and    extension layers
the last core layer  ``t > 1`` with ``E_(t-1)`` and        of ``t - 1``, core
                     ``X_(t-1)`` clear                     layers of ``t``
end decision, after  ``G_t = 0`` with ``flip_t``, ``E_t``  every layer of
the last layer       and ``X_t`` clear                     ``t``
==================== ===================================== ==================

A block that converged at the core decision of iteration ``t`` stops there
when early termination is enabled or ``t`` equals the maximum iteration
count. Its extension layers of iteration ``t`` are not processed and write
nothing, and it reports ``t`` and converged. Otherwise the iteration goes
on. At the end decision a block stops when it converged and early
termination is enabled, or when ``t`` equals the maximum iteration count,
and reports ``t`` and the result of this decision. A block that goes on
takes its next bin from ``F_t``, the number of failed lanes over all active
layers of the iteration. When no extension layer is active, both decisions
fall on the last core layer, and the core decision is taken first.

Each window holds every active layer once, and within it no layer wrote a
failed lane that was not settled and no write flipped a core column. A check computed at a write
therefore still holds at the stop, so every core row and every extension
row in use is satisfied by the hard decisions, apart from the settled
lanes. The rule differs from a strictly sequential check of the full
syndrome in three ways:

* A settled lane is taken as satisfied although the sign of its extension
  column may disagree. The column has degree 1, and a settled lane fails
  only when its channel value is at least the layer's largest message and
  of the other sign, so no iteration could change that sign. The bit is
  then taken as the parity of the row's core columns, which are as
  reliable as the layer can express.
* A check may be judged up to one iteration before the stop, because the
  window of the core decision starts with the extension layers of the
  iteration before.
* A flip of an extension-parity column is not counted, because the only
  check of the column is the one computed at the same write.

The extension checks are what keep an unfounded word from converging. When
the received bits of a block hold extension parity only, every core column
stays at zero, the core checks hold at once, and the all-zero word would
otherwise be reported converged. Every extension message is then zero, so
no lane is settled (for every α code that gives ``top > 0``, which with
the values above is every code from 1),
and any received parity bit of value 1 fails its extension check in every
iteration.

Adaptive normalization
----------------------

Iteration 1 uses bin 3. For iteration ``t + 1``, with ``N`` the number of
active layers times ``Zc``::

    bin = [256 * F_t >= T0 * N] + [256 * F_t >= T1 * N] + [256 * F_t >= T2 * N]

where ``[x]`` is 1 when ``x`` holds. Only multiplications are used.

Hard decisions
--------------

Information bit ``k < K_b * Zc`` of the block is ``sgn(V[c][j])`` with
``c = k / Zc`` and ``j = k mod Zc``, or ``sgn(ch[c][j])`` if ``w[c]`` is
clear.

Dual-block mode
---------------

In dual-block mode each half of the lanes decodes its own block with its
own active layers, bin, iteration count and termination. A half that has
stopped writes nothing further. The reads are classified on the pair's
stream, which holds every layer active in either half, so a half's values
equal those of its block decoded alone only where no read of the block
goes by residue. A layer inactive for a half is skipped by that half as
above, and its residue for that half is zero.
