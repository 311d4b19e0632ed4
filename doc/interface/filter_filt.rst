Filter and record
~~~~~~~~~~~~~~~~~

``mtr_filt`` takes the L^-1 beats of a group from ``mtr_ldl``, forms the
upper triangle of A^-1 = L^-H D^-1 L^-1, multiplies it by H^H read back from
the H buffer, quantizes the result and writes the group's record to
``mtr_cmem``. The same steps build the MMSE equalizer and the ZF precoder. The header carries the gain and the error variance of the filter
that was actually built, including the effect of a floored pivot.

Three stages work on consecutive groups at once: the inverse (about 200
cycles), the filter product on 64 complex multipliers (256 cycles) and the
record output (256 cycles of coefficients, then about 14 for the header). A
new group is taken at most every 300 cycles. Groups leave in the order they
arrived and no stage waits on a condition of one tenant.

Below, L is the group's layer count, indices run over 0 to ``LAY``-1, and
every operation is on integers. "round(x >> s)" is round half up, (x + 2^(s-1))
>>> s for s > 0, and bitlen(x) is the number of bits of x > 0 without leading
zeros (bitlen(0) = 0). From the boundary we use, per row k, M[k][c] =
``ldl_flt_linv`` (Q5.18, c < k), r_k = ``ldl_flt_dinv_mant``, e_k =
``ldl_flt_dinv_exp`` and delta_k = ``ldl_flt_delta``, and per group E =
``ldl_flt_exp`` and rho = ``ldl_flt_rho``. The unit diagonal is M[k][k] =
2^18, and M[k][c] = 0 for c > k.

Inverse
^^^^^^^

1. Alignment. e_min = min over k < L of e_k. For k < L,
   q_k = round(r_k >> (e_k - e_min)) (no rounding when the shift is zero),
   and q_k = 0 for k >= L. q_k is at most 2^23.
2. Scaled rows. For every k and c,
   P[k][c] = sat24(round(q_k M[k][c] >> 23)) on I and Q separately.
3. Products. For i <= j, C[i][j] = sum over k of P[k][j] conj(M[k][i]),
   exact (53 bits). The imaginary part of C[i][i] is replaced by zero.
4. Block exponent. c_max = max over i < L of C[i][i], bB = bitlen(c_max) and
   sB = max(bB - 23, 0).
5. Mantissas. U[i][j] = sat24(round(C[i][j] >> sB)) on I and Q (no rounding
   when sB = 0), for i <= j. U[i][j] = 0 when i >= L or j >= L.

A^-1 in the normalized scale of the boundary is U x 2^b with
b = sB - 14 - e_min, and for j < i we read U[i][j] = conj(U[j][i]). Because
A^-1 is positive definite, every entry is bounded by the largest diagonal
entry, so no off-diagonal mantissa saturates except by rounding.

Filter product
^^^^^^^^^^^^^^

Row a of the H buffer slot of the group holds the masked H[a][l] (16-bit I
and Q). For every layer k and antenna a,

   F[k][a] = sum over j of U[k][j] conj(H[a][j])

exact, 45 bits per part. F is zero for k >= L and for masked antennas. The
filter the array needs is W = A^-1 H^H = F x 2^(b - E) per LSB of y.

Coefficients
^^^^^^^^^^^^

With f_max = max over k and a of max(|Re F[k][a]|, |Im F[k][a]|),
bF = bitlen(f_max) and c = b - E + 12 = sB - e_min - E - 2, the record shift
and coefficients are

* shift = min(max(11 - bF - c, 0), 63),
* z = min(max(shift + c, -46), 12),
* w[k][a] = sat12(F[k][a] << z) for z >= 0, and
  sat12(round(F[k][a] >> -z)) for z < 0, on I and Q separately.

When the shift is not clamped, the largest |I| or |Q| mantissa of the group
lies in [1024, 2047] (2048 after rounding saturates to 2047). The array then
computes x_k = sat16(round(sum over a of w[k][a] y[a] >> shift)), which is
W y in Q3.12.

Gain and error variance
^^^^^^^^^^^^^^^^^^^^^^^

With R = diag(rho + delta_j) and B = (G + R)^-1 the inverse actually
factored, the output of layer k is x_k = mu_k s_k + e_k for unit-energy
symbols, where

* mu_k = 1 - (rho + delta_k) B[k][k],
* v_k = rho ||w_k||^2 + sum over j != k of |B[k][j]|^2 (rho + delta_j)^2.

The first term of v_k is the noise through row k of the filter as written
to the record, and the second is the interference left by the regularized
inverse. Both are sums of non-negative terms, so no precision is lost to
cancellation even when v_k is many orders of magnitude below one. The gain comes from the
inverse stage and the noise term from the record output stage, in fixed
point as follows.

Gain. For every layer k < L:

1. tau_k = (rho + delta_k) U[k][k], exact (the sum has 25 bits).
2. Let sc32(x, s) = x << s for s >= 0 and round(x >> -s) for s < 0, with s
   first clamped to [-63, 41] and the result clamped to [0, 2^40 - 1]. Then
   T_k = min(sc32(tau_k, b + 10), 2^33 - 1), which is (rho + delta_k)
   B[k][k] in Q.32.
3. mu field: min(max(round((2^32 - T_k) >> 17), 0), 65535), the shift being
   arithmetic.

Interference. For every layer k < L:

1. g_j = min(rho + delta_j, 2^24 - 1) for every j. The limit is reached
   only for a pivot far below zero.
2. X[k][j] = U[k][j] g_j on I and Q separately, exact (48 bits), for every
   j != k, with row k read as in the inverse step (U[k][j] = conj(U[j][k])
   for j < k). X[k][j] is zero for j >= L.
3. m_k = max over j != k of max(|Re X[k][j]|, |Im X[k][j]|),
   bX_k = bitlen(m_k) and sX_k = max(bX_k - 26, 0). For L = 1 every X[k][j]
   is zero, so sX_k = 0 and Q_k = 0.
4. X'[k][j] = round(X[k][j] >> sX_k) on I and Q (no rounding when
   sX_k = 0), so every part lies in [-2^26, 2^26].
5. Q_k = sum over j != k of Re(X'[k][j])^2 + Im(X'[k][j])^2, exact (below
   2^57).

The interference of layer k is Q_k x 2^(2 sX_k + 2b - 44). The rounding in
step 4 changes Q_k by less than 2^-23 of its value whenever Q_k > 0.

Noise. For every layer k < L, with w[k][a] the 12-bit coefficients written
to the record (both parts as signed integers):

1. S_k = sum over a of Re(w[k][a])^2 + Im(w[k][a])^2, exact (at most
   2^29).
2. N_k = rho S_k, exact (below 2^52).

The filter value of a coefficient is w x 2^-(shift + 12) per LSB of y and
rho stands for rho x 2^(E - 22) in LSB^2 of y, so the noise of layer k is
N_k x 2^(E - 46 - 2 shift).

Sum. The variance is formed in Q.64. Let sc64(x, s) = x << s for s >= 0
and round(x >> -s) for s < 0, with s first clamped to [-64, 72] and the
result clamped to 2^72 - 1 (the clamp on s does not change the result for
x below 2^57). Then

   V_k = min(sc64(N_k, E + 18 - 2 shift) + sc64(Q_k, 2 sX_k + 2b + 20),
   2^72 - 1)

with the record shift of the coefficient step. For k >= L the mu and v
fields are zero and V_k takes no part below.

Variance exponent
^^^^^^^^^^^^^^^^^

With V_max = max over k < L of V_k and bV = bitlen(V_max):

* V_max = 0: vexp = 0 and every v field is zero.
* Otherwise vexp = bV - 64, and the v field of layer k is
  min(round(V_k >> (bV - 16)), 65535) when bV > 16 and V_k << (16 - bV)
  when bV <= 16.

So v_k = v x 2^(vexp - 16), the largest v field lies in [2^15, 2^16), and
vexp lies in [-63, 8].

ZF precoder
^^^^^^^^^^^

A group of kind ``KIND_ZF`` runs the same inverse and filter product, with
alpha in place of rho (see ZF regularization). The precoder is
P = conj(H) (A^-1)^T with A = G + alpha I, and its entry P[a][k] equals
W[k][a], so F already holds the precoder transposed as the record stores it
(coefficient [layer k][antenna a] = P[a][k]). Only the coefficient step
differs. The gain and interference terms of the inverse stage are computed
but not used.

The precoder is scaled so that the squared Frobenius norm of the group's
precoder equals the tenant's ``csr_cfg_zf_power`` as sampled at the start
of the EST job, written Pw below. It arrives on ``ldl_flt_zf_power``, so
alpha and the normalization of one group always use the same value.

Norm. The product stage accumulates the norm while it computes F. With
t = E - b + 24 and sN = max(floor(t / 2) - 20, 0):

1. Fn[k][a] = sat22(round(F[k][a] >> sN)) on I and Q (no rounding when
   sN = 0).
2. NF = sum over k and a of Re(Fn[k][a])^2 + Im(Fn[k][a])^2, exact (below
   2^54).

Because F F^H = U G U is bounded by 2^(E-b) U, every part of F is below
about 2^((E - b + 23) / 2), so the parts of Fn stay below about 2^21 and
the saturation only guards against rounding in U.

Gain. With (m1, q1) = ``mtr_rsqrt`` of NF (``IN_W`` = 54) and
(m2, q2) = ``mtr_rsqrt`` of Pw (``IN_W`` = 32):

3. s = round((Pw x m2) >> 2 q2) (no rounding when q2 = 0), which is
   sqrt(Pw) x 2^(23 - q2).
4. gm = round((s x m1) >> 23), at most 25 bits.

The gain sqrt(Pw / ||F||^2) is then gm x 2^(q2 - q1 - sN - 23). NF = 0 or
Pw = 0 gives gm = 0 and an all-zero precoder.

Coefficients. With bF = bitlen(f_max) as in the coefficient step,
sF = max(bF - 23, 0) and bg = bitlen(gm):

5. Fr[k][a] = round(F[k][a] >> sF) on I and Q (no rounding when sF = 0).
6. shift = min(max(46 - bF - bg - q2 + q1 + sN, 0), 63).
7. z = min(max(shift + sF + q2 - q1 - sN - 35, -52), 12).
8. w[k][a] = sat12((Fr[k][a] x gm) << z) for z >= 0 and
   sat12(round((Fr[k][a] x gm) >> -z)) for z < 0, on I and Q separately,
   the product being exact (at most 50 bits).

When the shift is not clamped, the largest |I| or |Q| mantissa lies in
[512, 2047].

Output format. The array runs a ZF record in its 64 x 16 mode and computes,
on I and Q separately,

   out[a] = sat16(round(sum over k of w[k][a] s[k] >> shift))

with the layer samples s[k] in Q3.12 (a unit-energy symbol has magnitude
2^12). A coefficient then stands for w x 2^(12 - shift) LSB of the antenna
sample per unit symbol, and for independent unit-energy layer symbols the
sum over a of the mean power of out[a] is Pw in LSB^2 of the antenna
sample, before ``mtr_dlout`` applies its gain.

Timing. NF is complete with the last entry of F, and the gain is ready
within 20 cycles of it. The output stage is unchanged, so a ZF group keeps
the interval of 300 cycles.

Header and record
^^^^^^^^^^^^^^^^^

The header (layout in the cmem section) of an MMSE record, which is also the
record of an AUTO group built as MMSE, gets kind
``KIND_MMSE``, the shift, L, the floor bit (``ldl_flt_floor``), vexp, side
slot zero and the mu and v fields. A ZF record gets kind ``KIND_ZF``, its
shift, L and the floor bit, with vexp, side slot and every mu and v field
zero. The coefficient words carry w[k][a] at index n = k x ``ANT`` + a.
Group g of the job is written to ``ldl_flt_base`` + ``REC_WORDS`` x g + word,
one write per word. Words 1 to ``REC_CWORDS`` go first in order and the
header (word 0) goes last, because the noise term needs every coefficient of
the group. No reader takes a record before its EST job is done.

ADMM record and AUTO choice
^^^^^^^^^^^^^^^^^^^^^^^^^^^

An ADMM record is built as the ADMM detection section defines it. Every
quantity it needs is already in the filter: the masked H rows, E, N(rho),
U with its exponent b, and T_k of the gain step. The build works as follows:

* The product stage multiplies the identity (U[k][k] = 1 for k < L, zero
  elsewhere) in place of U, so F is exactly the matched filter conj(H[a][k])
  and bF is its bit length. The coefficient step then runs with c' = 12 - E.
* While the product stage reads the rows of U, a side-slot unit finds bT over
  the upper triangle in a first pass and quantizes U to the tile
  coefficients in a second pass, which needs at least two antenna quads and
  so works at both sizes.
* The variance exponent step takes V_k = T_k << 32, and the header gets kind
  ``KIND_ADMM``, tshift, the absolute side slot address, mu_k = 32768 for
  k < L and beta = N(rho).
* The ``TREC_WORDS`` side slot words are written after the coefficient words
  and before the header, so the header is still the last word of the record.

The side slot of a group with slot index s starts at
``ldl_flt_base`` + ``REC_WORDS`` x G + ``TREC_WORDS`` x s, modulo
``CMEM_DEPTH``, where G is the group count of the job carried in the tag. A
group of an ADMM job has s = g, its group index.

A group of an AUTO job is built as ADMM or as MMSE, decided when
``mtr_filt`` takes its row 0. Each tenant keeps a count n of its AUTO groups
built as ADMM, taken as zero for group 0 of a job. With d_min =
``ldl_flt_minpiv``, thr = ``ldl_flt_auto_thr`` and budget =
``ldl_flt_admm_budget`` (the job's values, sampled at its start), the group
is ADMM when

   d_min x 2^E < thr x 2^22   and   n < budget,

compared exactly. This is the minimum pivot in LSB^2 of y against the
threshold. An ADMM group takes slot index s = n and the count becomes n + 1.
An MMSE group leaves the count at n. Because groups reach ``mtr_filt`` in
order, slots are assigned in group order and never wait on another tenant.
``flt_csr_auto_valid`` pulses once for every AUTO group whose header word
is written to cmem, with ``flt_csr_auto_tenant``, ``flt_csr_auto_bank`` (the
group's bank) and ``flt_csr_auto_admm`` (high for ADMM). The pulse follows the
acceptance of the header word by ``mtr_cmem`` with the same delay as
``flt_sch_est_done`` follows the last word of a job, so the partition check
has answered for the word. A header refused by the partition check
(``cm_flt_fault``) and a group dropped in a soft reset send no pulse.

The six side words raise the worst interval between two records to 289
cycles at full size (``make test-mtr_filt``), inside the 300 of the filter.

Handshakes and completion
^^^^^^^^^^^^^^^^^^^^^^^^^

* ``flt_ldl_ready`` is high while the inverse stage can hold a new group,
  which is whenever it is not still reading the previous group's L^-1. A
  group is taken as its ``LAY`` beats, row 0 first.
* The filter product reads the H rows of the group's slot with
  ``flt_gr_hb_re`` and pulses ``flt_gr_hb_free`` for the slot once its
  last row has been read, before the record is written.
* Records go out on ``flt_cm_wr_*`` in group order. ``mtr_filt`` has no
  ready input. It takes the prefetch read of ``mtr_apply``
  (``ap_cm_rd_valid``, ``ap_cm_rd_addr``) and applies the collision rule of
  the coefficient memory (timing and collisions) itself: the word on
  ``flt_cm_wr_*`` transfers in every cycle where no read addresses its
  sub-bank, as ``mtr_cmem`` takes it, and otherwise keeps its payload for
  the next cycle.
* Per tenant, a floored-group count and a fault flag start at zero on group 0
  of a job. Every floored group adds one (saturating at 255) and every
  ``cm_flt_fault`` of the tenant sets the flag. Two cycles after the last word
  of the job's last group is accepted, ``flt_sch_est_done`` pulses with the
  tenant, jid, count and flag.
