.. _registers:

The block has one APB slave with 32-bit data. The host page sits at
0x0000 and tenant t's page at 0x1000 * (t + 1). Bits [1:0] of ``paddr`` are
ignored. An access completes with ``pready`` high in the second cycle of
the access phase (one wait state), with three exceptions. A write to ``DESC2``
completes when the scheduler has validated the descriptor, with exactly
eight wait states. A write to
``SYM_CYCLES``, or to ``TEN_EN`` that sets a bit, completes after the host
checks with exactly seven wait states. A read of ``DL_CLIP_a`` or
``DL_POWER_a`` completes one cycle later than others (two wait states),
because the request to ``mtr_dlout`` is registered before it leaves the
block. A read returns the value that the register holds in the first cycle
of the access phase. A read of an offset that no
table below lists returns zero, and a write to it is ignored. Neither raises
``pslverr``. Bits not listed in a register read as zero.

Access types: RO read only, RW read and write, RS read with a side effect
(the read pops a queue), W1C write one to clear, W1S write one to set.

Host page
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x4D545201
     - block identifier and version
   * - 0x004
     - PARAMS
     - RO
     - build
     - [7:0] ANT, [15:8] LAY, [23:16] TEN
   * - 0x008
     - TEN_EN
     - RW
     - 0
     - bit t enables tenant t
   * - 0x00C
     - TEN_RST
     - W1S
     - 0
     - bit t starts a soft reset of tenant t, reads one while it lasts
   * - 0x010
     - SYM_CYCLES
     - RW
     - 11400
     - [15:0] symbol length in cycles
   * - 0x014
     - HOST_IRQ_STATUS
     - W1C
     - 0
     - [0] misaligned antenna beat, [1] refused host setting
   * - 0x018
     - HOST_IRQ_ENABLE
     - RW
     - 0
     - same bits as HOST_IRQ_STATUS
   * - 0x01C
     - LOCKSTEP_COUNT
     - RO
     - 0
     - cycles in which antenna lane beats were dropped as misaligned
   * - 0x020
     - HOST_ERR_LOG
     - RS
     - 0
     - pops the oldest host error-log entry
   * - 0x024
     - HOST_ERR_COUNT
     - RO
     - 0
     - [4:0] entries in the host error log, [31] an entry was lost
   * - 0x028
     - reserved
     - RO
     - 0
     - reads zero, writes are ignored
   * - 0x02C
     - TEN_STATUS
     - RO
     - 0
     - bit t: tenant t is counted, bit 8 + t: tenant t's egress is busy
   * - 0x040 + 0x40 t
     - CMEM_BASE
     - RW
     - 0
     - [13:0] first cmem word of tenant t ([8:0] in the layout build)
   * - 0x044 + 0x40 t
     - CMEM_LIMIT
     - RW
     - 0
     - [13:0] first cmem word after tenant t's partition ([8:0] in the layout
       build)
   * - 0x048 + 0x40 t
     - AING_BASE
     - RW
     - 0
     - [11:0] first antenna ingress vector of tenant t
   * - 0x04C + 0x40 t
     - AING_SIZE
     - RW
     - 0
     - [11:0] antenna ingress vectors of tenant t
   * - 0x050 + 0x40 t
     - LING_BASE
     - RW
     - 0
     - [11:0] first layer ingress vector of tenant t
   * - 0x054 + 0x40 t
     - LING_SIZE
     - RW
     - 0
     - [11:0] layer ingress vectors of tenant t
   * - 0x058 + 0x40 t
     - EGR_BASE
     - RW
     - 0
     - [12:0] first egress beat of tenant t
   * - 0x05C + 0x40 t
     - EGR_SIZE
     - RW
     - 0
     - [12:0] egress beats of tenant t
   * - 0x060 + 0x40 t
     - RSV
     - RW
     - 0
     - [15:0] reserved array cycles per symbol R_T
   * - 0x064 + 0x40 t
     - FBUD
     - RW
     - 0
     - [7:0] filter budget F_T in groups per slot
   * - 0x068 + 0x40 t
     - RATE
     - RW
     - 0
     - [7:0] peak arrival rate r_T in 1/256 vectors per cycle

A tenant is counted while its ``TEN_EN`` bit is set and while it is live,
that is, while it has admitted jobs whose completion entries have not been
written yet. The per-tenant host registers (0x040 to 0x068 + 0x40 t) of a
counted tenant are locked. A write to one of them is refused with
``pslverr``, sets HOST_IRQ_STATUS bit 1 and logs an ``EL_CONFIG`` entry with
the tenant in the tag field, and the register keeps its value. A disabled
tenant therefore stays locked, and stays in the sums of the host checks,
until its last admitted job has ended.

A tenant's egress is busy while the egress still holds a beat of it that
has not transferred on ``llr_m``, an open packet or a RESET beat owed (see
the streams section, egress partitions). This includes packets that a soft
reset keeps. While a tenant is counted or its egress is busy, its
``EGR_BASE``, ``EGR_SIZE`` and ``RATE`` are locked in the same way, and its
egress partition stays in the egress overlap rule of the host checks,
because its last beats still leave through that partition with RATE as
their weight. A tenant that is busy but not counted enters no other rule,
and its other host registers are unlocked.

The lock and the checks take ``TEN_EN`` and live as they are in the first
cycle of the access phase. The egress state reaches the host page through
a register, so they take it as it was one cycle earlier. In cycle n the host
page sees tenant t's egress as busy when the egress held anything of t in
cycle n - 2, where a beat that transfers on ``llr_m`` in that cycle no longer
counts. An access therefore sees the egress of t empty when its first access
cycle comes two or more cycles after the handshake of t's last beat.
``TEN_STATUS`` is loaded in every cycle with the counted and busy bits of
that cycle, so a read returns them as they were in its setup cycle. Before
the host gives a tenant's egress range to another tenant, it polls
``TEN_STATUS`` until that tenant's busy bit is clear. Its other partitions
can be given away as soon as it is no longer counted. A tenant becomes busy
only while it is live, so the rise of the busy bit needs no timing of its
own.

Host checks
^^^^^^^^^^^

We check the settings whenever a write changes a term of the rules. A
per-tenant register can change only while its tenant is not counted. Such a
tenant enters no rule, except with its egress partition while its egress is
busy, and then ``EGR_BASE`` and ``EGR_SIZE`` are locked. So the checks run
on two writes: a write of ``SYM_CYCLES`` and a write of ``TEN_EN`` that sets
a bit. The written value is applied only when every rule below holds with
it, for every tenant enabled after the write. The checks take each
tenant's counted and busy bits at the instants given above.

With n the number of counted tenants, Q_u = max(1, RSV_u >> ``QSHIFT``) the
turn quantum of tenant u (the quantum of the batch arbiter, see the
scheduling section) and SQ the sum of Q_u over the counted tenants, the
rules are:

* the sum of RSV over the counted tenants is at most ``SYM_CYCLES``;
* every partition of an enabled tenant lies inside its memory
  (CMEM_BASE < CMEM_LIMIT <= CMEM_DEPTH, and base + size at most the depth
  for the antenna ring, the layer ring and the egress partition);
* no partition of an enabled tenant shares an entry with the same partition
  of another counted tenant, and no egress partition of an enabled tenant
  shares an entry with that of another tenant whose egress is busy (a
  partition of size zero shares none);
* EGR_SIZE >= 2 for every enabled tenant;
* share check, for every enabled tenant T:
  RATE_T x SQ x F_T <= 256 x Q_T, where F_T = 2 when
  2 x Q_T < ``BATCH_HOLD`` (a short quantum) and F_T = 1 otherwise;
* ring check, for every enabled tenant T and for both AING_SIZE and
  LING_SIZE:
  256 x (SIZE - ``RING_FIX``) >= RATE_T x (``RING_HOLD`` +
  2 (n - 1) ``TILE_MAX`` + 2 (SQ - Q_T) + (n - 1) (``COST_MAX`` - 1)).

Note that the ring check asks for at least ``RING_FIX`` entries in both
rings of every enabled tenant, also at RATE 0 and also for a tenant that
sends no DL jobs.

.. list-table::
   :header-rows: 1

   * - constant
     - full size
     - 8 antennas, 4 layers
   * - ``QSHIFT``
     - 5
     - 5
   * - ``BATCH_HOLD``
     - 48
     - 48
   * - ``TILE_MAX``
     - 96
     - 192
   * - ``COST_MAX``
     - 144
     - 240
   * - ``RING_FIX``
     - 192
     - 192
   * - ``RING_HOLD``
     - 96
     - 96

A write that fails a rule is refused as a whole: ``pslverr``,
HOST_IRQ_STATUS bit 1 and an ``EL_CONFIG`` entry whose tag field holds the
written enable mask (``TEN_EN``) or 0xFF (``SYM_CYCLES``). No register
changes.

The share check makes RSV follow RATE as well as cost. Beside an ADMM
carrier at RSV 5,883 (Q 183), an MMSE carrier at RATE 100 is refused at
RSV 3,744 (Q 117) and accepted from RSV 3,776 (Q 118). A short quantum
(below 24, RSV below 768) is checked at twice its rate, because a round
end with a shift of two or more can cut its raise at Q_T. With quanta 51,
41, 31 and 23 (SQ 146) the last tenant is accepted at RATE 20
(2 x 20 x 146 = 5,840 <= 5,888) and refused at RATE 21 (6,132), although
the single check would pass up to RATE 40. The ring window, the ring sizes
of typical mixes and the reason for the doubled check are worked out in
the microarchitecture document (Microarchitecture, section Ingress
backlog).

Both checks use products and compares only. SQ is at most 4 x 2,047, so
RATE_T x SQ x F_T fits 22 bits, and the ring window
``RING_HOLD`` + 2 (n - 1) ``TILE_MAX`` + 2 (SQ - Q_T) + (n - 1)
(``COST_MAX`` - 1) fits 16 bits at both sizes.

A write of ``TEN_EN`` that only clears bits is applied at once with one
wait state, because removing a tenant can only relax every rule. A disabled
tenant's beats are dropped and counted, and its pushes are refused with
``VE_DISABLED``. Jobs already admitted run on. They keep the vectors already
in the tenant's rings and their open packets, so each one ends normally, or
with DEADLINE at its deadline.

Tenant page
~~~~~~~~~~~

Configuration registers (offsets 0x000 to 0x02C and the ``DL_GAIN``
registers) are written into a shadow copy. A write of one to ``COMMIT``
requests a commit, and at the next slot strobe every shadow value of the
tenant at offsets 0x000 to 0x02C becomes the committed value in one cycle.
A write lands at the end of the first cycle of its access phase, the cycle
before ``pready``. A write whose first access cycle is the committing strobe
cycle therefore stays in the shadow copy until the next commit, and one
whose ``pready`` cycle is the strobe cycle is committed at that strobe. A
write of ``COMMIT`` follows the same rule: one whose first access cycle is
the strobe cycle or later waits for the next strobe.
The ``DL_GAIN`` registers are copied later, at the start of the tenant's
next DL job (see when settings are sampled). A read of a configuration
register returns the shadow value. The committed values drive the
datapath.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - CFG_NPRB
     - RW
     - 273
     - [8:0] carrier width in PRBs
   * - 0x004
     - CFG_BUNDLE
     - RW
     - 1
     - [1:0] bundle code, 2 << code PRBs per group
   * - 0x008
     - CFG_KINDS
     - RW
     - 0x1
     - [3:0] allowed EST kinds, one bit per kind code
   * - 0x00C
     - CFG_RHO
     - RW
     - 0
     - noise variance in LSB^2 of the antenna samples
   * - 0x010
     - CFG_FLOOR
     - RW
     - 0
     - pivot floor in LSB^2 of the antenna samples
   * - 0x014
     - CFG_LLR_SCALE
     - RW
     - 0x0100
     - [15:0] LLR scale, unsigned Q8.8
   * - 0x018
     - CFG_UL_DEADLINE
     - RW
     - 11400
     - [15:0] UL deadline, cycles after the target symbol strobe
   * - 0x01C
     - CFG_DL_LEAD
     - RW
     - 0
     - [15:0] DL lead, cycles before the target symbol strobe
   * - 0x020
     - CFG_ADMM_BUDGET
     - RW
     - 0
     - [7:0] own ADMM budget of the jobs pushed after the commit
   * - 0x024
     - CFG_AUTO_THR
     - RW
     - 0
     - AUTO threshold on the minimum pivot
   * - 0x028
     - CFG_ZF_SIGMA2
     - RW
     - 0
     - ZF noise variance sigma^2, scale as in the filter build section
   * - 0x02C
     - CFG_ZF_POWER
     - RW
     - 0
     - ZF total transmit power P, scale as in the filter build section
   * - 0x03C
     - COMMIT
     - W1S
     - 0
     - [0] commit requested, clears at the committing slot strobe
   * - 0x040
     - DESC0
     - RW
     - 0
     - descriptor word 0
   * - 0x044
     - DESC1
     - RW
     - 0
     - descriptor word 1
   * - 0x048
     - DESC2
     - RW
     - 0
     - descriptor word 2, a write pushes the descriptor
   * - 0x050
     - CQ_HEAD
     - RS
     - 0
     - pops the oldest completion entry, zero when empty
   * - 0x054
     - CQ_COUNT
     - RO
     - 0
     - [4:0] entries in the completion queue
   * - 0x058
     - STATUS
     - RO
     - 0
     - scheduler status of the tenant
   * - 0x060
     - ERR_LOG
     - RS
     - 0
     - pops the oldest error-log entry, zero when empty
   * - 0x064
     - ERR_COUNT
     - RO
     - 0
     - [4:0] entries in the error log, [31] an entry was lost
   * - 0x080
     - CNT_ADMIT
     - RO
     - 0
     - jobs admitted
   * - 0x084
     - CNT_DONE
     - RO
     - 0
     - jobs completed with status OK
   * - 0x088
     - CNT_REFUSED
     - RO
     - 0
     - descriptors refused at push
   * - 0x08C
     - CNT_DROP
     - RO
     - 0
     - ``ul_ant_s`` and ``lay_s`` vectors dropped
   * - 0x090
     - CNT_EST_DROP
     - RO
     - 0
     - ``est_s`` rows dropped
   * - 0x094
     - CNT_PIVOT
     - RO
     - 0
     - groups that hit the pivot floor, counted by ``mtr_ldl`` at the end of
       the factorization (a group dropped later still counts)
   * - 0x098
     - CNT_CMEM_FAULT
     - RO
     - 0
     - cmem accesses refused by the partition check
   * - 0x09C
     - CNT_ADMM_ITER
     - RO
     - 0
     - ADMM batch iterations run
   * - 0x0A0 + 4 s
     - CNT_ABORT_s
     - RO
     - 0
     - jobs ended with status s, for s from 1 to 7
   * - 0x0C0
     - IRQ_STATUS
     - W1C
     - 0
     - [0] completion posted, [1] error logged, [2] pivot floor hit,
       [3] DL power report latched, [4] DL sample clipped
   * - 0x0C4
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x0E0 + 8 b
     - CNT_AUTO_MMSE_b
     - RO
     - 0
     - AUTO groups built as MMSE into bank b, for b = 0, 1
   * - 0x0E4 + 8 b
     - CNT_AUTO_ADMM_b
     - RO
     - 0
     - AUTO groups built as ADMM into bank b
   * - 0x100
     - RANK0
     - RO
     - 0
     - user ranking, rank r in bits [4r +: 4] for r from 0 to 7, zero for
       r >= ``LAY``
   * - 0x104
     - RANK1
     - RO
     - 0
     - user ranking, rank r in bits [4(r - 8) +: 4] for r from 8 to 15,
       zero for r >= ``LAY``
   * - 0x110
     - DL_REPORT
     - RO
     - 0
     - [3:0] job id of the last power report, [31:16] reports latched
   * - 0x400 + 4 a
     - DL_GAIN_a
     - RW
     - 0x00004000
     - gain of antenna a, [15:0] gI and [31:16] gQ, signed with 14 fraction
       bits
   * - 0x600 + 4 a
     - DL_CLIP_a
     - RS
     - 0
     - [15:0] clips of antenna a, saturating, the read clears it
   * - 0x800 + 4 a
     - DL_POWER_a
     - RO
     - 0
     - power report of antenna a, floor(S / 4096) for the sum S of
       zI^2 + zQ^2 over the last DL job

The per-antenna registers exist for a from 0 to ``ANT`` - 1. Their
arithmetic and the rules for clips and reports are in the downlink section.
The AUTO counters count the ``flt_csr_auto`` pulses of the tenant by bank
and choice. ``mtr_filt`` sends one pulse for every AUTO group whose header
word is written to cmem, so a group that a soft reset drops, or whose header
the partition check refuses, is not counted. ``CNT_ADMM_ITER`` counts the
tenant's ``adm_csr_cnt_iter`` pulses. ``DL_REPORT`` bits [31:16] count reports modulo 65,536, so software
can tell a new report from the one it read before.

Counters are 32 bits, wrap, and are cleared only by ``rst_n``, except
``DL_CLIP_a``. ``irq_tenant``
bit t is high while (IRQ_STATUS & IRQ_ENABLE) of tenant t is non-zero, and
``irq_host`` likewise for the host page.

When settings are sampled
~~~~~~~~~~~~~~~~~~~~~~~~~

A unit never reads a committed setting in the middle of the work it applies
to. Each setting is sampled at one instant, listed below, and the sampled
value stays with the job or group to its end. A commit changes the
committed value at the end of the ``slot_stb`` cycle, so an instant that
falls in the strobe cycle itself still samples the old value, and an instant
in the cycle after it samples the new one.

The push of a descriptor is the cycle of ``csr_sch_push_valid``. The
values sampled then are kept with the queued job, so a commit while the job
waits in its queue or runs does not reach it. Only jobs pushed after the
strobe cycle see the new values, and the settings of one tenant never
enter the jobs of another.

The EST job start of tenant t is the first cycle in which
``sch_gr_est_act[t]`` is high for the job, that is, ``sch_gr_est_act[t]``
is high and in the cycle before it was low or ``sch_gr_est_jid`` of t was
different. Every group of the job uses the values sampled then, in
``mtr_gram``, ``mtr_ldl`` and ``mtr_filt`` alike, even when a commit falls
between two groups or between two stages of one group. The values travel
with the group tag (see the filter build section).

.. list-table::
   :header-rows: 1

   * - setting
     - unit
     - instant
   * - ``CFG_NPRB``, ``CFG_BUNDLE``, ``CFG_KINDS``
     - ``mtr_sched``
     - push of the descriptor (validation, cost, bundle of the job)
   * - ``CFG_ADMM_BUDGET``
     - ``mtr_sched``
     - push of the descriptor (own budget of the job: side area of an EST
       job, and through b* and the effective budget the cost of AUTO UL
       jobs and the AUTO choice of the bank, see ADMM budgets of AUTO jobs
       in the scheduling section)
   * - ``CFG_AUTO_THR``
     - ``mtr_filt``
     - EST job start (AUTO choice)
   * - ``CFG_RHO``, ``CFG_FLOOR``
     - ``mtr_gram``
     - EST job start (bound m, N(rho), N(floor))
   * - ``CFG_ZF_SIGMA2``
     - ``mtr_gram``
     - EST job start (alpha)
   * - ``CFG_ZF_POWER``
     - ``mtr_gram``, ``mtr_filt``
     - EST job start, one value for alpha and for the power normalization
   * - ``CFG_UL_DEADLINE``
     - ``mtr_sched``
     - push of the descriptor (deadline of an UL job)
   * - ``CFG_DL_LEAD``
     - ``mtr_sched``
     - push of the descriptor (interval of the cost, bind instant, lead
       points and deadline of the job)
   * - ``CFG_LLR_SCALE``
     - ``mtr_demap``
     - UL job start, at the record header of the job's first batch (below)
   * - ``DL_GAIN_a``
     - ``mtr_dlout``
     - DL job start, when a copy is pending (below)

``mtr_admm`` reads no tenant setting. Its iteration count comes from the
descriptor and its penalty from the record header.

LLR scale per UL job
^^^^^^^^^^^^^^^^^^^^

Every batch of an UL job (MMSE, ADMM or AUTO) uses one LLR scale.
``mtr_demap`` samples the committed ``CFG_LLR_SCALE`` of tenant t once per
job, in the cycle in which the record header of the job's first batch
arrives on ``ap_dm_hdr_valid``, and holds it for every batch of the job.

An UL header is the header of a record that the scheduler prefetched for a
batch of an UL job. The scheduler marks such a prefetch with
``sch_ap_pf_ul``, and ``mtr_apply`` passes the bit on with the header
(``ap_dm_hdr_ul``). The kind of the header does not decide it, because a
faulted header reads as kind MMSE. A DL header, faulted or not, neither
samples nor changes the held scale of its tenant.

The job start is marked by the scheduler, never found by comparing job
ids. Job ids are completion-queue positions, so a job can have the id of
the tenant's previous UL job when the jobs between them ended before any
batch (at the head, for example). The scheduler raises
``sch_ap_pf_job_start`` with the prefetch of the first batch that it
chooses for a job, and ``mtr_apply`` passes it on with the record header
(``ap_dm_hdr_job_start``). An UL header of t with the flag samples the
committed scale of that cycle. Every other UL header of t uses the scale of
t's previous UL header, which belongs to the same job because a tenant's UL
batches are chosen in job order.

The header of a dropped UL record still counts, so a later header of the
same job keeps the scale that the dropped one sampled. A soft reset needs no rule of its
own, because the jobs of the tenant that have not ended are discarded and
the first header after the reset is the first of a job. A header in the
``slot_stb`` cycle of a commit samples the old value and one in the cycle
after samples the new value, as for every setting in the table above.

DL gains per job
^^^^^^^^^^^^^^^^

A commit at the slot strobe does not copy the ``DL_GAIN`` registers. It
marks the tenant's gains pending instead (``csr_cfg_dl_gain_pending``). The
shadow gains are copied into the committed gains in the cycle in which the
first vector of the tenant's next DL job arrives at ``mtr_dlout``, and that
job and every later one use them. A DL job of tenant T starts at the vector
on ``ap_dl_valid`` with ``ap_dl_job_start`` high. ``mtr_apply`` raises it
with the first vector of the batch whose prefetch carried
``sch_ap_pf_job_start``, that is the first vector of the first batch that
the scheduler chose for the job. Job ids are not compared, so a DL job with
the id of T's previous DL job (the jobs between them ended at the head)
still starts a job. The DL power sum of T restarts at the same vector (see
power reports in the downlink section).

* The copy takes the shadow values of that cycle, so a ``DL_GAIN_a`` write
  after the strobe and before that cycle is taken as well.
* A job that starts while no copy is pending, or while T is in soft reset,
  uses the committed gains. Every batch of a job uses the gain set of its
  first batch.
* A soft reset of T leaves a pending copy pending.
* A later commit marks the gains pending again, also in the cycle of a
  copy.

The mechanism is described with ``mtr_dlout`` in the downlink section.

Strobe cycle
^^^^^^^^^^^^

Both per-job rules follow the commit timing above. A header or a DL job
start in the committing ``slot_stb`` cycle itself sees the old value, and
one in the cycle after sees the new value. A DL job whose first vector
arrives in the strobe cycle keeps the old gains for the whole job, and the
next DL job of the tenant takes the copy.

Error log
~~~~~~~~~

Each tenant has a 16-entry error log and the host page one more. An entry is
``{valid, info[14:0], tag[7:0], src[3:0], code[3:0]}`` with the ``EL_`` source
and code positions of ``mtr_defs.vh`` (valid in bit 31, info in [30:16]).
When the log is full a new entry is lost and ERR_COUNT bit 31 is set until
the next read of ERR_LOG. Several events in one cycle are logged in the order
scheduler, io, gram, ldl, cmem. The host log holds ``EL_CONFIG`` and
``EL_LOCKSTEP`` entries. Both have code 0 and info 0, and an ``EL_LOCKSTEP``
entry has tag 0.

Soft reset timing
~~~~~~~~~~~~~~~~~

A write of one to ``TEN_RST`` bit t raises the soft reset of tenant t for 16
cycles, starting in the cycle in which the write completes (``pready`` high).
``csr_ten_rst`` pulses in that first cycle and ``csr_ten_in_rst`` is high in
all 16. ``TEN_RST`` bit t reads one during those cycles. A write is ignored
for a tenant that is in soft reset in the first cycle of the write's access
phase, so a write whose ``pready`` comes in the cycle after the 16 cycles is
ignored too, and one a cycle later starts a new reset.

``mtr_csr`` also drives both signals a cycle ahead. In every cycle
``csr_ten_rst_next`` and ``csr_ten_in_rst_next`` equal ``csr_ten_rst`` and
``csr_ten_in_rst`` of the next cycle. The units whose outputs react in the
first cycle of a soft reset (``mtr_io`` and ``mtr_filt``)
register their own copy from these, so those outputs start at a register
and the units see the reset in the same cycles as the others.
