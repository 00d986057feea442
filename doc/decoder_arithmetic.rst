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

Inputs
------

The channel slot holds one int8 value ``ch[c][j]`` in ``[-127, 127]`` for
every column ``2 <= c < C_bg`` and lane ``j < Zc``. Columns 0 and 1 are
punctured and read as zero. The schedule gives, for each base graph, the
layers in processing order and, for each layer ``l``:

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

* ``V[c][j]``: the current soft value of every column, 8-bit signed,
  saturated to ``[-127, 127]``.
* ``w[c]``: the written flag of every column, clear at block start. A read
  of a column with ``w[c]`` clear returns ``ch[c][j]`` (zero for columns 0
  and 1).
* The record of every layer, per lane ``j``: magnitudes ``n1`` and ``n2``
  (0 to 31), the edge index ``idx`` of the first minimum and a sign
  ``g[e][j]`` per edge. In the first iteration every layer's old message is
  zero.

Layer update
------------

For an active layer ``l`` with edges ``e = 0 .. d-1``, in the schedule's
order, and for every lane ``j < Zc`` (row ``j`` of the layer):

1. The read value of edge ``e`` is ``r_e = V[c_e][(j + s_e) mod Zc]`` (or
   the channel value, see above).
2. The old message is ``L_old_e = 0`` in the first iteration, and otherwise
   the magnitude ``n2`` if ``e = idx`` else ``n1``, negated when
   ``g[e][j] = 1``.
3. ``Q_e = sat(r_e - L_old_e, 127)``.
4. ``mag_e = min(|Q_e|, 31)``. ``m1`` is the smallest ``mag_e``, ``idx``
   the first edge in processing order that attains it, and ``m2`` the
   smallest ``mag_e`` over the other edges (so ``m2 = m1`` when two edges
   share the minimum). ``S`` is the XOR of ``sgn(Q_e)`` over all edges.
5. With ``a = a[dc(l)][bin]``: ``n1 = (m1 * a + 8) >> 4`` and
   ``n2 = (m2 * a + 8) >> 4``.
6. ``g[e][j] = S xor sgn(Q_e)``. The new message ``L_new_e`` has magnitude
   ``n2`` if ``e = idx`` else ``n1``, negated when ``g[e][j] = 1``.
7. ``V[c_e][(j + s_e) mod Zc] = sat(Q_e + L_new_e, 127)`` and ``w[c_e]`` is
   set. The record of the layer is replaced by ``n1``, ``n2``, ``idx`` and
   ``g``.

Every read of a layer sees the writes of all earlier layers. Pipeline
conflicts are resolved so that this holds exactly (see the conflict rule in
the decoder chapter), so the edge order inside a layer only decides
``idx``, which never changes a value.

Checks and termination
----------------------

While a layer is written, lane ``j`` of the layer fails when the XOR of
``sgn`` of the values written by its edges is 1. A write flips a sign when
``sgn`` of the written value differs from ``sgn(r_e)``. At the end of
iteration ``t``:

* ``F_t`` is the number of failed lanes over all active layers,
* ``G_t`` is the number of failed lanes over the core layers (the layers
  without an extension-parity column),
* ``flip_t`` is set when any write of the iteration flipped a sign,
* the iteration converged when ``G_t = 0`` and ``flip_t`` is clear.

Convergence looks at the core layers only. Every extension-parity column
has degree 1, so once the information and core parity bits satisfy the
core checks, they are a codeword whose extension parity bits follow from
them, and its syndrome is zero. The decoder's own hard decision of a
degree-1 column is not used for this, because a channel value larger than
the largest check message (31 at α = 1) could never change sign and the
block would never be reported as converged. Because no sign flipped during
the iteration, the core checks computed at write time still hold for the
final hard decisions.

The block stops after iteration ``t`` when it converged and early
termination is enabled, or when ``t`` equals the maximum iteration count.
The block reports ``t`` as its iteration count and converged as the result
of its last iteration.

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
stopped writes nothing further. Because every conflict is resolved exactly,
each block's values equal those of the same block decoded alone.
