ADMM detection runs on the four tiles of the apply array and in ``mtr_admm``.
It follows the ADMM-based infinity-norm detector (ADMIN) and its LDL-based
soft output as described in the thesis "MIMO detection and precoding
architectures" (S. Shahabuddin, University of Oulu, 2019), sections "ADMIN: ADMM-based infinity norm detection" and
"LDL-Decomposition based Soft-output ADMIN". For one subcarrier with
matched filter y_MF = H^H y and A = H^H H + beta I, beta = rho, the detector
runs

* u = y_MF, lambda = 0,
* for i = 1 to K: x = A^-1 u, z = clip(x + lambda),
  lambda = lambda - gamma (z - x), u = y_MF + beta (z - lambda),

and returns clip(x) of the last iteration. clip is the projection onto the
box around the job's constellation, separately for I and Q. The first
iteration is the MMSE estimate. We use gamma = 1, so the multiplier update
needs no multiplier and lambda becomes the part of x + lambda that lies
outside the box.

The work is split as follows:

* ``mtr_filt`` builds an ADMM record per group: the matched filter H^H in the
  coefficient layout of an MMSE record, and a side slot with A^-1.
* The matched filter is an ordinary full op with ``PATH_ADMM``. Its result
  goes to ``mtr_admm`` instead of the demapper.
* ``mtr_admm`` keeps the state of up to two batches per tenant and sends
  tile ops to the array. A tile op multiplies ``TILES`` vectors by A^-1 at
  once, one per tile.
* The final vectors go to ``mtr_demap``, which demaps them with per-layer
  parameters taken from the ADMM header.

ADMM record
~~~~~~~~~~~

An ADMM record has the ``REC_WORDS`` words of an MMSE record and a side slot
of ``TREC_WORDS`` words (6 at full size) in the bank's side area. Below we use
the quantities of the filter build section: L, E = ``ldl_flt_exp``,
rho = ``ldl_flt_rho`` (N(rho)), the inverse mantissas U[i][j] with their
exponent b, and T_k of the gain step.

Matched filter coefficients
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The coefficient step of the filter build is run with F replaced by

   F'[k][a] = conj(H[a][k])

(the masked H rows of the group's H buffer slot, zero for k >= L) and c
replaced by c' = 12 - E. So bF' = bitlen of the largest |I| or |Q| of F', the
record shift is min(max(11 - bF' - c', 0), 63), z = min(max(shift + c', -46),
12) and w[k][a] = sat12(F'[k][a] << z) for z >= 0 and
sat12(round(F'[k][a] >> -z)) for z < 0. The array output of a matched-filter
op is then

   m_k = sat16(round(sum over a of w[k][a] y[a] >> shift))

which is (H^H y)_k x 2^(12 - E) when the shift is not clamped. We call this
the u scale. It is the normalized scale of the Gram in Q3.12.

Side slot
^^^^^^^^^

The side slot holds the tile coefficients of A^-1. With bT the bit length of
the largest |I| or |Q| of U[i][j] over i <= j < L:

* tshift = min(max(11 - bT - b, 0), 63),
* zT = min(max(tshift + b, -46), 12),
* a[i][j] = sat12(U[i][j] << zT) for zT >= 0 and sat12(round(U[i][j] >> -zT))
  for zT < 0, on I and Q separately, for i <= j,
* a[i][j] for i > j is the conjugate of a[j][i], with the imaginary part
  min(-Im a[j][i], 2047),
* a[i][j] = 0 when i >= L or j >= L.

Entry (i, j) takes bits [24n +: 24] with n = i x ``LAY`` + j, as
``{Q[11:0], I[11:0]}``, of the ``TREC_WORDS`` words read as one vector, word 0
in the low bits. Bits above ``LAY`` x ``LAY`` x 24 are zero. A tile op with
input u in the u scale gives x = A^-1 u in Q3.12.

The slot of group g of an ADMM bank starts at word
``ldl_flt_base`` + ``REC_WORDS`` x G + ``TREC_WORDS`` x g, where G is the
EST job's group count (``sch_gr_est_ngroups``). For an AUTO bank the slot is
the next unused one of the bank, in group order. The side slot words are
written before the header.

Header
^^^^^^

The header of an ADMM record uses the MMSE layout of the cmem section, with
these fields:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - value
   * - [1:0]
     - kind
     - ``KIND_ADMM``
   * - [13:8]
     - shift
     - matched filter shift above
   * - [20:16]
     - layers
     - L
   * - [24]
     - floor
     - ``ldl_flt_floor``
   * - [39:32]
     - vexp
     - variance exponent, below
   * - [45:40]
     - tshift
     - tile shift of the side slot (``HD_TSHIFT_LSB``)
   * - [63:48]
     - side slot
     - absolute cmem word address of the group's side slot
   * - [64 + 32k +: 16]
     - mu_k
     - 32768 (one in Q1.15) for k < L
   * - [80 + 32k +: 16]
     - v_k
     - variance mantissa, below
   * - [64 + 32 ``LAY`` +: 24]
     - beta
     - rho (N(rho)), the penalty in the u scale (``HD_BETA_LSB``)

Following the soft output of the thesis, the post-equalization SINR of
layer k is 1 / (rho [A^-1]_kk) with unit gain. The filter already forms
T_k = (rho + delta_k) B[k][k] in Q.32, so for every k < L

   V_k = T_k << 32

in Q.64, and vexp and the v fields come from V_k by the variance exponent
step of the filter build. The noise term of the MMSE header is not used.
The demapper therefore needs nothing new: it computes the gain and
thresholds of an ADMM layer from mu_k = 1 and v_k exactly as for MMSE,
including the variance floor.

Tile op
~~~~~~~

A tile op carries ``TILES`` vectors u_t on ``adm_ap_u``, vector t in bits
[t ``LVEC_W`` +: ``LVEC_W``], each with ``LAY`` complex 16-bit entries (layer 0 in
the low bits, ``{Q, I}``). Tile t computes, for every layer i < ``LAY``, with
a[i][j] the active tile set and s = tshift of that set:

* each product a[i][j] u_t[j] exact (29 bits per part),
* acc_i = sum over j < ``LAY`` of the products, exact (33 bits per part at
  full size),
* x_t[i] = sat16(round(acc_i >> s)) for s > 0 and sat16(acc_i) for s = 0,
  on I and Q separately.

The result is a Q3.12 vector per tile on ``ap_adm_x``, in the layout of
``adm_ap_u``. The tiles share one coefficient set, and nothing carries over
from one tile op to the next besides the set.

The array keeps two tile shadow sets and a tile active set. A prefetch of
an ADMM record loads the header's tshift and the side slot into a free tile
shadow set. The loaded sets are taken in load order: a tile op with
``adm_ap_tile_first`` swaps the older one in, and that op and every later
tile op use it. The set is free again from the cycle after such an op.
``mtr_admm`` must therefore send exactly one tile op with the first flag for
every started batch, in start order. A ``sch_ap_pf_drop`` of an ADMM record
frees the set loaded with it, which is always the newer one, because the
record was never swapped in.

.. list-table:: Tile shadow set requests that meet in one cycle
   :header-rows: 1

   * - in one cycle
     - result
   * - tile op with the first flag and the end of an ADMM prefetch
     - both, the older set is taken and the new record's set stays loaded
   * - tile op with the first flag and ``sch_ap_pf_drop`` of an ADMM record
     - both sets are free from the next cycle
   * - tile op with the first flag while no tile shadow set is loaded
     - the active set is kept (an ``mtr_admm`` fault, asserted)

.. list-table:: Tile op timing, cycles counted from ``adm_ap_tile_valid``
   :header-rows: 1

   * - cycle
     - event
   * - -1
     - ``adm_sch_tile_next``, so no full op issues in cycle 0
   * - 0
     - ``adm_ap_tile_valid``, ``adm_ap_tile_first``, ``adm_ap_tile_tag``
   * - 2
     - ``adm_ap_u`` is sampled
   * - 7
     - ``ap_adm_valid``, ``ap_adm_tag``, ``ap_adm_x``

The tag is returned unchanged. Its content belongs to ``mtr_admm``.

Iteration arithmetic
~~~~~~~~~~~~~~~~~~~~

Every operation below is on integers and is done for each layer of each
vector of the batch, on I and Q separately. Values are in Q3.12 unless said
otherwise. With mod the ``MOD_`` code of the batch, the box half-width is

.. list-table::
   :header-rows: 1

   * - modulation
     - alpha (real value)
     - box B (Q3.12)
   * - QPSK
     - 1 / sqrt(2)
     - 2896
   * - 16-QAM
     - 3 / sqrt(10)
     - 3886
   * - 64-QAM
     - 7 / sqrt(42)
     - 4424
   * - 256-QAM
     - 15 / sqrt(170)
     - 4712

and clip(v) = min(max(v, -B), B). Let m be the matched-filter output of the
vector (16 bits, u scale), beta the header's beta of the batch (unsigned, 22
fraction bits, below 2^24) and K the batch's iteration count. Starting with lambda_0 = 0 and
d_0 = 0, for i = 1 to K:

1. Penalty. u_i = sat16(m + round(beta d_(i-1) >> 22)). The product is exact
   (41 bits), and u_1 = m.
2. Tile op. x_i is the tile op result for u_i.
3. Box and multiplier, for i < K:

   * w = x_i + lambda_(i-1), exact (17 bits),
   * z = clip(w),
   * lambda_i = sat16(w - z),
   * d_i = z - lambda_i, exact (17 bits).

4. Output, for i = K: the final value is clip(x_K).

Every final value therefore lies in [-B, B]. Layers at or above the batch's
layer count have m = 0 and zero coefficients, so all their values stay zero.

mtr_admm
~~~~~~~~

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - sch_adm_start_valid, sch_adm_start_tenant, sch_adm_start_aslot
     - in
     - 1, ``TEN_W``, 1
     - batch start, in the cycle of its first matched-filter op
   * - sch_adm_start_iter, sch_adm_start_nvec, sch_adm_start_meta
     - in
     - ``ITER_W``, ``BATCH_W``, ``OPM_W``
     - K, vector count, op record fields of the batch
   * - sch_adm_own_valid, sch_adm_own_tenant
     - in
     - 1, ``TEN_W``
     - owner of the array slot of this cycle, in every slot without an MMSE
       op or a tile op
   * - adm_sch_slot_busy
     - out
     - ``TEN`` x ``ASLOTS``
     - slot busy, bit T ``ASLOTS`` + s
   * - adm_sch_tile_next
     - out
     - 1
     - claims the next array cycle for a tile op
   * - adm_sch_drain_cnt
     - out
     - ``TEN`` x ``BATCH_W``
     - net drain count per tenant, registered
   * - adm_sch_drain_aslot
     - out
     - ``TEN``
     - slot of the tenant's oldest draining slot, registered
   * - adm_sch_tile_wait
     - out
     - ``TEN``
     - a started batch of the tenant has not had its first tile op,
       registered
   * - adm_ap_tile_valid, adm_ap_tile_first, adm_ap_tile_tag
     - out
     - 1, 1, ``ADM_TAG_W``
     - tile op
   * - adm_ap_u
     - out
     - ``TVEC_W``
     - u vectors, two cycles after the tile op
   * - ap_adm_valid, ap_adm_tag, ap_adm_x
     - in
     - 1, ``ADM_TAG_W``, ``TVEC_W``
     - tile op result
   * - ap_dm_valid, ap_dm_meta, ap_dm_x
     - in
     - 1, ``OPM_W``, ``LVEC_W``
     - full op results, those with ``PATH_ADMM`` are matched-filter outputs
   * - ap_dm_busy_next
     - in
     - 1
     - an MMSE result uses the demapper in the next cycle
   * - ap_dm_hdr_valid, ap_dm_hdr, ap_dm_hdr_tenant, ap_dm_hdr_aslot,
       ap_dm_hdr_ul
     - in
     - 1, ``CMEM_W``, ``TEN_W``, 1, 1
     - prefetched header, beta is taken from UL headers of kind ADMM
   * - adm_dm_valid, adm_dm_meta, adm_dm_x
     - out
     - 1, ``OPM_W``, ``LVEC_W``
     - final vector to the demapper
   * - adm_csr_cnt_iter
     - out
     - ``TEN``
     - one pulse per batch iteration
   * - csr_ten_rst, csr_ten_in_rst
     - in
     - ``TEN``
     - tenant soft reset

Slots
^^^^^

Each tenant has ``ASLOTS`` (2) batch slots. A slot is idle, filling,
iterating or draining.

* Start. ``sch_adm_start_valid`` for an idle slot makes it filling with the
  tenant, K, nvec and meta of the batch. The slot is busy from the next
  cycle. Its beta is the one of the last ADMM header seen with that tenant
  and slot (``ap_dm_hdr_valid`` with ``ap_dm_hdr_ul`` high and kind
  ``KIND_ADMM``), which the scheduler prefetches before the start. It is
  read when the tile ops issue.
* Filling. Results on ``ap_dm_valid`` with ``PATH_ADMM``, the slot's tenant and
  ``OPM_ASLOT`` are the matched-filter outputs of vectors 0 to nvec-1 in
  order. The slot becomes iterating in the cycle after the last one.
* Iterating. Batches iterate one at a time, in the order of their starts.
  Vector v of the batch is in tile v mod ``TILES`` of tile op
  floor(v / ``TILES``), so one iteration is ceil(nvec / ``TILES``) tile ops
  (12 for 48 vectors). Unused tile lanes carry zero.
* Draining. The slot is draining from cycle 11 after the last tile op of
  iteration K (counted from its ``adm_ap_tile_valid``), so its first final
  vector can be on ``adm_dm_valid`` in cycle 12. It sends its final
  vectors 0 to nvec-1 in order. It becomes idle in the cycle after its last
  vector is on ``adm_dm_valid``, and ``adm_sch_slot_busy`` is low from that
  cycle.

The scheduler starts a batch only in an idle slot, after the ADMM prefetch
of the batch is done, and issues every matched-filter op of a started batch
unless the tenant is soft reset. An ADMM prefetch needs a free tile shadow
set, and the scheduler chooses no batch of an ADMM or AUTO bank of a tenant
while a started batch of that tenant waits for its first tile op. At most
two started batches have therefore not yet had their first tile op, and at
most one of them per tenant.

``adm_sch_tile_wait[T]`` shows that wait. It is high from the cycle after
the start of a batch of T to the cycle before that batch's first tile op on
``adm_ap_tile_valid``, and the dummy first tile op of a cancelled batch ends
it like any other. The scheduler covers the start cycle itself from its own
start (see batches and issue in the scheduling section).

Tile op order
^^^^^^^^^^^^^

Tile ops go before full ops. In cycle c ``mtr_admm`` raises
``adm_sch_tile_next`` when the oldest batch that has not finished iterating
has a tile op ready, and issues it in c + 1:

* the first tile op of a batch is ready two cycles after the batch's last
  matched-filter result arrived,
* tile op j of iteration i + 1 is ready 12 cycles (``TILE_RT``) after tile op
  j of iteration i was issued,
* the tile ops of one iteration are issued in consecutive cycles,
* the first tile op of the next batch is ready in the cycle after the last
  tile op of the current batch, once the rule above also holds.

A 48-vector batch therefore issues its 12 K tile ops in 12 K consecutive
cycles. A smaller batch leaves the array free between iterations. The first
tile op of each batch has ``adm_ap_tile_first`` set. ``adm_csr_cnt_iter``
pulses for the batch's tenant with the last tile op of every iteration.

Internally the write-back of a tile result registers the result in cycle 7,
runs the box and multiplier step in cycles 8 and 9 and writes lambda, d and
the final values in cycle 10. Tile op j of the next iteration reads lambda
and d in the cycle of its ``adm_sch_tile_next`` (cycle 11 at the round trip
of 12 cycles), so it always finds them written.

Drain
^^^^^

The demapper takes one vector per cycle. A demapper cycle is free when no
MMSE op takes it, which ``mtr_admm`` sees as ``ap_dm_busy_next`` low in the
cycle before. Every free demapper cycle belongs to the owner of the array
slot it comes from, 9 cycles earlier (``AP_FULL_LAT``):

* the tenant on ``sch_adm_own_tenant`` when ``sch_adm_own_valid`` was high
  in the cycle of that slot,
* the tenant of the batch of the tile op issued in that slot
  (``adm_ap_tile_valid``),
* no tenant otherwise.

The scheduler tags every slot that holds no MMSE op and no tile op. The
tag is delayed by ``ADM_OWN_DELAY`` (8) cycles to meet the
``ap_dm_busy_next`` of its slot, and the final vector chosen in that cycle
is on ``adm_dm_valid`` in the demapper cycle of the slot.

In a free demapper cycle exactly one final vector is sent whenever a slot
drains:

* the owner's oldest draining slot sends its next final vector,
* when the owner has no draining slot, or is in soft reset, or the cycle
  has no owner, the oldest draining slot of any tenant sends.

A slot is older than another when it started draining earlier. A tenant's
slots therefore drain one after the other in the order of their batches,
which keeps its LLRs in order, while slots of different tenants drain
interleaved. Each slot keeps its own index of the next final vector. No
final vector is sent in a cycle after ``ap_dm_busy_next`` was high, and one
final vector at most is read per cycle. ``adm_dm_valid`` follows one cycle
after the choice, and ``adm_dm_meta`` is the batch's start meta with:

* ``OPM_PATH`` = ``PATH_ADMM`` and ``OPM_ASLOT`` the slot,
* ``OPM_FIRST`` on vector 0 and ``OPM_LASTB`` on vector nvec-1,
* ``OPM_LASTJ`` on vector nvec-1 when the start meta had it, and clear on
  every other vector.

``adm_dm_x`` holds the final values, layer 0 in the low bits, in the format
of ``ap_dm_x``.

Drain count
^^^^^^^^^^^

The scheduler uses the drain count to offer a tenant the array slots that
its drain still needs. For tenant T in cycle c + 1 it is

   ``adm_sch_drain_cnt[T]`` = max(0, R - F - P)

where, after the choice of cycle c:

* R is the number of final vectors not yet sent of T's oldest draining
  slot, including a slot that is draining from cycle c + 1,
* F is the number of owner tags of T given in cycles c - 7 to c, whose
  demapper cycles are still to come, tile ops of T included,
* P is the number of tile ops of T's other slot not yet issued, K
  ceil(nvec / ``TILES``) from the start of its batch less the tile ops
  issued up to cycle c, and zero after a soft reset of T.

The count is zero when T has no draining slot, in the cycle after
``csr_ten_in_rst`` of T was high, and two cycles after ``csr_ten_rst`` of T
was high. ``adm_sch_drain_aslot[T]`` is the slot of that oldest draining
slot, and zero in the same cases. Both outputs are registered.

The count is cleared from ``csr_ten_in_rst`` and from a registered copy of
``csr_ten_rst``. Neither input enters the arithmetic of the count, and the
drain choice, which sees both, only selects among the counts formed for
each outcome of the cycle. This keeps the soft reset within the input
budget.

``mtr_csr`` raises ``csr_ten_in_rst`` in the cycle of the pulse and holds it
for the 15 cycles after it, so in the block the count is zero from the
cycle after the pulse. The scheduler reads the count of that cycle with T
still in soft reset, so it offers no drain turn from it in any case
(scheduling, drain turns, offer). Only a pulse with ``csr_ten_in_rst`` low
in the same cycle, which ``mtr_csr`` never drives, leaves a count in the
cycle after it. That count is R - F - P with T's slots and tile ops as they
would have been without the pulse and no final vector of T sent in the
pulse cycle.

Every owned cycle of F and every tile op of P sends a final vector of T's
oldest draining slot as long as it has any, so R - F - P is what the
owned cycles known in cycle c leave undrained. A tag given in cycle c is
in the count of cycle c + 1, so a scheduler that tags L more slots for T
after reading a count of L in cycle c finds a count of zero for that slot
from the cycle after its last tag. P leaves out the vectors that the
tenant's next batch will drain with its own tile ops: the first one or two
matched-filter ops of that batch reach the demapper before the batch ahead
has started draining, and without P every such pair of batches would show
a count of one or two.

State memories
^^^^^^^^^^^^^^

Each memory has one writer:

.. list-table::
   :header-rows: 1

   * - memory
     - written by
     - read by
   * - matched filter m
     - matched-filter results
     - tile op issue
   * - lambda
     - write-back of iterations 1 to K-1
     - write-back
   * - d
     - write-back of iterations 1 to K-1
     - tile op issue
   * - final
     - write-back of iteration K
     - drain

Iteration 1 reads neither lambda nor d, both being zero, so no memory is
cleared at a start. A tile lane reads m and d only in the cycle a tile op
issues with a live vector in that lane (vector index below the batch's
nvec), and never while a batch fills or waits for the tile round trip.

Soft reset
^^^^^^^^^^

In the cycle ``csr_ten_rst`` is high for tenant T, every slot of T becomes
idle. While ``csr_ten_in_rst`` is high for T, starts and matched-filter
results of T are ignored. T's tile results still in the array or in the
write-back are discarded, T's iterating batch issues no further tile op,
and no final vector of T is sent from the cycle after the pulse. A free
demapper cycle owned by T goes to the oldest draining slot of another
tenant while T is in reset, and T's drain count is zero from the cycle
after ``csr_ten_in_rst`` rises (see drain count). A tile op
of T can still issue in the cycle of the pulse itself, and its result is
discarded like the others. A batch of T that had
started but not yet issued its first tile op still gets that one tile op,
with u = 0 and the first flag, in its turn. Its result is discarded. This
frees the tile shadow set holding its A^-1, so the next batch's first tile
op takes its own set and ``ap_sch_pf_tready`` rises again. It also ends T's
wait on ``adm_sch_tile_wait``. Until then T's slot is idle but its batch is
still queued for iteration, and the wait keeps the scheduler from starting
another batch of T in it. Other tenants are not affected.

Requests that meet
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - in one cycle
     - result
   * - start of a slot that is not idle
     - ignored (a scheduler fault, asserted)
   * - start and ``csr_ten_rst`` or ``csr_ten_in_rst`` of its tenant
     - the start is ignored
   * - matched-filter result for a slot that is not filling
     - ignored
   * - ADMM header for a slot and any request of another slot
     - both proceed, beta of the header's slot is replaced
   * - last matched-filter result of one batch and a tile result of another
     - both taken, the memories have separate ports
   * - ``ap_dm_busy_next`` high and a final vector waiting
     - no final vector in the next cycle
   * - ``sch_adm_own_valid`` and ``adm_ap_tile_valid``
     - the tile op owns the slot (a scheduler fault, asserted)
   * - a free demapper cycle whose owner has no draining slot
     - the oldest draining slot of any tenant sends
   * - write-back of the last group of a batch and a drain of another slot
     - both proceed, the new draining slot is younger than every other
   * - soft reset of T and a tile result of T
     - the result is discarded
   * - soft reset of T while a final vector of T is on ``adm_dm_valid``
     - that vector is still demapped, no later vector of T is sent

Demapper
~~~~~~~~

``mtr_demap`` keeps one ADMM parameter set per tenant and slot, besides its
MMSE shadow and active sets.

* An UL header (``ap_dm_hdr_ul`` high) of kind ``KIND_ADMM`` is computed by
  a second parameter pipeline, with the arithmetic of the detection section,
  into the set of ``ap_dm_hdr_tenant`` and ``ap_dm_hdr_aslot``. It never
  waits, and the set is complete ``LAY`` / 2 + 11 cycles after the header.
  UL headers of kind ``KIND_MMSE`` go to the MMSE pending header, and DL
  headers go nowhere.
* ``sch_ap_pf_drop`` applies to the MMSE sets only when the last header was
  an UL header of kind ``KIND_MMSE``. A dropped ADMM header leaves its set
  unused.
* An op on ``ap_dm_valid`` is demapped only when its path is ``PATH_MMSE``.
  Other ops produce no output and do not swap the MMSE sets.
* A final vector on ``adm_dm_valid`` is demapped with the set of its meta's
  tenant and ``OPM_ASLOT``, by the per-op computation of the detection
  section, and leaves on ``dm_io_*`` with its meta unchanged, 9 cycles
  later as for an MMSE op.
* ``ap_dm_valid`` with ``PATH_MMSE`` and ``adm_dm_valid`` are never high in one
  cycle. The drain rule above guarantees it.

A slot's set is rewritten only by the header of the slot's next batch. That
header is prefetched after the slot became idle, so it reaches the demapper
at least three cycles after the slot's last final vector, which has read its
parameters by then.
