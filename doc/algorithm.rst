Arithmetic specification
========================

This document fixes every value that the block computes, bit for bit. The RTL and the
fixed-point model in ``dv/model`` both follow it, and the RTL's LLRs must equal the
model's. The algorithms follow "Performance and ASIC Designs of the K-best LSD and LMMSE
Detectors for LTE Downlink" (sections 2 and 4): the MMSE-extended real-valued model, PED
accumulation over the R-rotated tree, insertion sorting of survivors, list max-log LLRs
with clipping, approximate LMMSE LLRs from post-detection SINR, and Newton-Raphson
reciprocals. Word lengths started from the paper's figures and are set by the accuracy
study (``make accuracy``).

Notation
--------

All quantities are integers. Complex values are pairs of integers, and an operation on a
complex value applies to the real and imaginary parts separately unless it says otherwise.

================== =====================================================================
Notation           Meaning
================== =====================================================================
``x >> s``         Arithmetic shift right, rounding towards minus infinity
``rnd(x, s)``      ``(x + 2^(s-1)) >> s`` for s > 0, and x for s = 0 (round half up)
``rsh(x, s)``      ``rnd(x, s)`` for s >= 0, and ``x * 2^(-s)`` for s < 0
``sat_W(x)``       x clamped to the signed W-bit range [-2^(W-1), 2^(W-1) - 1]
``usat_W(x)``      x clamped to [0, 2^W - 1]
``lz(v)``          floor(log2 v) for v > 0, the position of the leading one
================== =====================================================================

Products and sums are exact unless a rounding or saturation is written. L is the job's
number of layers, Q its bits per symbol, Mr = 2^(Q/2) its PAM levels per axis, and Es its
lattice symbol energy (2, 10 and 42 for QPSK, 16-QAM and 64-QAM). Symbols are on the
odd-integer lattice, so each axis takes the levels ``s_m = 2m - (Mr - 1)`` for
``m = 0 .. Mr-1``.

Ingest and normalization
------------------------

For each group, ingest takes the raw channel H (16-bit components) and the descriptor's
sigma (20 bits, 4 fraction bits).

Shared exponent
~~~~~~~~~~~~~~~

``mH`` is the largest magnitude of any real or imaginary component of H (the magnitude of
-32768 is 32768). ``mS = sigma >> 4``. With ``m = max(mH, mS)``, the exponent is
``e = 15`` when m is zero, and ``e = 15 - lz(m)`` otherwise, which lies in 0 to 15 and
places ``m * 2^e`` in [2^15, 2^16). The exponent counts both H and sigma, so that the
scaled H, sigma_e and y fit their words in a deep fade as well as at high SNR.

Channel and sigma scaling
~~~~~~~~~~~~~~~~~~~~~~~~~

The modulation constant KM is 46341, 41449 and 40450 for QPSK, 16-QAM and 64-QAM (the
mantissa of 1/sqrt(Es) times 2^16), and its companion shift ``ms`` is 0, 1 and 2.

* ``Hc = rnd((H * 2^e) * KM, 18)`` for every component. ``|Hc|`` is below 2^14.
* ``sigma_e = rnd((sigma * 2^e) * KM, 16)``, unsigned and below 2^20 (20 bits). Because
  ``sigma * 2^e`` is below 2^20, sigma_e is at most 741,455 (QPSK, e = 0, sigma 2^20 - 1).

The scale of Hc is ``c = 2^(e-2) * KM / 2^16``, which equals ``2^(e-2+ms) / sqrt(Es)`` up
to the rounding of KM. sigma_e has 6 fraction bits on that scale, so ``sigma_e / 64`` is
``c * sigma / 16`` up to the rounding, and every unit that uses sigma_e takes it in this
form.

Group flags from ingest
~~~~~~~~~~~~~~~~~~~~~~~

* SIGMA_ZERO when ``sigma_e`` is 0 (this includes a sigma of zero).
* ZERO_LAYER for layer l when every component of column l of the raw H is zero.
* The input saturation count adds one for every raw H or y component equal to -32768 or
  32767 (INPUT_SAT), and one for every y component that saturates in the RE issue
  (Y_OVERFLOW), so a component can count twice. The status word carries ``usat_8`` of the
  sum.

RE scaling
~~~~~~~~~~

Each received component is scaled when its RE is issued:
``yq = sat_YW(y * 2^(e + ms))``, where YW is 21 in the handset and 22 in the CPE (2
fraction bits and 4 or 5 guard bits above the full scale 2^14 of Hc). A component whose
value changes in the saturation is a y overflow. yq is in units of 2^-2 of Hc's scale, and
on the lattice ``yq ~ 4 * (Hc x + n)``.

Sorted MMSE-extended QRD
------------------------

Working matrix
~~~~~~~~~~~~~~

The QRD runs on the complex matrix A with NR + L rows and L + NR columns. It takes
``|Hc|`` below 2^14 and sigma_e of at most 741,455, as ingest produces them, and ignores
the channel columns at and beyond L. Every entry of A is a 21-bit complex value with three
more fraction bits than Hc. The extra bits hold the rounding error of the chained
rotations below the output words. The extension value is ``sx = rnd(sigma_e, 3)``, in the
units of A. It is at most 92,682 and fits 17 bits unsigned. The QRD is not specified for
a larger sigma_e, which ingest never gives.

Rows 0 to NR-1 hold ``8 Hc`` in the first L columns. Row NR + l holds sx in column l and
zero elsewhere. The last NR columns start as the identity on the first NR rows, with 1.0
represented as 2^19, and zero on the extension rows. A sigma_e whose sx is 0, a sigma_e of
zero included, is the same computation with zero extension rows.

Column norms start as ``N[l] = sum over rows r of (Re A[r][l]^2 + Im A[r][l]^2)``, which is
``64 (sum over r < NR of |Hc[r][l]|^2) + sx^2``, exact and unsigned (42 bits).

Column steps
~~~~~~~~~~~~

For ``j = 0 .. L-1``:

1. The pivot ``p_j`` is the remaining column with the smallest N, ties going to the lowest
   column index.
2. The active rows are rows j to NR-1 and rows NR + p_i for i <= j, in ascending row index
   order. There are exactly NR + 1 of them.
3. Phase level: every active row r is vectored on its pivot entry ``(Re A[r][p_j],
   Im A[r][p_j])``. The magnitude becomes the entry's real part and the imaginary part is
   set to zero. Every other column c of the row that is still in use (the remaining H
   columns other than p_j and the NR identity columns) is rotated as the pair
   ``(Re A[r][c], Im A[r][c])``.
4. Tree levels: the list S starts as the active rows. While S has more than one row, its
   rows are paired in order (S0 with S1, S2 with S3, and so on, an odd last row passing
   unchanged). For a pair (a, b) the vectoring input is ``(Re A[a][p_j], Re A[b][p_j])``,
   A[a][p_j] becomes (magnitude, 0) and A[b][p_j] becomes (0, 0). Every other column c in
   use is rotated twice with the same directions, as the pairs
   ``(Re A[a][c], Re A[b][c])`` and ``(Im A[a][c], Im A[b][c])``, the first result going
   to row a and the second to row b. The first row of each pair survives into the next S.
   The handset needs three levels and the CPE four.
5. The surviving row is row j. The norms of the remaining columns c other than p_j are
   downdated to ``max(0, N[c] - (Re A[j][c]^2 + Im A[j][c]^2))``, and p_j leaves the
   remaining columns.

Outputs, for ``j, i < L``:

* ``perm[j] = p_j``, and for ``j >= L`` up to the build's maximum, ``perm[j] = j``.
* ``R[j][j] = rnd(Re A[j][p_j], 3)``, which is never negative.
  ``R[j][i] = rnd(A[j][p_i], 3)`` for i > j, and zero below the diagonal. R is 18 bits.
* ``Q1H[j][q] = rnd(A[j][L + q], 3)`` for q < NR, 18 bits with 16 fraction bits.
* RANK_DEFICIENT when any ``R[j][j]`` is below 64, with one fault event per group raised
  before the group's result is passed on.
* Entries of R outside its first L rows and columns, and rows of Q1H at and beyond L,
  are zero.

Columns already taken as pivots are zero in every active row, so rotating them too
leaves the result unchanged.

For sx above zero and every R[j][j] above zero the result is orthonormal within
``max |Q1H Q1H^H 2^-32 + (sx / 8)^2 R^-H R^-1 - I| <= 2^-8 + 2 NR / (sx / 8)`` over the
L x L entries.

The QRD passes the group's 20-bit sigma_e on unchanged to the selector and the R
inversion, which use it and not sx.

CORDIC operation
~~~~~~~~~~~~~~~~

A vectoring input (x, y) and its rotation pairs (u, v) are 21-bit values. Each is shifted
left by 3 into a 25-bit lane (X, Y, U, V). If X is negative, X, Y and every U and V are
negated. Then for ``i = 0 .. 15``, using the values from before the step:

* if ``Y >= 0``: ``X += Y >> i``, ``Y -= X >> i``, and every pair ``U += V >> i``,
  ``V -= U >> i``;
* otherwise: ``X -= Y >> i``, ``Y += X >> i``, and every pair ``U -= V >> i``,
  ``V += U >> i``.

The outputs are ``sat_21(rnd(X * 39797, 19))`` for the magnitude and the same for every U
and V (39797 is 2^16 times the inverse CORDIC gain of 16 iterations). The final Y is
discarded. Each micro-rotation is one pipeline stage in the RTL, and a lane value never
leaves 25 bits because every column of A is bounded by its norm, which is below 2^19.1.

Detector selection
------------------

The selector works on the R diagonal of the L layers and on the 20-bit sigma_e.

``Lg(v)`` is a base-2 logarithm in eighths: ``Lg(0) = 0`` and, for v > 0 with
``P = lz(v)``, ``f = ((v * 8) >> P) - 8`` and ``Lg(v) = 8 P + T[f]`` with
``T = [0, 1, 3, 4, 5, 6, 6, 7]``.

* ``rmax`` and ``rmin`` are the largest and smallest ``R[j][j]``.
* Spread ``S = 255`` if rmin is 0, and ``min(255, Lg(rmax) - Lg(rmin))`` otherwise.
* Margin bucket: 7 if sigma_e is 0, 0 if rmin is 0, and otherwise
  ``clamp((Lg(rmin) + 48 - Lg(sigma_e)) >> 3, 0, 7)``, where the signed difference is
  shifted arithmetically. The 48 takes out the 6 fraction bits of sigma_e (8 per bit), so
  a sigma_e that is a whole number of Hc units falls in the bucket of
  ``(Lg(rmin) - Lg(sigma_e / 64)) >> 3``.
* In automatic mode the group is K-best when ``S`` is above the threshold byte of the job's
  bank, the group's modulation and the bucket, and LMMSE otherwise. The modes force LMMSE
  and force K-best ignore the table.

Reciprocal
----------

``recip(v)`` returns a mantissa z (17 bits, 16 fraction bits), an exponent P and a
saturation flag for an unsigned v of up to 40 bits, with ``1/v ~ z * 2^-(16+P)``.

1. If v is 0: z = 131071, P = 0 and the flag is set.
2. ``P = lz(v)``. The mantissa ``mq = (v * 2^15) >> P`` lies in [2^15, 2^16).
3. The seed is ``z = SEED[(mq >> 11) & 15]`` with SEED[i] = round(2^16 / (1 + (2i+1)/32)):
   63550, 59919, 56680, 53773, 51150, 48771, 46603, 44620, 42799, 41121, 39569, 38130,
   36792, 35545, 34380, 33288.
4. Two Newton-Raphson iterations, each: ``t = (mq * z) >> 15``, ``d = 2^17 - t``,
   ``z = rnd(z * d, 16)``.

The result is within 2^-15 of ``2^31 / mq``, so within 2^-14 of 1/v in relative terms.

R inversion and group parameters
--------------------------------

Every group that is not MALFORMED gets its parameters here. Write ``(z_j, P_j)`` for
``recip(R[j][j])``, taking ``P_j = 0`` when it saturates. RECIP_SAT is set when any
reciprocal of the group that the group uses saturates: the diagonal and scale reciprocals
of an LMMSE group, and the scale reciprocal of a K-best group.

LMMSE groups
~~~~~~~~~~~~

Reference exponent: ``vref = max(sigma_e >> 6, rmin >> 3)`` and ``pR = lz(vref)``, or 0
when vref is 0. The inverse is held as ``Rinv * 2^(pR+20)`` in 22-bit words. Because every
entry of the inverse of the extended R is at most ``8 / sx``, the words only saturate when
``sigma_e / 64`` is below rmin/8 and the channel is badly conditioned, and such groups are
the ones the selector sends to the K-best path.

* Diagonal: ``Rinv[j][j] = usat_21(rsh(z_j, P_j - pR - 4))``, or ``2^21 - 1`` when the
  reciprocal saturated. The imaginary part is zero.
* Back substitution, for each column j and for ``i = j-1`` down to 0:
  ``acc = sum over k = i+1 .. j of R[i][k] * Rinv[k][j]`` (complex, exact),
  ``a = sat_22(rnd(acc, P_i))`` and ``Rinv[i][j] = sat_22(rnd(-a * z_i, 16))``.
* Filter: ``F[k][q] = sat_18(rnd(sum over m = k .. L-1 of Rinv[k][m] * Q1H[m][q], 19))``,
  so F is ``W^H = Rinv Q1^H`` scaled by ``2^(pR+17)``.
* MVE shift: ``pR + 9``.
* Bias: ``n_k = sum over m of (Re Rinv[k][m]^2 + Im Rinv[k][m]^2)``,
  ``t_k = rnd(n_k, 24)``, ``sf = rnd(sigma_e * 2^10, pR)``, ``s2 = rnd(sf * sf, 16)``,
  and ``mse_k = clamp(rnd(s2 * t_k, 16), 1, 2^16 - 1)`` when sigma_e is above zero, or 0
  when it is zero. ``beta_k = 2^16 - mse_k`` (16 fraction bits). The clamp keeps the scale
  reciprocal of a layer with a very high or very low SINR from saturating.
* Scale: ``recip(Es * beta_k * mse_k)`` gives ``(z, P)``; the layer's scale is z and its
  scale shift ``P - 10``. A saturated reciprocal gives z = 131071 and shift -10.

K-best groups
~~~~~~~~~~~~~

* Filter ``F[j][q] = Q1H[j][q]`` and MVE shift 20, which gives z in units of a quarter of
  Hc's scale.
* Tree matrix ``Rt[i][k] = sat_16(rnd(R[i][k], 2))``. Its diagonal is real, so
  ``Im Rt[i][i]`` is zero.
* PED shift ``sP = max(0, 2 lz(sigma_e) - 22)``, or 0 when sigma_e is 0. It lies in 0 to
  16 because sigma_e is below 2^20.
* ``s2 = rnd(sigma_e^2, 6)``, unsigned and below 2^34, so ``Es * s2`` fits the 40 bits of
  the reciprocal's input.
* Scale: ``recip(Es * s2)`` gives ``(z, P)``; every layer gets scale z and scale shift
  ``P + 2 - sP``, and the list LLR unit uses those of layer 0. An s2 of zero saturates the
  reciprocal.

The output gain is part of neither scale.

Matrix-vector engine
--------------------

For every RE and row ``k < L``: ``acc = sum over q < NR of F[k][q] * yq[q]`` (complex,
exact) and ``x[k] = rnd(acc, shift)`` with the group's MVE shift. An LMMSE group
saturates x to 16 bits (10 fraction bits, lattice units); a K-best group saturates it to
20 bits.

LMMSE LLRs
----------

For sorted layer j with ``beta = beta_j``, and each axis of ``x[j]``:

1. ``b_m = rnd(beta * s_m, 6)`` for every level m.
2. ``a_m = |x - b_m|``.
3. For each axis bit t: ``a0`` is the smallest ``a_m`` over levels whose axis label has bit t
   clear, and ``a1`` over levels with it set.
4. ``D = (a1 - a0) * (a1 + a0)``, ``Dr = rnd(D, 10)``, and the internal LLR is
   ``sat_24(rsh(Dr * z_j, shift_j))`` with the layer's scale and scale shift.

Symbol bit b takes the LLR of the axis and axis bit that the bit map names. LMMSE LLRs are
never missing a hypothesis. Internal LLRs have 4 fraction bits. Both LLR units give zero,
not missing, for layers at and beyond L and for bits at and beyond Q.

K-best search
-------------

The tree has 2L real levels. Coordinate ``2j`` is the real part and ``2j+1`` the imaginary
part of sorted layer j, and the search runs from coordinate ``2L-1`` down to 0. The real
matrix is built from Rt: for ``i, k < L``, ``Rr[2i][2k] = Re Rt[i][k]``,
``Rr[2i][2k+1] = -Im Rt[i][k]``, ``Rr[2i+1][2k] = Im Rt[i][k]`` and
``Rr[2i+1][2k+1] = Re Rt[i][k]``. zr is the real vector of x in the same order.

The first level has one parent, with PED 0 and rank 0. At level ``c``, for every parent:

1. ``b = zr[c] - sum over d > c of Rr[c][d] * s_d``, with the parent's decided levels s_d,
   exact. The diagonal entry ``r = Rr[c][c]`` is never negative.
2. The children are the Mr levels in Schnorr-Euchner order: ascending ``|b - r * s|``, and
   on equal distance the lower level first. The order is decided with exact integer
   compares.
3. A child's PED is ``usat_20(parent PED + rnd((b - r s)^2, sP))``.
4. Only the first ``min(K, Mr)`` children of each parent enter the expanded set.

Each candidate has the key (PED, parent rank, SE rank). When the expanded set has more than
K candidates, the survivors are the K smallest keys, listed in ascending key order. When it
has K or fewer, every candidate survives, listed in ascending (parent rank, SE rank)
order, and the sorter is skipped. A survivor's rank at the next level is its position in
this list.

Levels of a sorted layer whose original layer is ZERO_LAYER keep exactly one child per
parent, the first in SE order, with PED unchanged, in parent order.

List LLRs
---------

The final list holds up to K candidates. For sorted layer j and symbol bit b with bit map
entry (axis, t), a candidate's bit is bit t of the axis label of its level at coordinate
``2j + axis``. ``d0`` and ``d1`` are the smallest PEDs over candidates whose bit is 0 and
1. When both exist, the internal LLR is ``sat_24(rsh((d1 - d0) * z, shift))`` with the
group's K-best scale and shift, and the hypothesis is not missing. When one is absent, the
LLR is flagged missing and its value is +1 if only bit 0 occurs and -1 if only bit 1
occurs.

Output packer
-------------

For original layer l the sorted layer is the j with ``perm[j] = l``. Each LLR v of the
group becomes:

1. 0 when layer l is ZERO_LAYER.
2. Otherwise, when the hypothesis is missing, ``+clip`` if v is positive and ``-clip``
   if not.
3. Otherwise ``g = rnd(v * gain, 12)`` clamped to [-clip, +clip]. A value changed by the
   clamp counts as a saturated LLR.

The gain is applied once, here. The LLR saturation count is ``usat_12`` of the group's
LLRs changed by the clamp in step 3 (a missing hypothesis forced to the clip is not
counted), and LLR_SAT is set when it is non-zero.
