The filter pipeline turns channel estimates into one filter record per
group. ``mtr_gram`` accumulates the Gram matrix of each group, ``mtr_ldl``
factors and inverts it, and ``mtr_filt`` builds the record. Every stage works
on one group at a time in arrival order and never waits on a condition of a
single tenant. All values below are integers unless a fraction is stated, and
"round" is round half up as in the conventions.

Channel estimates and Gram
~~~~~~~~~~~~~~~~~~~~~~~~~~

A group is ``ANT`` contiguous rows of one tenant on ``est_s``, row a
(antenna a) first at a = 0, with TLAST on row ``ANT``-1 and on no other row.
Row a carries H[a][l] for layer l in bits [32l +: 32] as ``{Q, I}``.

A beat of tenant t matches when all of these hold:

* ``sch_gr_est_act[t]`` is high,
* the TUSER slot equals ``sch_gr_est_slot`` of t,
* the TUSER group equals the next expected group of t's job, and that group
  is below ``sch_gr_est_ngroups``.

The next expected group is zero when a job starts (``act`` rises, or ``jid``
changes while ``act`` stays high) and advances by one each time a group of
the job is complete. A group opens on a matching beat of a tenant that has no
open group, and the beat is row 0. Every following beat of the same tenant
with the same slot and group and no TLAST adds the next row, as long as the
job that opened the group is still active with the same ``jid``. The beat that
carries TLAST as row ``ANT``-1 completes the group.

Every other case breaks the rules and drops data. A drop adds one to the
tenant's EST-drop counter (pulse ``gr_csr_cnt_est_drop[t]``) and the tenant
keeps expecting the same group.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - beat of t with no open group that does not match
     - the beat is dropped and counted, t discards its beats up to and
       including the next TLAST without counting
   * - beat of t with no open group, matching, with TLAST
     - early TLAST, the beat is dropped and counted
   * - beat of t while t has a group open, with another slot or group, or
       after t's job ended or changed
     - the open group is dropped and counted, t discards its beats up to and
       including the next TLAST (this one, if it carries TLAST)
   * - TLAST before row ``ANT``-1
     - early TLAST, the open group is dropped and counted
   * - row ``ANT``-1 without TLAST
     - late TLAST, the open group is dropped and counted, t discards its
       beats up to and including the next TLAST
   * - beat of t while another tenant u has a group open
     - u's open group is dropped and counted to u, u discards its beats up
       to and including the next TLAST, and t's beat is then taken as a beat
       with no open group
   * - beat of a tenant whose ``csr_ten_in_rst`` is high
     - dropped, not counted, no other effect
   * - ``csr_ten_rst[t]``
     - t's open group, if any, is dropped without counting, and t stops
       discarding

A discarded beat never opens a group, but a beat of another tenant still
breaks an open group as in the table. Beats are counted once per dropped
group, so the counter counts groups, not beats. Drops are only counted, so
the gram event port (``gr_csr_ev_*``) never fires.

``est_s_tready`` is low while no H buffer slot is free and no group is open,
or while a group has ``ANT``-1 rows and the hand-off to ``mtr_ldl`` is still
occupied by the previous group. It depends on no other condition, so the
shared filter pipeline alone throttles ``est_s``. ``mtr_gram`` does not gate
it with ``rst_n``. ``mtr_top`` ANDs it with the synchronized reset, so
``est_s_tready`` is low during reset at the block port.

Masking
^^^^^^^

The group takes the mask and layer count L of its tenant's job at row 0.
Row a is zero when bit floor(a / ``LANE_ANT``) of the mask is clear
(``LANE_ANT`` = ``ANT`` / 4, so 16 antennas per bit at full size). Column l is
zero for l >= L. The masked row is what the Gram, the norms and the H buffer
see.

Gram
^^^^

For i <= j the Gram entry is

   G[i][j] = sum over a of conj(H[a][i]) H[a][j]

computed exactly as a 39-bit signed complex integer (a product is at most
2^31 in magnitude and there are 64 rows). The diagonal is real and
non-negative. Only the upper triangle is kept.

Block exponent
^^^^^^^^^^^^^^

With rho and floor the tenant's ``csr_cfg_rho`` and ``csr_cfg_floor``,
sampled at the start of the group's EST job (see the registers section), we
form

   m = max over i of G[i][i] + rho   (exact)

and the group exponent E = bitlen(m), the number of bits of m without
leading zeros (E = 0 for m = 0, so 0 <= E <= 39). With s = E - 22 every
value x in LSB^2 of y (Gram entries, rho, floor) maps to the normalized
integer N(x):

* s > 0: N(x) = (x + 2^(s-1)) >>> s,
* s <= 0: N(x) = x << (-s),

applied to I and Q separately. N(x) has 22 fraction bits, so the value it
stands for is N(x) * 2^(E-22) in LSB^2 of y. Normalized Gram entries fit
in 24 bits. N(rho) fits in 23 bits. N(floor) is saturated to 2^23-1.

The hand-off to ``mtr_ldl`` is one transfer per group with a valid and
ready handshake. The normalization takes ``LAY`` + 1 entries of the triangle
per cycle, so the hand-off becomes valid 8 + floor((``LAY`` + 1) / 2) cycles
after the last row is taken (16 at the full size, ``make test-mtr_gram``).

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - gr_ldl_valid, ldl_gr_ready
     - 1
     - handshake
   * - gr_ldl_gram
     - ``LAY`` (``LAY``\+1)/2 x 48
     - N(G) upper triangle in row-major order, entry (0,0) in the low bits,
       each as ``{Q, I}`` with 24-bit parts
   * - gr_ldl_exp
     - 6
     - E
   * - gr_ldl_rho, gr_ldl_floor
     - 24
     - N(rho), N(floor) saturated
   * - gr_ldl_tenant, gr_ldl_jid, gr_ldl_group, gr_ldl_lastg,
       gr_ldl_kind, gr_ldl_layers, gr_ldl_mask, gr_ldl_bank, gr_ldl_base,
       gr_ldl_hslot, gr_ldl_ngroups, gr_ldl_zf_power, gr_ldl_auto_thr,
       gr_ldl_admm_budget
     - as the group tag
     - group tag
   * - gr_ldl_drop
     - 1
     - the group's tenant entered soft reset after the group completed

ZF regularization
^^^^^^^^^^^^^^^^^

A group of kind ``KIND_ZF`` builds a regularized ZF precoder. Its
regularization is alpha = L sigma^2 / P, the regularization factor of
"MIMO Detection and Precoding Architectures", section 3.4.3 "Precoding
schemes", with L the job's layer count (the number of users), sigma^2 the
tenant's ``csr_cfg_zf_sigma2`` and P its ``csr_cfg_zf_power``. L is taken at
row 0, and sigma^2 and P are the values sampled at the start of the EST job.
The divide is replaced by the reciprocal unit (``IN_W`` = 32):

1. (r, p) = ``mtr_recip`` of P, so 1/P = r x 2^-(23+p).
2. alpha = min(round((L x sigma^2 x r) >> (23 + p)), 2^32 - 1), where the
   product is exact (at most 60 bits).

Because alpha enters the bound m, sigma^2 and P are sampled by
``mtr_gram``. P also travels with the group tag to ``mtr_filt`` for the power
normalization, so both uses see one value.

P = 0 gives r = 0 and alpha = 0. alpha is an integer in LSB^2 of y and takes
the place of rho for the group everywhere below (bound m, N(rho) on
``gr_ldl_rho``, and so the regularization in ``mtr_ldl`` and the inverse in
``mtr_filt``). The floor is applied as for every other kind. Software scales
sigma^2 so that L sigma^2 / P comes out in LSB^2 of the channel estimate.

H buffer
^^^^^^^^

The H buffer holds four groups. A slot is taken when a group opens and row a
of the masked group is written at address slot * ``ANT`` + a. A dropped group
frees its slot at once. A completed group keeps it until ``mtr_filt`` pulses
``flt_gr_hb_free`` with that slot. ``flt_gr_hb_re`` with
``flt_gr_hb_raddr`` returns ``gr_flt_hb_rdata`` in the next cycle. A group
that ``mtr_ldl`` drops in a soft reset is freed by ``ldl_gr_hb_free`` with
``ldl_gr_hb_free_slot`` instead. A row is
readable from the cycle after the group's hand-off to ``mtr_ldl``. The
free slot taken at open is the lowest-numbered one.

User norms and ranking
^^^^^^^^^^^^^^^^^^^^^^

Each tenant has a 45-bit unsigned norm per layer, cleared when its job
starts. When a group completes, G[l][l] of that group is added to the norm
of layer l, so the norm is the sum of |H[a][l]|^2 over every masked row of
every completed group of the job. Layers l >= L have norm zero.

When the job's last group (group ``sch_gr_est_ngroups``-1) completes, the
layers are ranked by descending norm, ties going to the lower layer index.
``gr_csr_rank`` of the tenant then holds the ranked layer indices, the
strongest in the low ``LAY_IDX_W`` bits, and ``gr_csr_rank_valid[t]``
pulses once. The ranking keeps its value until the tenant's next ranking.

Group tag
^^^^^^^^^

Every group carries a tag from ``mtr_gram`` to ``mtr_filt``, taken from the
tenant's job at row 0. The last three fields are the settings that
``mtr_filt`` needs, as sampled at the start of the EST job. ``mtr_ldl``
passes them on unchanged.

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - tenant
     - ``TEN_W``
     - tenant of the group
   * - jid
     - 4
     - ``sch_gr_est_jid``
   * - group
     - 8
     - group index inside the job (the TUSER group)
   * - last
     - 1
     - group is ``sch_gr_est_ngroups``-1
   * - kind
     - 2
     - ``sch_gr_est_kind``
   * - layers
     - ``LAY_W``
     - L, 1 to ``LAY``
   * - mask
     - 4
     - antenna group mask
   * - bank
     - 1
     - ``sch_gr_est_bank``
   * - base
     - ``CMEM_AW``
     - ``sch_gr_est_base``
   * - hslot
     - 2
     - H buffer slot
   * - ngroups
     - 8
     - ``sch_gr_est_ngroups`` of the job, G, for the ADMM side area
   * - zf_power
     - 32
     - ``csr_cfg_zf_power`` of the job, Pw
   * - auto_thr
     - 32
     - ``csr_cfg_auto_thr`` of the job
   * - admm_budget
     - 8
     - ``sch_gr_est_budget`` of the job, its effective ADMM budget

LDL and inversion
~~~~~~~~~~~~~~~~~

``mtr_ldl`` factors the regularized, normalized matrix A = L D L^H and
returns L^-1 and D^-1. Every quantity has a fixed format.

.. list-table::
   :header-rows: 1

   * - quantity
     - format
   * - A, Schur complements, pivots d_k
     - 24-bit signed, 22 fraction bits (Q1.22)
   * - W (row k of L^H), L^-1
     - 24-bit signed, 18 fraction bits (Q5.18)
   * - reciprocal of d_k
     - mantissa and exponent of ``mtr_recip``

A starts as the normalized Gram with A[i][i] = G[i][i] + N(rho), all 16 x 16
entries even when L < ``LAY``. B starts as the identity (B[k][k] = 2^18).
The effective floor is F = max(N(floor), 1). For k = 0 to ``LAY``-1 in
order:

1. Pivot. For k < L, p = Re A[k][k]. If p < F, the pivot is floored:
   d_k = F and delta_k = F - p, otherwise d_k = p and delta_k = 0. For
   k >= L, d_k = 2^22 (one) and delta_k = 0 without a floor check.
2. Reciprocal. (r_k, e_k) = ``mtr_recip`` of d_k, so
   1/d_k = r_k * 2^-(23+e_k) and the value 1/(d_k * 2^-22) is
   r_k * 2^-(1+e_k).
3. Row of L^H. For j > k, each of I and Q:
   W[j] = sat24((A[k][j] * r_k + 2^(4+e_k)) >>> (5+e_k)).
4. Updates. For every row i > k, with the values of A and B from before this
   step:

   * for j >= i:
     A[i][j] = sat24(A[i][j] - rnd18(conj(A[k][i]) * W[j])),
   * for c <= k:
     B[i][c] = sat24(B[i][c] - rnd18(conj(W[i]) * B[k][c])),

   where rnd18(P) = (P + 2^17) >>> 18 on the exact real and imaginary parts
   of the complex product. The imaginary part of A[i][i] is then set to zero.

Then B = L^-1 exactly as computed, D = diag(d_k), and the strictly lower
part of L is conj(W) of each step. The updates apply the floored d_k, so the
factorization is that of A + diag(delta). The group is floored when any
delta_k is non-zero. The minimum pivot is the smallest d_k over k < L.

A floored group pulses ``ldl_csr_cnt_floor[t]`` once and sends one event on
the ldl event port: source ``EL_PIVOT``, code 0, tag the group index, info
``{1'b0, jid[3:0], 2'b0, k_first[3:0], n_floor[4:0]}`` with k_first the first
floored layer and n_floor the number of floored layers. Bit 15 is zero
because the error log keeps bits [14:0].

Throughput
^^^^^^^^^^

``mtr_ldl`` takes a new group at most every 256 cycles while ``mtr_filt``
holds ``flt_ldl_ready`` high (236 cycles at the full size, 55 at the layout
size). The L^-1 beats of a group leave before the next group is taken, so
``ldl_gr_ready`` is low from a take until the last beat of that group
leaves.

LDL to filter boundary
^^^^^^^^^^^^^^^^^^^^^^

A group leaves ``mtr_ldl`` as ``LAY`` beats (row 0 first) with a valid and
ready handshake. Group fields are constant on all beats of the group.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ldl_flt_valid
     - 1
     - beat valid
   * - flt_ldl_ready
     - 1
     - beat taken when both are high
   * - ldl_flt_row
     - ``LAY_IDX_W``
     - row r of this beat, 0 to ``LAY``-1
   * - ldl_flt_last
     - 1
     - r = ``LAY``-1
   * - ldl_flt_linv
     - ``LAY`` x 48
     - row r of L^-1, entry c in bits [48c +: 48] as ``{Q, I}`` in Q5.18.
       Entries c >= r are zero (the unit diagonal is implied)
   * - ldl_flt_dinv_mant
     - 24
     - r_r, D^-1 of layer r is r_r * 2^-(1+e_r) in the normalized scale
   * - ldl_flt_dinv_exp
     - 5
     - e_r
   * - ldl_flt_pivot
     - 24
     - d_r, Q1.22
   * - ldl_flt_delta
     - 24
     - delta_r, Q1.22, unsigned
   * - ldl_flt_exp
     - 6
     - E
   * - ldl_flt_rho
     - 24
     - N(rho), Q1.22
   * - ldl_flt_minpiv
     - 24
     - minimum pivot, Q1.22
   * - ldl_flt_floor
     - 1
     - group floored
   * - ldl_flt_tenant, ldl_flt_jid, ldl_flt_group, ldl_flt_lastg,
       ldl_flt_kind, ldl_flt_layers, ldl_flt_mask, ldl_flt_bank,
       ldl_flt_base, ldl_flt_hslot, ldl_flt_ngroups, ldl_flt_zf_power,
       ldl_flt_auto_thr, ldl_flt_admm_budget
     - as the group tag
     - group tag
   * - ldl_flt_drop
     - 1
     - the group's tenant entered soft reset, ``mtr_filt`` writes nothing
       of it. It can rise on a later beat of the group and then stays high

A Q1.22 value v (the integer divided by 2^22) stands for v * 2^E in LSB^2
of y. The inverse (A + diag(delta))^-1 = L^-H D^-1 L^-1 formed from these
fields therefore stands for its value times 2^-E per LSB^2.

Soft reset
~~~~~~~~~~

A tenant is in soft reset in every cycle where its ``csr_ten_rst`` or
``csr_ten_in_rst`` bit is high. ``mtr_filt`` takes both a cycle ahead
(``csr_ten_rst_next`` and ``csr_ten_in_rst_next``) and registers their OR,
so its copy is high in those same cycles. A group is dropped when its
tenant is in soft reset in any cycle between its completion in ``mtr_gram``
and the acceptance of its header word by ``mtr_cmem``. Nothing of a dropped
group is written to cmem, it adds nothing to the floored-group count of
``flt_sch_est_done`` and it sends no AUTO pulse. The pivot pulse
(``ldl_csr_cnt_floor``) and the pivot event come from ``mtr_ldl`` at the end
of the factorization, so they are sent for a floored group whose tenant
enters soft reset only after that cycle, while the group is in ``mtr_filt``
or its words wait for cmem. Because a dropped group never writes its last header,
``flt_sch_est_done`` does not pulse for a job whose last group is dropped.
The next job of the tenant starts from group 0 as usual.

* ``mtr_gram`` still hands over a completed group whose tenant was in soft
  reset after completion, with ``gr_ldl_drop`` high from the cycle after the
  first reset cycle, so the handshake is unchanged. The flag is registered,
  and ``mtr_ldl`` sees a reset in the take cycle on its own inputs.
* ``mtr_ldl`` discards a group at the take when ``gr_ldl_drop`` is high or the
  tenant is in soft reset in that cycle. A group whose tenant enters soft
  reset during its factorization runs to the end of the factorization and
  then sends no beat. In both cases ``ldl_gr_hb_free`` pulses with
  ``ldl_gr_hb_free_slot``, one cycle after the take or after the last
  reciprocal, and ``mtr_gram`` frees the H buffer slot. A group whose beats
  have started goes on to ``mtr_filt`` with ``ldl_flt_drop`` high from the
  cycle after the first cycle of the reset. The flag is registered to keep
  the reset inputs off the boundary, and ``mtr_filt`` sees the reset of
  that first cycle in its own copy.
* ``mtr_filt`` passes a dropped group through its stages in order, so its
  H buffer slot is freed by the product stage as usual, but pushes none of
  its words. A word already queued for cmem whose tenant is in soft reset is
  removed at the head of the queue, and ``flt_cm_wr_valid`` falls for it even
  if it was waiting behind a read on its sub-bank.

Reciprocal and inverse square root
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``mtr_recip`` and ``mtr_rsqrt`` take one unsigned input per cycle and return
a mantissa and exponent after a fixed latency (6 and 8 cycles). The input
width ``IN_W`` is a parameter of at most 64 bits. The table is fixed
(``rtl/common/mtr_recip_table.vh`` and ``mtr_rsqrt_table.vh``).

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - clk, rst_n
     - in
     - 1
     - clock and asynchronous reset
   * - in_valid, in_x
     - in
     - 1, ``IN_W``
     - one unsigned input per cycle
   * - out_valid, out_mant
     - out
     - 1, 24
     - result mantissa, the latency after the input
   * - out_exp
     - out
     - clog2(``IN_W``)
     - result exponent

Both normalize the same way. For x > 0 let p be the index of the leading one
of x. The 24-bit mantissa is f = x << (23 - p) when p <= 23, and
f = x >> (p - 23) (truncated) otherwise, so 2^23 <= f < 2^24. For x = 0 both
return mantissa 0 and exponent 0.

Reciprocal
^^^^^^^^^^

1. Index i = f[22:15]. Table T[i] = round(2^25 / (513 + 2i)), an unsigned
   16-bit value, the reciprocal of the interval midpoint in Q0.16.
2. u = f * T[i] (40 bits), then t = (2^40 - u + 2^14) >> 15 (25 bits).
3. v = T[i] * t (41 bits), then mant = (v + 2^16) >> 17.

The result is 1/x = mant * 2^-(23+p) with 2^22 < mant <= 2^23, the exponent
output being p. Over every 24-bit f the relative error is below 2^-17.

Inverse square root
^^^^^^^^^^^^^^^^^^^

Let q = p >> 1 and o = p & 1, so x = g * 2^(2q) with g = f * 2^(o-23) in
[1, 4).

1. Index i = {o, f[22:16]}. Table
   R[i] = round(2^16 / sqrt((1 + (2 f' + 1) / 256) * 2^o)) where f' is
   the 7-bit field f[22:16], an unsigned 16-bit value, computed in IEEE
   double.
2. s = (R[i]^2 + 2^7) >> 8 (24 bits), then u = f * s (48 bits).
3. h = (3 * 2^47 - (u << o) + 2^22) >> 23 (26 bits).
4. v = R[i] * h (42 bits), then mant = (v + 2^17) >> 18.

The result is 1/sqrt(x) = mant * 2^-(23+q), the exponent output being q.
Over every 24-bit f and both parities the relative error is below 2^-17.

.. include:: filter_filt.rst
