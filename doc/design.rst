Llandeilo-SD design
===================

Llandeilo-SD is a soft-output K-best detector. Every received vector is searched on the
real-valued, MMSE-extended and sorted QR form of its subcarrier's channel, and 32 max-log LLRs come
back on a schedule that depends only on the job's configuration. This document gives the
arithmetic exactly, so that the bit-true model and the RTL can be written apart and still agree to
the bit. Ports, registers and the schedule are in the interface document.

The algorithms follow *Efficient Implementation of MIMO Detectors for Emerging Wireless
Communication Standards* (N. Moezzi Madani): real-value decomposition and sorted QR (section 2.2),
the parallel merge (section 2.6), child reduction (sections 2.7 and 5.3), LLR clipping
(section 3.3.1), MMSE-SQRD (section 3.4), and partial-sort-bypass, symbol interleaving and multi-core
partitioning (section 4.5).

Notation
--------

All quantities are two's complement integers with an implied binary point. A value with ``F``
fraction bits stands for ``integer / 2^F``. Three operators are used everywhere.

==================  ==============================================================================
operator            meaning
==================  ==============================================================================
``rnd(x, s)``       ``floor((x + 2^(s-1)) / 2^s)`` for ``s >= 1``, so halves round up (toward
                    plus infinity), also for negative ``x``
``sat(x, W)``       ``x`` clamped to ``[-2^(W-1), 2^(W-1) - 1]``
``usat(x, W)``      ``x`` clamped to ``[0, 2^W - 1]``
==================  ==============================================================================

Every product and sum before a ``rnd`` or ``sat`` is exact. The RTL may split a sum over cycles or
adders in any order, because integer addition is exact.

Fixed-point formats
-------------------

=========================  ======  ========  ========================================================
quantity                   bits    fraction  notes
=========================  ======  ========  ========================================================
H entry (I and Q)          12      8         input
y sample (I and Q)         12      8         input
noise variance ``nv``      16 u    14        input, variance of the complex noise per antenna
QR working column ``a``    20      14        per component
column norm ``n``          32 u    16
``q`` column               18      16        per component
R (unscaled)               20      14
reciprocal square root w   17 u    15        with a shift ``s``, see below
``Q^H`` stored             14      12        per component
R' stored                  16      11        R scaled by the constellation step A
``inv_nv`` stored          16 u    4         1 / nv, saturated
``beta`` stored            24 u    22        nv times A squared
z                          17      11        per real dimension
b (interference-free       17      11        saturated
residual of a node)
e (child residual)         18      11        exact, never overflows
PED                        38 u    22        saturating add kept only as a guard
corrected metric           39      22        signed
LLR                        8       2         saturated to [-127, 127]
=========================  ======  ========  ========================================================

The constellation of every dimension is the odd integers ``s = 2x - (M - 1)`` for the PAM index
``x`` in ``0 .. M-1``, with ``M`` = 2, 4, 8 or 16 for QPSK, 16-QAM, 64-QAM and 256-QAM. The unit
average energy symbol is ``A * s``. The constants are

==========  ==================  ======================
modulation  ``A_q`` (A * 2^16)  ``A2_q`` (A^2 * 2^16)
==========  ==================  ======================
QPSK        46341               32768
16-QAM      20724               6554
64-QAM      10112               1560
256-QAM     5026                386
==========  ==================  ======================

Why the PED cannot saturate
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A column of the extended channel has norm at most ``sqrt(4 * 128 + 4)``, about 22.7, so no entry
of R exceeds about 22.8 after rounding. ``A (M - 1)`` is at most 1.151, so ``|R'_ll s| < 27`` for
every legal input. With ``|b| <= 32`` the residual stays below 59, which is 121,000 in units of
``2^-11``. Its square is below ``2^34`` and eight of them stay below ``2^37``. We therefore keep 38
bits, so a saturated PED never occurs and never creates a tie.

Reciprocal square root
----------------------

``rsqrt(n)`` takes a 32-bit unsigned ``n`` with 16 fraction bits and returns a mantissa ``w``
(17 bits, 15 fraction bits, between 1 and 2) and a shift ``s`` such that
``1 / sqrt(n * 2^-16)`` is close to ``w * 2^-15 * 2^(8 - s)``. It is computed as follows.

1. If ``n = 0``, use ``n = 1``. This is the saturated result for a zero column.
2. ``t`` is the bit length of ``n`` (1 to 32) and ``s = ceil(t / 2)``.
3. ``u = floor(n / 2^(2s - 16))`` when ``2s >= 16``, else ``u = n * 2^(16 - 2s)``. Then
   ``2^14 <= u < 2^16``.
4. ``y = TABLE[floor(u / 2^9)]`` where ``TABLE[i] = floor(2^15 / sqrt((i + 0.5) / 128) + 0.5)``
   for ``i`` from 32 to 127. The table is the only generated constant table in the RTL.
5. Two Newton steps, each
   ``v = floor(y * y / 2^15)``, ``c = 3 * 2^31 - u * v``, ``y = floor(y * c / 2^32)``.
6. ``w = min(y, 2^16)``.

Two helpers use it. ``sqrt14(n, w, s) = rnd(n * w, 9 + s)`` is the square root with 14 fraction
bits, and ``scale16(a, w, s) = rnd(a * w, 5 + s)`` divides a component with 14 fraction bits by
the square root, giving 16 fraction bits.

MMSE sorted QR
--------------

The unit works on the channel of one subcarrier, ``H`` with ``Nr`` rows and ``Nt`` columns, its
noise variance ``nv`` and the job's modulation. We use a fixed layout of eight complex rows: rows 0
to 3 hold ``H`` (zero below ``Nr``) and rows 4 to 7 hold ``sigma * I`` (zero right of ``Nt``).
Zero rows change no sum, so the layout gives the same numbers as the compact ``[H; sigma I]``.

Noise
  ``(w, s) = rsqrt(4 * nv)``. Then ``sigma = sat(sqrt14(4 * nv, w, s), 20)``,
  ``inv_nv = usat(rnd(w * w, 10 + 2s), 16)`` and ``beta = usat(rnd(nv * A2_q, 8), 24)``.

Start
  ``a_j[i] = 64 * H[i][j]`` for ``i < Nr``, ``a_j[4 + j] = sigma`` (real), other rows zero,
  for every column ``j < Nt``. ``n_j = floor(sum_i (re^2 + im^2) / 2^12)`` over all rows.

Step ``k`` (0 to ``Nt - 1``)
  1. Pick the remaining column ``p`` with the smallest ``n_p``. A tie picks the lowest original
     column index. ``perm[k] = p``.
  2. ``(w, s) = rsqrt(n_p)``, ``R[k][k] = sat(sqrt14(n_p, w, s), 20)`` and
     ``q_k[i] = sat(scale16(a_p[i], w, s), 18)`` for the real and imaginary part of every row.
  3. For every remaining column ``j``, with ``c = pos(j)`` the step that later picks it:

     * ``r = sum_i conj(q_k[i]) * a_j[i]``, so ``r.re = sum (q.re a.re + q.im a.im)`` and
       ``r.im = sum (q.re a.im - q.im a.re)``, then ``R[k][c] = sat(rnd(r, 16), 20)`` per part.
     * ``a_j[i] = sat(a_j[i] - rnd(R[k][c] * q_k[i], 16), 20)`` per part, where the complex
       product is ``(rr qr - ri qi, rr qi + ri qr)``.
     * ``n_j = floor(sum_i (re^2 + im^2) / 2^12)`` over the updated ``a_j``. We recompute the norm
       instead of downdating it, because a downdated norm of a nearly dependent column loses
       most of its bits.

Store
  ``Q^H[k][i] = (sat(rnd(q_k[i].re, 4), 14), sat(-rnd(q_k[i].im, 4), 14))`` for ``k < Nt`` and
  ``i < Nr``, zero elsewhere. ``R'[k][c] = sat(rnd(R[k][c] * A_q, 19), 16)`` per part. Unused
  entries and ``perm[k]`` for ``k >= Nt`` are zero.

R' is upper triangular with a real, non-negative diagonal. The 16 stored values are the diagonal
``R'[0][0]`` to ``R'[3][3]`` at positions 0 to 3, then the off-diagonal entries in the order
(0,1), (0,2), (0,3), (1,2), (1,3), (2,3), real part first, at positions 4 to 15.

The unit is a pipeline of four column-step stages, one per ``k``, each with 16 cycles for one
matrix and its own multipliers, ahead of which a start stage forms ``sigma`` and the norms. The
stages share one pipelined ``rsqrt``. A matrix enters every 16 cycles, so up to five are in flight.
A matrix taken in cycle ``g`` is written to the store in cycle ``g + 104``. The interface document
gives ``g`` from the row beats (Jobs and banks, Channel timing). This latency is not part of any
declared figure, because the channel path does not share the vector path's schedule.

The unit's error is bounded against a floating-point QR (``numpy.linalg.qr``) of the same
extended matrix, permuted by the unit's own permutation and with a positive diagonal. For channel
entries of magnitude up to 2 and ``nv >= 2^-8``, every R' entry must lie within ``2^-8`` and every
``Q^H`` entry within ``2^-9`` of the floating-point value.

An end-of-job marker follows the job's last matrix through the pipeline in order, also when that
matrix was dropped for a framing error, so the bank turns READY only after every earlier write.

Rotation and real-value decomposition
-------------------------------------

For every stream ``k < Nt``,
``z_k = sum_{i < Nr} Q^H[k][i] * y_i`` with
``re = sum (qr yr - qi yi)`` and ``im = sum (qr yi + qi yr)`` (20 fraction bits), and then
``z_k = sat(rnd(., 9), 17)`` per part.

The real system has ``2 Nt`` rows. Row ``2k`` is the real part of stream ``k`` and row ``2k + 1``
its imaginary part, so ``z_real[2k] = z_k.re`` and ``z_real[2k+1] = z_k.im``. For ``k <= j``,

========================  ================
entry                     value
========================  ================
``Rr[2k][2j]``            ``R'[k][j].re``
``Rr[2k][2j+1]``          ``-R'[k][j].im``
``Rr[2k+1][2j]``          ``R'[k][j].im``
``Rr[2k+1][2j+1]``        ``R'[k][j].re``
========================  ================

and ``Rr`` is zero below the diagonal. On the diagonal blocks the imaginary part is zero, so
``Rr`` is upper triangular. A negated ``-2^15`` saturates to ``2^15 - 1``.

Tree search
-----------

Levels and labels
~~~~~~~~~~~~~~~~~

The tree has ``2 Nt`` levels. Level ``l`` (1 at the top) works on real row ``u(l) = 2 Nt - l``, so
level 1 is the imaginary part of the last sorted column. A node's label holds the PAM index of every
level on its path, level ``l`` in bits ``31 - 4(l-1)`` down to ``28 - 4(l-1)``, and zero below its
own level. All nodes of one level therefore compare as plain 32-bit numbers, and the order is
lexicographic from the top.

The key of a node is ``(PED, label)``, compared on the PED first. Labels of one level are
distinct, so the key is a total order. Every list is sorted ascending by key and the best node
comes first.

Child order
~~~~~~~~~~~

For a node with interference-free residual ``b`` at row ``u`` with ``rho = Rr[u][u] >= 0``, the
children are taken in the order below. We use the signs of residuals only, never a comparison of
magnitudes.

* If ``rho = 0``, every child has the same residual and the order is ``0, 1, ..., M-1``.
* Otherwise ``i0`` is the number of midpoints ``m = 2j + 2 - M`` (``j`` from 0 to ``M-2``) with
  ``b - rho * m > 0``. An exact midpoint therefore picks the lower point.
* ``up = (b - rho * s(i0) > 0)``. A zero residual steps down first.
* The order is ``i0`` then, alternately, the next index above and the next index below
  ``i0``, starting above when ``up`` and below otherwise. When one side runs out, the rest of the
  other side follows in order.

This order is exactly ascending in ``e^2``, and equal ``e^2`` appear with the lower index first
(an exact midpoint, a zero residual or ``rho = 0``). A group of children of one parent is
therefore sorted by key, which the merge needs.

Child counts
~~~~~~~~~~~~

Level 1 keeps ``S_1 = min(K, M)`` nodes. A parent at level ``l >= 2`` expands its first ``C_l``
children. The list of level ``l`` holds ``S_l = min(K, S_(l-1) * C_l)`` nodes.

==========  =======================
modulation  ``C_l`` for l = 2 .. 8
==========  =======================
QPSK        2
16-QAM      4
64-QAM      4
256-QAM     4
==========  =======================

Node arithmetic
~~~~~~~~~~~~~~~

A child with index ``x`` of a parent ``(PED_p, label_p, b_p)`` at level ``l`` has

* ``e = b_p - rho * s(x)`` (exact, 18 bits),
* ``PED = min(PED_p + e^2, 2^38 - 1)``,
* ``label = label_p`` with ``x`` in the field of level ``l``,
* ``b = sat(z_real[u - 1] - sum_{v >= u} Rr[u - 1][v] * s_v, 17)`` over the whole path including
  ``x``, for ``l < 2 Nt``, and zero at the last level.

The root level uses ``PED_p = 0`` and ``b_p = z_real[2 Nt - 1]``. The list of a level is every
child of every parent of the level, sorted by key and cut to ``S_l`` entries. Because the key is a
total order, the list does not depend on the order in which parents are issued.

Candidates and LLRs
-------------------

The final list (level ``2 Nt``) holds ``S_(2Nt)`` candidates. For each candidate and level, the
index ``x`` belongs to sorted column ``k = floor(u / 2)`` and dimension ``u mod 2`` (0 is I, 1 is
Q), and so to original stream ``perm[k]``.

Bias
  The extended system adds ``sigma^2 ||A s||^2`` to every PED. We remove it:
  ``m = PED - beta * sum s^2`` over all ``2 Nt`` levels (signed).

Gray labels
  A dimension with ``B = log2(M)`` bits carries ``g = x xor (x >> 1)``. Lane ``q`` of a stream,
  for ``q < B``, is bit ``B - 1 - q`` of the I dimension's ``g``, and lane ``B + q`` is bit
  ``B - 1 - q`` of the Q dimension's ``g``. Lanes from ``2B`` to 7 are zero.

Max-log LLR
  For each lane, ``M0`` and ``M1`` are the smallest ``m`` over the candidates whose bit is 0 and
  1. With both present, ``L = clamp(rnd((M1 - M0) * inv_nv, 24 + llr_shift), -127, 127)``. The
  LLR is ``L``, except that a zero ``L`` becomes +1 when ``M1 > M0`` and -1 when ``M1 < M0``.
  Where no candidate has bit 1, ``LLR = +llr_clip``, and where none has bit 0,
  ``LLR = -llr_clip``. A positive LLR favours bit 0.

  We keep the sign of a small difference because the hard decision downstream is the sign of the
  LLR. Rounding it to zero lost the decision on about 0.6% of 2x2 16-QAM vectors at 20 dB. Only
  an exact tie (``M1 = M0``) gives zero.

After the bias is removed the list is no longer sorted, so the LLR unit searches the minimum on
each side instead of taking the first differing candidate.

A vector whose subcarrier was not loaded in its job gets 32 zero LLRs and the error flag.

Search core
-----------

A core has two slots. Slot A issues on even cycles and slot B on odd ones, counting advance cycles
from reset. Both share one loop of six stages.

=======  ======================================================================================
stage    work
=======  ======================================================================================
select   next parent, from the partial list (early issue) or the frozen list; row values of the
         level from the slot's context
slice    the residuals at every point and midpoint, the child order, the ``C_l`` residuals
square   ``e^2`` with one multiply, and the parent part of the next level's interference
add      ``PED_p + e^2`` and each child's ``b``
compare  every list entry against every child on the key
merge    new ranks, one-hot selection and the write of the slot's list
=======  ======================================================================================

A parent issued in cycle ``t`` writes its slot's list at the end of ``t + 5`` and the select of
``t + 6`` sees it, so the loop takes three slot cycles. Every stage carries its slot, its
context buffer and a first-of-level flag. The first group of a level merges into an empty list.

Partial-sort-bypass
~~~~~~~~~~~~~~~~~~~

Let ``T`` be the slot cycle in which the last parent of level ``l`` is issued. In slot cycle
``T + j`` (``j`` = 1 or 2) the parents issued at ``T + j - 3`` and earlier have merged, so
``m = 3 - j`` groups of ``C_l`` children are still missing. An entry of rank ``r`` (1 is best) in
the partial list then survives for certain when ``r + m C_l <= S_l``.

* In ``T + 1`` we issue the best entry when ``S_l >= 1 + 2 C_l``.
* In ``T + 2`` we issue the best entry of rank at most ``S_l - C_l`` that was not issued in
  ``T + 1``, when ``S_l >= e_1 + 1 + C_l``, where ``e_1`` is 1 if ``T + 1`` issued.
* From ``T + 3`` the final list of level ``l`` is frozen and the rest is issued in rank order,
  skipping the labels of the early parents. Those labels sit in a side register, because the
  merge rewrites the list in the same cycle.

Whether an early issue happens depends only on ``(S_l, C_l)``, never on data, so the schedule is
fixed. The frozen list of the last level goes to the candidate store while the slot already issues
the next vector's level 2 from its other context buffer. The P formula in the interface document
follows from this schedule.

Merge
~~~~~

The merge unit takes the slot's list (up to 12 entries, sorted) and one group (up to 4 children,
sorted). Each list entry's new rank is its old rank plus the number of children ahead of it, and
each child's new rank its own rank plus the number of list entries ahead of it. Entries whose new
rank reaches ``min(K, list + group)`` fall off. Keys are unique, so no rank is taken twice. The
compare stage makes all 48 comparisons and the merge stage turns ranks into one-hot selects.

LLR unit
~~~~~~~~

The unit takes one stream (eight lanes) per cycle, so a vector uses it for ``Nt`` cycles. When a
list arrives we compare every pair of corrected metrics once (66 comparisons for 12 candidates).
Each lane then picks the minimum on each bit value with a one-hot select, which is shallower than
a tree of compare-selects and gives the same value.

The difference of the two minima is 41 bits wide. As a subtract of its own it filled a whole
stage, and both partial products of the scaling shared the next one, so we split the difference at
bit 20. The low half and its borrow are formed right after the selects, the high half and the low
partial product (20 x 16) in the next stage, and the high partial product (21 x 16) in the stage
after. The two partial products are added in the following stage, and the last one rounds and
saturates. The number of stages is unchanged.
