The coefficient memory (``mtr_cmem``) holds the filter records of every
tenant. It is ``CMEM_DEPTH`` words of ``CMEM_W`` bits (8,192 words of 1,024
bits at full size, 256 words of 256 bits in the layout build), built from
``CMEM_SUBS`` single-port sub-banks of ``CMEM_SUB_DEPTH`` words (32 sub-banks
of 256 words at full size, 8 of 32 in the layout build). Word address ``a`` is placed in sub-bank
``a mod CMEM_SUBS`` at row ``a / CMEM_SUBS``, so consecutive words of a record
fall in different sub-banks.

Two requesters use the memory. ``mtr_apply`` reads records for its prefetch
at up to one word per cycle, and ``mtr_filt`` writes records at up to one word
per cycle. Both carry the tenant with every access, and every access is
checked against that tenant's partition.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ap_cm_rd_valid, ap_cm_rd_tenant, ap_cm_rd_addr
     - in
     - 1, TEN_W, CMEM_AW
     - prefetch read request, never refused
   * - cm_ap_rd_valid, cm_ap_rd_data, cm_ap_rd_fault
     - out
     - 1, CMEM_W, 1
     - read answer, exactly two cycles after the request
   * - flt_cm_wr_valid
     - in
     - 1
     - record write request, transfers under the collision rule below
   * - flt_cm_wr_tenant, flt_cm_wr_addr, flt_cm_wr_data
     - in
     - TEN_W, CMEM_AW, CMEM_W
     - record write payload, held until the write transfers
   * - cm_flt_fault, cm_flt_fault_tenant
     - out
     - 1, TEN_W
     - an accepted write was dropped by the partition check
   * - sch_cm_claim_*, cm_sch_claim_*
     - in, out
     - see the port contract
     - bank claim for an EST job, answered in the same cycle
   * - sch_cm_ready_*, sch_cm_cancel_*
     - in
     - 1, TEN_W, 1
     - end of an EST job
   * - sch_cm_bind_*, cm_sch_bind_*
     - in, out
     - see the port contract
     - bank bind for a data job, answered in the same cycle
   * - sch_cm_rel_valid, sch_cm_rel_tenant, sch_cm_rel_bank
     - in
     - 1, TEN_W, 1
     - drop one reference
   * - csr_host_cmem_base, csr_host_cmem_limit
     - in
     - TEN x (CMEM_AW + 1)
     - partition of each tenant
   * - csr_ten_rst
     - in
     - TEN
     - tenant soft reset pulse
   * - cm_csr_ev_*
     - out
     - 1, TEN_W, 4, 4, 8, 16
     - partition fault events (``EL_CMEM``)
   * - cm_csr_cnt_rdfault, cm_csr_cnt_wrfault
     - out
     - TEN, TEN
     - fault counter pulses

Partitions
~~~~~~~~~~

Tenant T owns the words ``base_T <= a < limit_T``, with ``base_T`` and
``limit_T`` taken from ``csr_host_cmem_base`` and ``csr_host_cmem_limit`` in
the cycle the access reaches the SRAM (one cycle after it is presented). An
empty partition (``limit_T <= base_T``) owns no word. The host page keeps the
partitions disjoint. The check is made on every read and every write:

* A read outside the partition does not enable any sub-bank. Its answer has
  ``cm_ap_rd_fault`` high and ``cm_ap_rd_data`` zero.
* A write outside the partition is accepted by the handshake as usual and
  then dropped. ``cm_flt_fault`` pulses with the tenant two cycles after the
  acceptance, which is one cycle after the write reached its sub-bank.
* Both raise an ``EL_CMEM`` event for the tenant of the access and for no
  other tenant.

No sub-bank is ever enabled for an access of tenant T unless the address is
inside tenant T's partition in that cycle.

Timing and collisions
~~~~~~~~~~~~~~~~~~~~~

A read presented in cycle t reaches its sub-bank in cycle t+1, and its answer
(``cm_ap_rd_valid`` high) is on the outputs in cycle t+2. Reads are never
refused and never delayed.

A write transfers in a cycle where ``flt_cm_wr_valid`` is high, except when
``ap_cm_rd_valid`` is high and the read and the write address the same
sub-bank (``ap_cm_rd_addr mod CMEM_SUBS == flt_cm_wr_addr mod CMEM_SUBS``),
and reaches its sub-bank in the next cycle. There is no ready signal:
``mtr_filt`` sees the same read request and applies the same rule, so both
units agree on the cycle in which a write transfers. The
collision rule looks only at the sub-bank bits. It does not depend on the
tenants, on the partitions or on whether either access will fault, so a
write never waits on a condition of any tenant. Because a prefetch reads
consecutive addresses, a waiting write is accepted in the next cycle unless
the read stream itself stays on that sub-bank.

A read and an accepted write to the same word in one cycle cannot meet in the
SRAM (the write was refused). A read of a word written earlier returns the
new data when the write transferred at least one cycle before the read was
presented.

Fault events
~~~~~~~~~~~~

Each fault is reported on ``cm_csr_ev_*`` with ``src`` = ``EL_CMEM``,
``tag`` zero and ``info`` the word address (zero-extended). The code is 0 for
a read and 1 for a write. A read fault is reported two cycles after the read
was presented. A write fault is reported two cycles after the write was
accepted (with its ``cm_flt_fault`` pulse), unless a read fault is reported in
that cycle. Then it waits in a pending flag of its tenant, and pending write
faults are reported, lowest tenant first, in cycles without a new fault to
report. A write fault of a tenant whose pending flag is already set is merged
into it (the pending address is kept). A soft reset of tenant T clears T's
pending flag, and a pending fault of T is not reported after the cycle of the
reset.

Because events can merge, the fault counter is fed by two pulse vectors
instead: ``cm_csr_cnt_rdfault`` (TEN) pulses for tenant T in the cycle a read
fault of T is reported on ``cm_ap_rd_fault``, and ``cm_csr_cnt_wrfault``
(TEN) in the cycle a write fault of T is reported on ``cm_flt_fault``.
``CNT_CMEM_FAULT`` counts both, so it gains two in a cycle where both pulse.

Banks
~~~~~

Each tenant has two banks inside its partition. With ``half = floor((limit_T -
base_T) / 2)``, bank 0 starts at ``base_T`` and bank 1 at ``base_T + half``.
For an empty partition ``half`` is zero.
A bank holds ``floor(half / REC_WORDS)`` records, and ``mtr_sched`` validates
an EST job against that count. ``cm_sch_claim_base`` and ``cm_sch_bind_base``
return the bank start from a register per bank, which follows the partition
one cycle later. The answer in the cycle of the request is therefore only a
multiplexer. The host changes a partition only while its tenant is disabled,
but the admitted jobs of a disabled tenant still run, so a claim or bind of
that tenant in the first cycle after the write returns the start of the old
partition. The host must therefore let the tenant's jobs drain before it moves
the partition. The partition check of every access uses the new values from
that cycle on, whatever the bank answers were.

Every bank has this state, all of it cleared by ``rst_n``:

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - state
     - 2
     - empty, building or ready
   * - tag
     - 8
     - slot tag, the first slot the bank serves
   * - kind
     - 2
     - ``KIND_`` code of the EST job
   * - layers
     - LAY_W
     - layer count
   * - mask
     - 4
     - antenna group mask
   * - bundle
     - 2
     - bundle code
   * - prb0, nprb
     - 9, 9
     - first PRB and PRB count of the EST job
   * - refs
     - 5
     - number of data jobs bound to the bank

The fields from tag to nprb are written by a granted claim and are returned by
a granted bind. Each tenant also keeps a ``last`` bit naming the bank that
became ready most recently.

**Newer bank.** Of two ready banks of one tenant with tags ``t0`` and ``t1``,
bank 0 is the newer when ``(t0 - t1) mod 256`` is in 1 to 127, bank 1 is the
newer when it is in 129 to 255, and the bank named by ``last`` is the newer
when it is 0 or 128.

**Claim.** A bank is free for a claim when its ``refs`` is zero, its state is
not building, and it is not granted to a bind in the same cycle. The claim is
granted (``cm_sch_claim_ok``) when at least one bank is free:

* one free bank: that bank;
* two free banks, both ready: the bank that is not the newer;
* two free banks, one ready: the one that is not ready;
* two free banks, both empty: bank 0.

The granted bank becomes building with the slot tag and fields of the claim
and ``refs`` zero. A refused claim changes nothing.

**Ready and cancel.** ``sch_cm_ready_valid`` turns a building bank ready and
sets ``last`` to it. ``sch_cm_cancel_valid`` turns a building bank empty. Both
are ignored for a bank that is not building. A ready and a cancel of one bank
in one cycle leave it empty.

**Bind.** A bank is a candidate for a bind with target slot ``s`` when it is
ready and ``(s - tag) mod 256 < 128``. The bind is granted (``cm_sch_bind_ok``)
when there is a candidate. With one candidate that bank is bound, with two
the newer. The granted bank's ``refs`` goes up by one. The answer fields are
zero when the bind is refused.

**Release.** ``sch_cm_rel_valid`` takes one off ``refs`` of the bank, and is
ignored when ``refs`` is zero. A bind and a release of one bank in one cycle
leave ``refs`` unchanged. A bank is therefore free for the next EST job only
once every data job bound to it has released it.

Claim and bind answers are computed from the bank state at the start of the
cycle, except that the claim also sees the same cycle's bind (above). A
ready, cancel or release in that cycle takes effect from the next cycle. The
requests of one tenant in one cycle (one claim, one bind, one release, one
ready, one cancel) all apply.

**Soft reset.** In the cycle ``csr_ten_rst`` is high for tenant T, T's claim
and bind are refused, T's other requests are ignored, and both of T's banks
become empty with ``refs`` zero. The records in the SRAM are left as they
are.

Records
~~~~~~~

The record of group g of a bank is ``REC_WORDS`` (25) words at bank start
+ ``REC_WORDS`` x g. Word 0 is the header and words 1 to ``REC_CWORDS`` (24)
hold the coefficients. Words 1 to 24 are read as one vector of
``COEF_SET_W`` bits (24,576 at full size), word 1 in the low bits. The
coefficient of layer k and antenna a has index n = k x ``ANT`` + a and takes
bits [24n +: 24] as ``{Q[11:0], I[11:0]}``. Coefficients of layers at or above
the group's layer count, and of masked antennas, are zero.

.. list-table:: Header word
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [1:0]
     - kind
     - record kind: ``KIND_MMSE``, ``KIND_ADMM`` or ``KIND_ZF``, never
       ``KIND_AUTO``
   * - [13:8]
     - shift
     - coefficient shift of the apply array, 0 to 63
   * - [20:16]
     - layers
     - layer count L of the group
   * - [24]
     - floor
     - a pivot of this group was raised to the floor
   * - [39:32]
     - vexp
     - signed exponent of the v fields
   * - [63:48]
     - side slot
     - absolute cmem word address of the ADMM side slot, zero for other
       kinds
   * - [64 + 32k +: 16]
     - mu_k
     - gain of layer k, unsigned Q1.15
   * - [80 + 32k +: 16]
     - v_k
     - error variance mantissa of layer k

Bits not listed are zero, as are mu_k and v_k for k >= L. The array computes
``x_k = sat16(round(sum_a w[k][a] y[a] >> shift))`` per I and Q, so the
filter value of a coefficient is ``w x 2^-(shift + 12)`` in units of a
Q3.12 output per LSB of input. The gain and variance describe the filter
actually built: ``x_k = mu_k s_k + e_k`` with unit-energy symbols s, where
``e_k`` (interference and noise) has variance ``v_k x 2^(vexp - 16)``. How
each field is computed is in the filter build section.

A ZF record holds the precoder of the group, coefficient [layer k][antenna a]
being entry P[a][k]. Its header has kind, shift, layers and the floor bit,
and the array computes ``out[a] = sat16(round(sum_k w[k][a] s[k] >> shift))``
from Q3.12 layer samples s (the ZF precoder in the filter build section).

ADMM and AUTO banks have a side area after their records, at bank start +
``REC_WORDS`` x G where G is the job's group count. It holds inverse slots of
``SIDE_WORDS`` = ceil(3 ``LAY`` / 8) words (6 at full size). Slot s starts at
side area + ``SIDE_WORDS`` x s and holds the full A^-1 matrix of one group as
``LAY`` x ``LAY`` 12-bit complex entries, entry (i, j) at index n = i x
``LAY`` + j in bits [24n +: 24]. An ADMM bank has one slot per group (slot g
for group g), an AUTO bank min(G, b) for the own ADMM budget b of its EST job,
of which the groups that choose ADMM take the first ones in group order, at
most the job's effective budget (see the scheduling section). The slot contents and the header
fields of an ADMM record are defined in the ADMM detection section.
