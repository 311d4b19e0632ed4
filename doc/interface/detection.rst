In uplink MMSE detection the apply array (``mtr_apply``) multiplies every
antenna vector by the 16 x 64 filter of its group, x = W y, and the
demapper (``mtr_demap``) turns each layer symbol x_k into max-log LLRs. The
array holds two coefficient sets, so the record of the next batch is loaded
while the current batch runs. The demapper likewise holds two sets of
per-layer parameters, computed from the header of each record.

All arithmetic below is on integers. "Round" is round half up and "floor"
is rounding towards minus infinity, both applied to the exact value. We
write bitlen(q) for the number of bits of an unsigned integer q without
leading zeros.

Apply array
~~~~~~~~~~~

For layer k of an op, with y[a] antenna a of the vector (16-bit I and Q),
w[k][a] the coefficient of layer k and antenna a of the active record
(12-bit I and Q, layout in the cmem section) and s the record's shift
(header bits [13:8], 0 to 63):

* Each product w[k][a] y[a] is exact, 28 bits per real product and 29 bits
  per real or imaginary part of the complex product.
* The sum acc_k over the ``ANT`` antennas is exact, 35 bits for I and for Q.
* x_k = sat16((acc_k + 2^(s-1)) >>> s) for s > 0 and x_k = sat16(acc_k)
  for s = 0, separately for I and Q. For s >= 35 the result is 0.

x_k is a Q3.12 value. Layers k at or above the op's layer count (``OPM``
layers field) give x_k = 0 whatever the coefficients. The array carries no
state from one vector to the next besides the coefficient sets, so every op
is computed on its own.

Prefetch and swap
~~~~~~~~~~~~~~~~~

``ap_sch_pf_ready`` is high while the shadow set is free, that is while no
prefetch runs and no loaded record waits for its swap. A prefetch starts in
a cycle where ``sch_ap_pf_valid`` and ``ap_sch_pf_ready`` are both high.
From the next cycle ``mtr_apply`` reads the ``REC_WORDS`` words of the record,
base address first, one word per cycle with ``ap_cm_rd_tenant`` set to
``sch_ap_pf_tenant``. The header word is registered and passed to ``mtr_demap``
on ``ap_dm_hdr`` one cycle after it returns, which is three cycles after its
read. ``ap_dm_hdr_tenant``, ``ap_dm_hdr_job_start`` and ``ap_dm_hdr_ul``
carry ``sch_ap_pf_tenant``, ``sch_ap_pf_job_start`` and ``sch_ap_pf_ul`` of
the prefetch with it. Words 1 to ``REC_CWORDS``
fill the shadow set. ``ap_sch_pf_done`` pulses in the cycle after the last word
returned, with ``ap_sch_pf_fault`` high when any of the words returned a
fault (a faulted word is zero, so the record is used as read).

.. list-table:: Prefetch timing, cycles counted from the accept
   :header-rows: 1

   * - cycle
     - event
   * - 0
     - ``sch_ap_pf_valid`` and ``ap_sch_pf_ready``
   * - 1 to ``REC_WORDS``
     - ``ap_cm_rd_valid``, one word per cycle
   * - 3
     - word 0 returns on ``cm_ap_rd_data``
   * - 4
     - ``ap_dm_hdr_valid``, ``ap_dm_hdr``, ``ap_dm_hdr_tenant``,
       ``ap_dm_hdr_job_start``, ``ap_dm_hdr_ul``
   * - ``REC_WORDS`` + 3
     - ``ap_sch_pf_done``, ``ap_sch_pf_fault``

The op with the first flag set swaps the shadow set in, and that op and the
rest of its batch use it. It may issue in the cycle of ``ap_sch_pf_done`` or
later. A prefetched record stays in the shadow set until such an op arrives
or the scheduler abandons it with ``sch_ap_pf_drop`` (its job was aborted or
the prefetch faulted). A drop in cycle c frees the shadow set from cycle
c + 1, and the demapper discards the parameters of that header, also when
they are still being computed. The drop of a DL record leaves the demapper
as it is. The demapper swaps its parameters at the
same op as the array.

.. list-table:: Timing, cycles counted from the op issue
   :header-rows: 1

   * - cycle
     - event
   * - 0
     - ``sch_ap_op_valid``, ``sch_ap_op_meta``
   * - 1
     - the shadow set becomes active when the op has the first flag
   * - 2
     - ``io_ap_vec`` is sampled
   * - 9
     - ``ap_dm_valid``, ``ap_dm_meta``, ``ap_dm_x``
   * - 18
     - ``dm_io_valid``, ``dm_io_meta``, ``dm_io_llr``

Both units take one op per cycle without a stall. ``ap_sch_pf_ready`` is
high again from cycle 2 after a swap, so the next prefetch can start then.

Downlink precoding
~~~~~~~~~~~~~~~~~~

An op whose ``OPM_PATH`` field is ``PATH_DL`` runs the array as 64 x 16. It
takes one layer vector and produces one antenna vector, one op per cycle,
on the same four tiles and the same active coefficient set as an uplink op.
Tile t produces the antennas of lane t (antennas ``LANE_ANT`` t to
``LANE_ANT`` (t + 1) - 1).

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - io_ap_lvec
     - in
     - LVEC_W
     - layer vector of the op, layer 0 in the low bits, {Q, I} per layer
   * - ap_dl_valid
     - out
     - 1
     - result of a ``PATH_DL`` op
   * - ap_dl_meta
     - out
     - OPM_W
     - op record, unchanged
   * - ap_dl_job_start
     - out
     - 1
     - the result is the first vector of a DL job
   * - ap_dl_y
     - out
     - AVEC_W
     - antenna vector, antenna 0 in the low bits, {Q, I} per antenna

For antenna a of an op, with s[l] layer l of the layer vector (16-bit I and
Q, Q3.12), c[l][a] the coefficient of the active record at index
n = l x ``ANT`` + a (the same layout as w[k][a] above, so a ZF record stores
its precoder transposed) and s the record's shift (header bits [13:8]):

* Layers l at or above the op's layer count (``OPM`` layers field) are taken
  as s[l] = 0.
* Each product c[l][a] s[l] is exact, 29 bits per real or imaginary part.
* The sum acc_a over the ``LAY`` layers is exact, 33 bits for I and for Q at
  full size.
* y_a = sat16((acc_a + 2^(s-1)) >>> s) for s > 0 and y_a = sat16(acc_a) for
  s = 0, separately for I and Q. A shift of 33 or more gives 0.

Every antenna gets a value, whatever the record's layer count and mask. The
rounding and saturation are those of the uplink op.

A downlink record is prefetched, swapped in and dropped exactly as an MMSE
record. The first op of a batch decides how the active set is laid out on
the multipliers, so every op of a batch must have the path of the batch's
first op. Uplink, downlink and tile ops can otherwise follow one another in
any order, one per cycle.

.. list-table:: Downlink timing, cycles counted from the op issue
   :header-rows: 1

   * - cycle
     - event
   * - 0
     - ``sch_ap_op_valid`` with ``PATH_DL``, ``sch_io_lrd_valid``
   * - 1
     - the shadow set becomes active when the op has the first flag
   * - 2
     - ``io_ap_lvec`` is sampled
   * - 7
     - ``ap_dl_valid``, ``ap_dl_meta``, ``ap_dl_job_start``, ``ap_dl_y``

A ``PATH_DL`` op never raises ``ap_dm_valid``, and ``ap_dl_valid`` is low in
every cycle without a downlink result.

Tile ops
~~~~~~~~

A tile op of ``mtr_admm`` runs the array as ``TILES`` independent LAY x LAY
products x_t = A^-1 u_t with the arithmetic of the tile op in the ADMM
detection section. At full size tile t is array tile t, whose 16 x 16
multipliers form the products exactly as for their 16-antenna part of W y,
and its row sums are rounded without the cross-tile sum. At 8 antennas and
4 layers a 4 x 4 tile spans two 2-antenna lanes (lanes 2t and 2t + 1), and
their row sums are added before the rounding.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - adm_ap_tile_valid, adm_ap_tile_first, adm_ap_tile_tag
     - in
     - 1, 1, ADM_TAG_W
     - tile op, never in a cycle with ``sch_ap_op_valid``
   * - adm_ap_u
     - in
     - TVEC_W
     - u vectors, two cycles after the tile op
   * - ap_adm_valid, ap_adm_tag, ap_adm_x
     - out
     - 1, ADM_TAG_W, TVEC_W
     - tile op result and its tag, unchanged

The tile sets sit beside the full-op sets. A prefetch loads one of the two
tile shadow sets only for a record of kind ``KIND_ADMM``, and a tile op with
the first flag swaps in the older loaded one, as the tile op of the ADMM
detection section states. Full ops and tile ops can alternate cycle by
cycle, each with its own active set, so neither needs a reload.

.. list-table:: Tile op timing, cycles counted from ``adm_ap_tile_valid``
   :header-rows: 1

   * - cycle
     - event
   * - 0
     - ``adm_ap_tile_valid``, ``adm_ap_tile_first``, ``adm_ap_tile_tag``
   * - 1
     - the older loaded tile shadow set becomes active when the op has the
       first flag, and it is free again
   * - 2
     - ``adm_ap_u`` is sampled
   * - 7
     - ``ap_adm_valid``, ``ap_adm_tag``, ``ap_adm_x``

The tile latency of 7 cycles is the shortest the array allows. It is made
of two multiplier stages, two adder-tree stages and one stage that adds the
lane pair at 8 antennas, rounds, shifts and saturates. A downlink op takes
the same path.

ADMM prefetch
~~~~~~~~~~~~~

An ADMM record is read as an MMSE record and then, without a gap, the
``TREC_WORDS`` words of its side slot, from the address in the header's
slot field (header bits [63:48], the low ``CMEM_AW`` bits). Both parts use
the tenant of the prefetch. The side words and the header's tshift (bits
[45:40]) fill a free tile shadow set. ``ap_sch_pf_done`` pulses in the cycle
after the last side word returned, with ``ap_sch_pf_fault`` covering every
word and ``ap_sch_pf_kind`` the header's kind. A record of any other kind
is read without the side slot. A faulted header reads as kind 0
(``KIND_MMSE``), also the header of a DL record. The demapper and
``mtr_admm`` therefore never take the direction from the kind. They act
only on headers with ``ap_dm_hdr_ul`` high, and the kind of such a header
then picks the MMSE shadow set (``KIND_MMSE``, as a faulted header reads)
or the ADMM set of its slot (``KIND_ADMM``).

* A prefetch runs from the cycle after its accept until its last word has
  returned. ``ap_sch_pf_tready`` is therefore high in the cycle of
  ``ap_sch_pf_done`` of an MMSE or ZF record when a tile shadow set is
  free.
* ``ap_sch_pf_ready`` is high while no prefetch runs and the full shadow set
  is free.
* ``ap_sch_pf_tready`` is high while no prefetch runs and at least one of
  the two tile shadow sets is free. A set is loaded from the end of an ADMM
  prefetch until a tile op with the first flag takes it, or until a
  ``sch_ap_pf_drop`` of its record before the record was swapped in.
* ``ap_dm_hdr_aslot`` carries ``sch_ap_pf_aslot`` of the prefetch with the
  header, as ``ap_dm_hdr_job_start`` carries ``sch_ap_pf_job_start`` and
  ``ap_dm_hdr_ul`` carries ``sch_ap_pf_ul``.
* ``ap_dl_job_start`` is high with the result of the first op of a
  ``PATH_DL`` batch whose record was prefetched with
  ``sch_ap_pf_job_start``, and low in every other cycle. The flag is kept
  with the record in the shadow set, so a dropped record takes its flag
  with it.
* ``ap_dm_busy_next`` is high in cycle c when an op of ``PATH_MMSE`` is on
  ``ap_dm_valid`` in cycle c + 1. Full ops of ``PATH_ADMM`` leave on
  ``ap_dm_*`` as MMSE ops do.

Demapper model
~~~~~~~~~~~~~~

The filter output of layer k is x_k = mu_k s_k + e_k, where s_k is a
unit-energy TS 38.211 symbol and e_k has variance v_k. With norm = 2, 10,
42 and 170 for QPSK, 16-QAM, 64-QAM and 256-QAM, the equalized value in PAM
units is z = x_k sqrt(norm) / mu_k, whose I and Q parts are near the levels
+-1, +-3 and so on. The SINR is mu_k^2 / v_k. Per dimension the demapper
uses the piecewise-linear max-log form

* L(b0) = z,
* L(b2) = A - |L(b0)|, with A = 2, 4 and 8 for 16-QAM, 64-QAM and 256-QAM,
* L(b4) = A/2 - |L(b2)|,
* L(b6) = A/4 - |L(b4)|,

on the I part of z, and the same on the Q part for b1, b3, b5 and b7. Each
value is scaled by c = 2 SINR_k S / norm, where S is the LLR scale. A
positive LLR means the bit is more likely 0. Note that the exact max-log LLR
of the inner region is twice this, so S = 2.0 gives LLRs in natural units.

We fold the equalizer gain into the scale so that no reciprocal of mu_k is
needed. The LLRs are c z = K x_k and the thresholds c A = K t_k, with

   K = c sqrt(norm) / mu_k = 2 mu_k S / (v_k sqrt(norm)),
   t_k = mu_k A / sqrt(norm),

so the demapper works on x_k directly. A layer with mu_k = 0 gives zero
LLRs, and only v_k is inverted.

Per-layer parameters
~~~~~~~~~~~~~~~~~~~~

When a header arrives, the demapper computes for every layer k < ``LAY``,
from the header fields M = mu_k (unsigned Q1.15), V = v_k (16-bit
unsigned), E = vexp (8-bit signed) and Sr the LLR scale of the header's job
(unsigned Q8.8, below):

1. Variance floor. The variance v = V 2^(E-16) is raised to 2^-20 in the
   scale of x. With p the index of the leading one of V, the floor applies
   when V = 0 or p + E < -4, and then V' = 1 and E' = -4. Otherwise V' = V
   and E' = E.
2. Reciprocal. (mant, p') = ``mtr_recip`` of V' with a 16-bit input, as in
   the filter build section, so 1/V' = mant 2^-(23+p').
3. Gain. Q = M Sr mant, exact (at most 56 bits). G = 2 mu S / v is then
   Q 2^-(29+p'+E'). With n = bitlen(Q), the mantissa is
   mG = floor(Q / 2^(n-16)) (so 2^15 <= mG < 2^16) and the exponent
   gE = n - 45 - p' - E', so that G is mG 2^gE truncated to 16 bits.
   When Q = 0 (M = 0 or Sr = 0), G = 0 and every LLR of the layer is zero.

The LLR scale Sr of a header is chosen in the cycle the header arrives. It
is the tenant's committed ``CFG_LLR_SCALE`` of that cycle when the header is
the first of a job (``ap_dm_hdr_job_start`` high), and the scale of the
tenant's previous UL header otherwise, so every batch of a job uses one
value. The rule is given under when settings are sampled in the registers
section. The demapper keeps one held scale per tenant, which ``rst_n``
clears, and every UL header writes it. A DL header (``ap_dm_hdr_ul`` low)
neither reads nor writes it and loads no parameter set.

Per-op computation
~~~~~~~~~~~~~~~~~~

Each op uses the modulation of its op record. With mod the ``MOD_`` code
(0 to 3), the constant C(mod) = 46341, 41449, 40450, 40211 is
round(2^(16+mod) / sqrt(norm)). For every layer k below the op's layer
count:

1. Gain. P = mG C(mod), a 32-bit product with 2^30 <= P < 2^32. When bit 31
   of P is set, Km = floor(P / 2^16) and eK = gE - mod, otherwise
   Km = floor(P / 2^15) and eK = gE - mod - 1. K is Km 2^eK with
   2^15 <= Km < 2^16. When eK > -3, K saturates: Km = 65535 and eK = -3.
   For G = 0, Km = 0 and eK = -3.
2. Threshold. For mod >= 1, t = floor(M C(mod) / 2^17), the threshold in
   units of 2^-14 of x (at most 20,723).
3. Scaled values in units of 1/16 LLR, for the I part X of x_k (and the Q
   part alike):

   * w = floor(X Km / 2^(8-eK)),
   * T = floor(t Km / 2^(10-eK)).

   The shifts are at least 11 and 13. The products are at most 32 bits, so
   w is in [-2^20, 2^20] and T below 2^18.
4. Piecewise values, exact integers: L0 = w, L2 = T - |L0|,
   L4 = floor(T/2) - |L2|, L6 = floor(T/4) - |L4|.
5. LLR = sat6(floor((L + 8) / 16)), so in [-32, 31].

The I part gives the even bits (b0 = L0, b2 = L2, b4 = L4, b6 = L6) and the
Q part the odd bits (b1, b3, b5, b7). A modulation with q bits per symbol
(2, 4, 6, 8) uses b0 to b(q-1).

Label check
^^^^^^^^^^^

The bit labels follow the TS 38.211 modulation mapper. QPSK maps
d = ((1 - 2b0) + j(1 - 2b1)) / sqrt(2) and 16-QAM maps
d = ((1 - 2b0)(2 - (1 - 2b2)) + j(1 - 2b1)(2 - (1 - 2b3))) / sqrt(10). For
the I part of 16-QAM the level is 1 or 3 when b2 is 0 or 1, so
L(b2) = 2 - |z| is positive for the inner level, as it must be. The same
nesting 8 - (1 - 2b2)(4 - (1 - 2b4)(2 - (1 - 2b6))) for 256-QAM gives
b4 = 0 on the levels 5, 7, 9, 11 and b6 = 0 on 3, 5, 11, 13, which are the
points where L(b4) and L(b6) are positive. An exact constellation point at
high SINR therefore demaps to LLRs whose signs are the mapped bits.

LLR vector
~~~~~~~~~~

``dm_io_llr`` carries the LLRs of one op, LLR j in bits [6j +: 6]. Layer 0
comes first and, within a layer, b0 to b(q-1), so LLR j is bit j mod q of
layer floor(j / q). Only layers below the op's layer count produce LLRs, so
an op yields L q LLRs and every higher bit of ``dm_io_llr`` is zero.
``dm_io_meta`` is the op record unchanged.

Parameter swap
~~~~~~~~~~~~~~

The demapper keeps the raw fields of one pending header, a shadow set and
an active set of per-layer parameters. The pending header is computed into
the shadow set once the shadow set is free, and the op with the first flag
makes it active. Two ``mtr_recip`` instances take two layers per cycle, so
the shadow set is complete ``LAY`` / 2 + 10 cycles after it was started (18
at full size).

A header can arrive before the previous batch has swapped at the
demapper, because the array swaps eight cycles earlier. The computation
then waits for the shadow set, and it also waits while the computation of
an earlier header (possibly a dropped one) is still running.

Counted from the accept of a prefetch in cycle a, the header reaches the
demapper in a + 4 and the computation starts in a + 5 at the earliest. It
starts by a + 7 when the previous batch's first op issued by a - 3 (its swap
frees the shadow set ten cycles after that op) and the previous prefetch was
accepted by a - (``LAY`` / 2 + 11). The shadow set can then be swapped in
from a + ``LAY`` / 2 + 18, so the first op of the batch must not issue
before a + ``LAY`` / 2 + 9. The scheduler keeps both spacings (``DM_FIRST``
and ``DM_GAP`` in the scheduling section). At the full size the prefetch
alone puts the first op at a + 29 or later, so the computation never delays
an op there. At 8 antennas and 4 layers the record has only 4 words, so the
first op issues at a + 11 at the earliest, four cycles after
``ap_sch_pf_done``.

Ports of mtr_demap
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ap_dm_hdr_valid, ap_dm_hdr, ap_dm_hdr_tenant, ap_dm_hdr_aslot
     - in
     - 1, CMEM_W, TEN_W, 1
     - record header from ``mtr_apply``
   * - ap_dm_hdr_job_start
     - in
     - 1
     - the header's batch is the first of its job
   * - ap_dm_hdr_ul
     - in
     - 1
     - the header's batch belongs to an UL job, the demapper ignores a
       header with this bit low
   * - ap_dm_valid, ap_dm_meta, ap_dm_x
     - in
     - 1, OPM_W, LVEC_W
     - array result, demapped when its path is ``PATH_MMSE``
   * - sch_ap_pf_drop
     - in
     - 1
     - the prefetched record is abandoned
   * - adm_dm_valid, adm_dm_meta, adm_dm_x
     - in
     - 1, OPM_W, LVEC_W
     - final ADMM vector
   * - csr_cfg_llr_scale
     - in
     - TEN x 16
     - committed LLR scales
   * - dm_io_valid, dm_io_meta, dm_io_llr
     - out
     - 1, OPM_W, LLR_VEC_W
     - LLRs of one op, nine cycles after its input
