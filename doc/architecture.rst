Microarchitecture
=================

The block runs on one clock (``clk``, 320 MHz) with one asynchronous reset
(``rst_n``) whose release is synchronized in ``mtr_top``. Every unit is
parameterized by ``ANT``, ``LAY`` and ``TEN``. The sizes derived from them are
in ``rtl/include/mtr_cfg.vh`` and the codes in ``rtl/include/mtr_defs.vh``.

Data flow
---------

.. code-block:: text

   est_s --> mtr_gram --> mtr_ldl --> mtr_filt --write--> mtr_cmem
               | H buffer  ^                                 |
               +-----------|---------------------------------+ prefetch
                           |                                 v
   ul_ant_s[4] --> mtr_io ingress --vector--> mtr_apply --x (MMSE)----> mtr_demap
   lay_s ------->  (per tenant rings)          ^  ^  |  |                ^    |
                        ^                      |  |  |  +--yMF, x--> mtr_admm  | LLRs
                        |             full ops |  +--|---- tile ops ---+   |    v
                        +---- mtr_sched -------+     |      final x ------+  mtr_io egress --> llr_m
                                                     +-- DL --> mtr_dlout --> mtr_io DL FIFO --> dl_ant_m[4]
   APB --> mtr_csr --> configuration, descriptors, counters, error logs, irq

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - role
     - rate
   * - mtr_io
     - stream ports, lockstep check, ingress rings per tenant, LLR packer,
       egress banks and credit-gated ``llr_m``
     - one antenna vector and one layer vector per cycle in, two LLR beats
       per cycle into egress, one beat out
   * - mtr_sched
     - descriptor queues, validation, admission, activation, bank binding,
       batch formation, array issue, deadlines, completion queues
     - one full op per cycle
   * - mtr_gram
     - Gram upper triangle, block exponent, H buffer, user norms and ranking
     - one H row per cycle
   * - mtr_ldl
     - LDL^H with pivot floor, triangular inversion
     - at most 256 cycles per group
   * - mtr_filt
     - A^-1, MMSE filter, gain and error variance per layer, record writes
     - at most 300 cycles per group
   * - mtr_cmem
     - coefficient SRAM, partition check, bank state and binding
     - one prefetch read and one filter write per cycle
   * - mtr_apply
     - 1,024 complex MACs, coefficient prefetch, active and shadow sets
     - one vector per cycle
   * - mtr_admm
     - ADMM state of two batch slots per tenant, tile-op issue, clip to the
       box, multiplier and penalty update, drain of final vectors into the
       demapper
     - four vector-iterations per tile op, one drained vector per free
       demapper cycle
   * - mtr_demap
     - per-layer gain and SINR (MMSE sets and one ADMM set per tenant and
       slot), max-log LLRs, 6-bit saturation
     - one vector per cycle
   * - mtr_dlout
     - per-antenna complex gain, rounding and saturation to 16 bits, clip
       counters, per-antenna power reports
     - one antenna vector per cycle
   * - mtr_csr
     - APB slave, host and tenant pages, shadow and commit, counters,
       error logs, interrupts
     - one access at a time

Unit boundaries
---------------

Every boundary below is a point-to-point connection made in ``mtr_top``.
Per-tenant vectors are flattened with tenant 0 in the low bits. Signals are
named ``<source>_<destination>_<name>`` with the unit prefixes ``io``, ``sch``,
``gr``, ``ldl``, ``flt``, ``cm``, ``ap``, ``dm`` and ``csr``.

Configuration from mtr_csr
~~~~~~~~~~~~~~~~~~~~~~~~~~

``mtr_csr`` drives the committed value of every configuration register as a
flat bus, named ``csr_cfg_<register>`` (tenant pages, ``TEN`` copies) and
``csr_host_<register>`` (host page). Shadow copies never leave the unit.
Tenant configuration changes only in the cycle of a slot strobe.
``csr_ten_rst`` is a one-cycle pulse per tenant (soft reset),
``csr_ten_in_rst`` is high for the 16 cycles of the reset and ``csr_ten_en``
is the enable bit per tenant. ``csr_ten_rst_next`` and
``csr_ten_in_rst_next`` give the soft reset a cycle ahead, for the units
that register their own copy (port to port paths below).

Events into mtr_csr
~~~~~~~~~~~~~~~~~~~

Each unit that reports errors or counts has an event port: ``<u>_csr_ev_valid``
(one bit), ``<u>_csr_ev_tenant``, ``<u>_csr_ev_src`` (an ``EL_`` code),
``<u>_csr_ev_code``, ``<u>_csr_ev_tag`` and ``<u>_csr_ev_info`` (16 bits).
An event is written to the tenant's error log and counted. The port has no
ready, so ``mtr_csr`` takes one event per source per cycle. Plain counters
without a log entry use one-cycle pulse vectors ``<u>_csr_cnt_<name>[TEN]``.

Filter path
~~~~~~~~~~~

``mtr_sched`` publishes the active EST job of each tenant to ``mtr_gram``:
``sch_gr_est_act[TEN]``, and per tenant the target slot, group count,
layers, mask, kind, bank base address in cmem and a 4-bit job id. A group
travels from ``mtr_gram`` through ``mtr_ldl`` to ``mtr_filt`` with a tag of
tenant, job id, group index, last-group flag, kind, layers, mask, bank base
and H buffer slot. ``mtr_filt`` reads H rows from the H buffer inside
``mtr_gram`` (read latency one cycle) and frees the slot when the group's
record is written. ``mtr_filt`` writes records on ``flt_cm_wr_*`` (valid,
tenant, address, data) and reports the end of an EST job
(``flt_sch_est_done``: tenant, job id, floored group count). There is no
ready. ``mtr_filt`` and ``mtr_cmem`` both see the prefetch read of
``mtr_apply`` (``ap_cm_rd_valid``, ``ap_cm_rd_addr``) and apply the same
collision rule to it, so they agree on the cycle in which a write transfers.
``mtr_cmem`` returns a partition fault to ``mtr_filt`` and to ``mtr_csr``.

Bank binding
~~~~~~~~~~~~

``mtr_cmem`` keeps two banks per tenant. ``mtr_sched`` claims a bank for an
EST job (``sch_cm_claim_*``) and gets the bank index and base in the same
cycle, binds a bank for a data job (``sch_cm_bind_*``) and gets bank index,
base, kind, layers, mask, bundle, first PRB and PRB count in the same cycle,
and releases a bank reference (``sch_cm_rel_*``). The bank becomes ready when
its EST job ends well (``sch_cm_ready_*``) and empty when the job is aborted
(``sch_cm_cancel_*``).

Array path
~~~~~~~~~~

``mtr_sched`` issues one op per cycle. A full op reads one antenna vector
from the tenant's ingress ring (``sch_io_rd_*``, read data at ``mtr_apply``
two cycles later) and carries an op record through ``mtr_apply`` and
``mtr_demap`` to ``mtr_io``: tenant, job id, modulation, layers, first and
last vector of the batch, last vector of the job. At the prefetch point
``mtr_sched`` tells ``mtr_apply`` the record address of the next batch
(``sch_ap_pf_*``); ``mtr_apply`` reads the record from ``mtr_cmem`` at one
word per cycle into its shadow set, forwards the header word to
``mtr_demap``, and reports ``ap_sch_pf_done``. The first op of a batch swaps
the shadow set in. ``mtr_demap`` swaps its per-layer parameters at the same
op.

Egress and completion
~~~~~~~~~~~~~~~~~~~~~

``mtr_demap`` delivers one LLR vector per cycle to the tenant's packer in
``mtr_io``. ``mtr_sched`` closes a packet on abort (``sch_io_term_*``:
tenant, job id, status). ``mtr_io`` closes it with ``ST_OK`` after the last
vector of the job, drops vectors of a closed job, and reports each closed
packet (``io_sch_closed_*``: tenant, job id, status). ``mtr_sched`` posts
the completion entry on that report.

A soft reset keeps the packets whose close was reported. The report carries
the address of the packet's last beat to the egress, which counts per tenant
the unread beats up to it. In the first reset cycle those beats stay in the
ring, the packer's write pointer moves behind them, and the rest of the ring
is dropped. Beats already read out toward ``llr_m`` carry a keep bit, set
when the beat belongs to a reported packet (or is a RESET beat), and only
the others are killed in the output queue. On the DL side the packet stage
sees the reset a cycle late and its reports wait in a four-entry queue, so
the completion queue holds the tenant's DL entries for eight cycles after
``csr_ten_rst`` and takes the reports that arrive meanwhile. The entries
that are still open then take RESET.

Configuration buses
~~~~~~~~~~~~~~~~~~~

Committed configuration leaves ``mtr_csr`` on these buses (per tenant,
tenant 0 in the low bits). Every unit that needs a value takes it from here,
at the instant the registers section of the specification gives for it.
The filter build samples its six settings per tenant at the EST job start
in ``mtr_gram`` (about 170 flops per tenant), and the three that
``mtr_filt`` needs ride with the group tag (72 bits). ``mtr_dlout`` holds
the gains of the current batch in its first pipeline register, so the DL
gains cost no extra flops.

.. list-table::
   :header-rows: 1

   * - bus
     - width per tenant
     - meaning
   * - csr_ten_en
     - 1
     - tenant enabled (host page)
   * - csr_ten_rst
     - 1
     - soft reset pulse, first cycle of the reset (host page)
   * - csr_ten_in_rst
     - 1
     - soft reset in progress (host page)
   * - csr_ten_rst_next, csr_ten_in_rst_next
     - 1 each
     - the two above, a cycle ahead
   * - csr_host_rsv
     - 16
     - reserved array cycles per symbol R_T, and the quantum of the turn
       credit, max(1, R_T >> QSHIFT)
   * - csr_host_fbud
     - 8
     - filter budget F_T, groups per slot
   * - csr_host_cmem_base, csr_host_cmem_limit
     - CMEM_AW + 1
     - cmem partition [base, limit)
   * - csr_host_aing_base, csr_host_aing_size
     - AING_AW + 1
     - antenna ingress partition
   * - csr_host_ling_base, csr_host_ling_size
     - LING_AW + 1
     - layer ingress partition
   * - csr_host_egr_base, csr_host_egr_size
     - EGR_AW + 1
     - egress partition in beats
   * - csr_host_sym_cycles
     - 16 (one copy)
     - symbol length in cycles, default 11,400
   * - csr_cfg_nprb
     - 9
     - carrier width in PRBs
   * - csr_cfg_bundle
     - 2
     - bundle code, 2 << code PRBs per group
   * - csr_cfg_kinds
     - 4
     - allowed EST kinds, bit per ``KIND_`` code
   * - csr_cfg_rho
     - 32
     - noise variance, LSB^2 of y
   * - csr_cfg_floor
     - 32
     - pivot floor, LSB^2 of y
   * - csr_cfg_llr_scale
     - 16
     - LLR scale, unsigned Q8.8
   * - csr_cfg_ul_deadline
     - 16
     - UL deadline offset in cycles after the target symbol strobe
   * - csr_cfg_dl_lead
     - 16
     - DL lead in cycles before the target symbol strobe
   * - csr_cfg_admm_budget
     - 8
     - ADMM groups per bank for AUTO
   * - csr_cfg_auto_thr
     - 32
     - AUTO threshold on the minimum pivot
   * - csr_cfg_zf_sigma2, csr_cfg_zf_power
     - 32 each
     - ZF noise variance and total transmit power
   * - csr_cfg_dl_gain
     - ANT x 32
     - per-antenna complex DL gain, Q2.14 I and Q
   * - csr_cfg_dl_gain_shadow
     - ANT x 32
     - shadow DL gains, copied at the start of a DL job
   * - csr_cfg_dl_gain_pending
     - 1
     - a committed DL gain copy waits for the next DL job

Port contracts
~~~~~~~~~~~~~~

The names below are the wires in ``mtr_top``. A per-tenant bus is ``TEN``
copies of the width given, tenant 0 in the low bits. Pulses are one cycle.

EST job and filter pipeline
  * ``sch_gr_est_act[TEN]`` level, ``sch_gr_est_slot`` (8), ``sch_gr_est_ngroups``
    (8), ``sch_gr_est_layers`` (LAY_W), ``sch_gr_est_mask`` (4),
    ``sch_gr_est_kind`` (2), ``sch_gr_est_bank`` (1), ``sch_gr_est_base``
    (CMEM_AW), ``sch_gr_est_jid`` (4), ``sch_gr_est_budget`` (8), all per
    tenant. The job is active from the cycle ``act`` rises until it falls. A
    change of ``jid`` while ``act`` stays high starts a new job.
  * ``mtr_gram`` to ``mtr_ldl`` and ``mtr_ldl`` to ``mtr_filt``: defined in the
    filter build section of the interface specification. The group tag
    carries tenant, jid, group index, last-group flag, kind, layers, mask,
    bank, base and H buffer slot.
  * H buffer read: ``flt_gr_hb_re``, ``flt_gr_hb_raddr`` (HBUF_AW, slot in the
    top bits, row in the low bits), ``gr_flt_hb_rdata`` (LVEC_W, one cycle
    later). Slot release: ``flt_gr_hb_free`` pulse with ``flt_gr_hb_free_slot``
    (2).
  * ``flt_sch_est_done`` pulse with ``flt_sch_est_tenant``, ``flt_sch_est_jid``
    (4), ``flt_sch_est_nfloor`` (8, groups that hit the pivot floor),
    ``flt_sch_est_fault`` (a record write was refused by the partition
    check).

cmem
  * Write: ``flt_cm_wr_valid``, ``flt_cm_wr_tenant``, ``flt_cm_wr_addr``
    (CMEM_AW), ``flt_cm_wr_data`` (CMEM_W). The write transfers in a cycle
    where ``ap_cm_rd_valid`` is low or the read addresses another sub-bank,
    and ``mtr_filt`` takes ``ap_cm_rd_valid`` and ``ap_cm_rd_addr`` to apply
    the same rule. A refused write returns ``cm_flt_fault`` pulse with
    ``cm_flt_fault_tenant``.
  * Read: ``ap_cm_rd_valid``, ``ap_cm_rd_tenant``, ``ap_cm_rd_addr``. Two
    cycles later ``cm_ap_rd_valid``, ``cm_ap_rd_data``, ``cm_ap_rd_fault`` (data
    zero on a fault). Reads are never refused for a conflict.

  * Claim for an EST job (answer in the same cycle): ``sch_cm_claim_valid``,
    ``_tenant``, ``_slot``, ``_kind``, ``_layers``, ``_mask``, ``_bundle``,
    ``_prb0``, ``_nprb``; ``cm_sch_claim_ok``, ``cm_sch_claim_bank``,
    ``cm_sch_claim_base``. A granted bank is building (not ready).
  * ``sch_cm_ready_valid``, ``_tenant``, ``_bank``: the EST job ended well,
    the bank becomes ready with the slot tag given at claim.
    ``sch_cm_cancel_valid``, ``_tenant``, ``_bank``: the EST job was aborted,
    the bank becomes empty.
  * Bind for a data job (answer in the same cycle): ``sch_cm_bind_valid``,
    ``_tenant``, ``_slot``; ``cm_sch_bind_ok``, ``cm_sch_bind_bank``,
    ``cm_sch_bind_base``, ``cm_sch_bind_kind``, ``cm_sch_bind_layers``,
    ``cm_sch_bind_mask``, ``cm_sch_bind_bundle``, ``cm_sch_bind_prb0``,
    ``cm_sch_bind_nprb``. A granted bind takes one reference.
    ``sch_cm_rel_valid``, ``_tenant``, ``_bank`` drops one reference.

Ingress and egress (``mtr_io``)
  * Receiving UL job per tenant: ``sch_io_rx_act`` (level), ``sch_io_rx_slot``
    (8), ``sch_io_rx_sym`` (4), ``sch_io_rx_nvec`` (12), ``sch_io_rx_jid`` (4).
    The tenant's next UL job, bound while the current one receives:
    ``sch_io_rx_next_act``, ``sch_io_rx_next_slot``, ``sch_io_rx_next_sym``,
    ``sch_io_rx_next_nvec``, ``sch_io_rx_next_jid``, same widths.
    ``io_sch_rx_done`` pulse per tenant with ``io_sch_rx_status`` (4 per
    tenant): OK at a TLAST on vector nvec-1, LENGTH at a TLAST elsewhere or
    no TLAST on vector nvec-1, OVERFLOW when a vector of the job found the
    ring full. In the cycle of ``rx_done``, and in any cycle with
    ``sch_io_rx_act`` low, the tenant's beats are matched against the next
    job. From the cycle after ``rx_done`` ``mtr_sched`` shows that job as the
    current one.
  * ``io_sch_avail`` (AING_AW + 1 per tenant): vectors in the tenant's ring.
  * Pop: ``sch_io_rd_valid``, ``sch_io_rd_tenant``. ``io_ap_vec`` (AVEC_W) is
    valid exactly two cycles later. Skip: ``sch_io_skip_valid``,
    ``sch_io_skip_tenant``, ``sch_io_skip_cnt`` (AING_AW + 1) drops that many
    vectors from the head of the ring.
  * ``io_sch_egr_room`` (EGR_AW + 1 per tenant): free egress beats minus one
    reserved beat per open packet. ``sch_io_open`` pulse per tenant with
    ``sch_io_open_jid`` opens a packet and reserves its beat.
  * LLRs: ``dm_io_valid``, ``dm_io_meta`` (OPM_W), ``dm_io_llr`` (LLR_VEC_W,
    LLR 0 in the low bits, layer-major then bit order).
  * Close on abort: ``sch_io_term_valid``, ``_tenant``, ``_jid``, ``_status``.
    Report: ``io_sch_closed_valid``, ``_tenant``, ``_jid``, ``_status``.

Array (``mtr_apply``, ``mtr_demap``)
  * Prefetch: ``sch_ap_pf_valid``, ``sch_ap_pf_tenant``,
    ``sch_ap_pf_job_start`` (the first batch of its job),
    ``sch_ap_pf_ul`` (a batch of an UL job, low for a DL batch),
    ``sch_ap_pf_addr`` (record base),
    ``ap_sch_pf_ready`` (shadow set free). ``ap_sch_pf_done``
    pulse with ``ap_sch_pf_fault``.
  * ``sch_ap_pf_drop`` pulse: the scheduler abandons the loaded record (its
    job was aborted or its prefetch faulted). ``mtr_apply`` frees the shadow
    set, and for an ADMM record the tile shadow set loaded with it, and
    ``mtr_demap`` drops the parameters of its header.
  * Op: ``sch_ap_op_valid`` and ``sch_ap_op_meta`` (OPM_W), issued in the same
    cycle as the pop ``sch_io_rd_valid``. The op with ``first`` set swaps the
    shadow set in, and may only issue after ``ap_sch_pf_done``.
  * ``ap_dm_hdr_valid``, ``ap_dm_hdr`` (CMEM_W): header word of the record being
    prefetched, with ``ap_dm_hdr_tenant``, ``ap_dm_hdr_job_start`` and
    ``ap_dm_hdr_ul`` of its prefetch. A header is an UL header when
    ``ap_dm_hdr_ul`` is high, whatever its kind. An UL header with the job
    start takes a new LLR scale, and ``mtr_demap`` and ``mtr_admm`` ignore
    DL headers.
    ``ap_dm_valid``, ``ap_dm_meta``, ``ap_dm_x`` (LAY x 32, Q3.12).

APB side (``mtr_csr``)
  * Push: ``csr_sch_push_valid`` pulse, ``csr_sch_push_tenant``,
    ``csr_sch_push_desc`` (96, DESC2 in the top word); ``sch_csr_push_done``
    pulse with ``sch_csr_push_err`` (4, a ``VE_`` code, zero when accepted).
    The APB write completes on ``push_done``.
  * Completion queue: ``csr_sch_cq_pop`` pulse per tenant,
    ``sch_csr_cq_head`` (32 per tenant, valid bit set when not empty),
    ``sch_csr_cq_count`` (5 per tenant).
  * Live tenants: ``sch_csr_live`` (1 per tenant), high while the tenant
    has an admitted job whose completion entry has not been written yet.
    ``mtr_io`` keeps the rings and egress partition of such a tenant.
  * Egress busy: ``io_csr_egr_busy`` (1 per tenant, registered in
    ``mtr_io``), high while the tenant's egress holds a beat not yet
    transferred on ``llr_m``, an open packet or a RESET beat owed.
    ``mtr_csr`` registers it again on entry.
  * The host page counts a tenant while its ``TEN_EN`` bit or
    ``sch_csr_live`` is high. A counted tenant is in every host check and
    its host registers are locked. A tenant whose egress is busy keeps its
    egress partition in the overlap rule and its ``EGR_BASE``, ``EGR_SIZE``
    and ``RATE`` locked, also when it is no longer counted, and ``mtr_io``
    keeps its egress share counter while the bit is high. ``TEN_STATUS``
    shows the counted and the busy bits.
  * Events: ``<u>_csr_ev_valid``, ``_tenant``, ``_src`` (4), ``_code`` (4),
    ``_tag`` (8), ``_info`` (16) from ``sch``, ``io``, ``gr``, ``ldl`` and
    ``cm``. Counter pulses ``<u>_csr_cnt_<name>`` per tenant.
  * Ranking: ``gr_csr_rank_valid`` pulse per tenant, ``gr_csr_rank``
    (LAY x LAY_IDX_W per tenant, strongest user first).

ADMM detection (``mtr_admm``)
  * The op record carries the path of its result in ``OPM_PATH`` (``PATH_MMSE``
    to ``mtr_demap``, ``PATH_ADMM`` to ``mtr_admm``, ``PATH_DL`` to
    ``mtr_dlout``) and, for ``PATH_ADMM``, the tenant's ADMM batch slot in
    ``OPM_ASLOT``.
  * Prefetch: ``sch_ap_pf_aslot`` (1) names the ADMM slot reserved for the
    batch. ``ap_sch_pf_kind`` (2) is the record kind from the header, valid
    with ``ap_sch_pf_done``. An ADMM record is followed by the ``TREC_WORDS``
    words of its inverse slot, whose cmem address is in the header's slot
    field, into one of two tile shadow sets. ``ap_sch_pf_ready`` is high while
    the full shadow set is free, ``ap_sch_pf_tready`` while a tile shadow set
    is free. A batch of an ADMM or AUTO bank of tenant T is chosen only when
    both are high and no started ADMM batch of T waits for its first tile op.
    At most two batches then wait for a first tile op, at most one per
    tenant. The second set helps when ADMM batches of two tenants alternate,
    because each tenant's next record loads while the other's batch waits. A
    lone ADMM tenant gains nothing from it: its batch n + 1 waits for n's
    first tile op, and n + 2 waits for n's slot, that is for n's drain.
  * The header goes to ``mtr_demap`` with ``ap_dm_hdr_aslot``. UL headers of
    kind ADMM fill the demapper's parameter set of that tenant and slot,
    not its full-op shadow set.
  * Matched-filter ops are full ops with ``PATH_ADMM``. Their output appears
    on ``ap_dm_valid``, ``ap_dm_meta``, ``ap_dm_x`` as for MMSE, and
    ``mtr_admm`` takes it. ``mtr_demap`` ignores every op whose path is not
    ``PATH_MMSE``.
  * Batch start, in the cycle of the batch's first matched-filter op:
    ``sch_adm_start_valid``, ``sch_adm_start_tenant``, ``sch_adm_start_aslot``
    (1), ``sch_adm_start_iter`` (``ITER_W``, K), ``sch_adm_start_nvec``
    (``BATCH_W``), ``sch_adm_start_meta`` (``OPM_W``, tenant, job id,
    modulation, layers and the last-job flag of the batch).
  * ``adm_sch_slot_busy`` (``TEN`` x ``ASLOTS``, level): high from the cycle
    after the start of a slot until the cycle after its last final vector
    went to the demapper.
  * ``adm_sch_tile_wait`` (``TEN``, registered level): high from the cycle
    after a start of the tenant, low again from the cycle of that batch's
    first tile op, a dummy one of a cancelled batch included. The scheduler
    holds the tenant's ADMM and AUTO batches on its own start in the start
    cycle and on this level after it.
  * Tile ops belong to ``mtr_admm``. ``adm_sch_tile_next`` high in cycle c
    claims array cycle c + 1 for a tile op, and ``sch_ap_op_valid`` is low in
    c + 1. In c + 1 ``mtr_admm`` raises ``adm_ap_tile_valid`` with
    ``adm_ap_tile_first`` (swap the older loaded tile shadow set in) and
    ``adm_ap_tile_tag`` (``ADM_TAG_W``, returned unchanged), and presents the
    ``TILES`` u vectors on ``adm_ap_u`` (``TVEC_W``, tile 0 in the low bits) two
    cycles later, as ``mtr_io`` does for a pop. ``mtr_apply`` returns
    ``ap_adm_valid``, ``ap_adm_tag`` and ``ap_adm_x`` (``TVEC_W``) at the fixed
    tile latency.
  * Slot owner: ``sch_adm_own_valid`` and ``sch_adm_own_tenant`` (``TEN_W``)
    tag every array slot that holds no ``PATH_MMSE`` op and no tile op with
    the tenant that owns it, in the cycle of the slot. ``mtr_admm`` reports
    per tenant ``adm_sch_drain_cnt`` (``BATCH_W``, the net vectors of its
    oldest draining slot) and ``adm_sch_drain_aslot`` (1), both registered.
    ``mtr_sched`` takes ``csr_host_egr_size`` and registers it for the
    egress rule of the drain offer. The interface specification
    (scheduling, drain turns) defines all of them.
  * Drain: ``ap_dm_busy_next`` is high in cycle c when an op of
    ``PATH_MMSE`` reaches ``ap_dm_valid`` in c + 1. ``mtr_admm`` then sends
    no final vector in c + 1. Every other demapper cycle drains one final
    vector of the oldest draining slot of its owner, or of any tenant when
    the owner has none. A final vector goes to ``mtr_demap`` on
    ``adm_dm_valid``, ``adm_dm_meta`` (``OPM_W``, ``PATH_ADMM`` with slot, first
    and last flags of the batch and the job's last-vector flag) and
    ``adm_dm_x`` (``LVEC_W``, same format as ``ap_dm_x``).
  * ``mtr_admm`` takes ``csr_ten_rst`` and ``csr_ten_in_rst`` and empties the
    tenant's slots itself.

Downlink (``mtr_io``, ``mtr_apply``, ``mtr_dlout``)
  * Receiving DL job per tenant, as for UL: ``sch_io_lrx_act``,
    ``sch_io_lrx_slot``, ``sch_io_lrx_sym``, ``sch_io_lrx_nvec``,
    ``sch_io_lrx_jid`` and the next job ``sch_io_lrx_next_*``;
    ``io_sch_lrx_done`` with ``io_sch_lrx_status``; ``io_sch_lavail``
    (``LING_AW`` + 1 per tenant).
  * Pop and skip of the layer ring: ``sch_io_lrd_valid``, ``sch_io_lrd_tenant``
    and ``io_ap_lvec`` (``LVEC_W``) two cycles later; ``sch_io_lskip_valid``,
    ``sch_io_lskip_tenant``, ``sch_io_lskip_cnt``. The op with ``PATH_DL`` is
    issued in the cycle of the layer pop.
  * ``mtr_apply`` runs a ``PATH_DL`` op as 64 x 16 and returns ``ap_dl_valid``,
    ``ap_dl_meta`` and ``ap_dl_y`` (``AVEC_W``, antenna 0 in the low bits).
    ``ap_dl_job_start`` marks the first vector of a DL job, from the
    ``sch_ap_pf_job_start`` of its record. ``mtr_dlout`` takes a pending
    gain copy and restarts the tenant's power sum there.
  * ``mtr_dlout`` returns ``dlo_io_valid``, ``dlo_io_meta`` and ``dlo_io_vec``
    (``AVEC_W``) into the DL FIFO of ``mtr_io``.
  * DL packets: ``sch_io_dopen`` pulse per tenant with ``sch_io_dopen_jid``,
    ``sch_io_dopen_slot`` and ``sch_io_dopen_sym`` (TUSER of the job's
    beats). Close on abort ``sch_io_dterm_valid``, ``_tenant``, ``_jid``,
    ``_status``. Report ``io_sch_dclosed_valid``, ``_tenant``, ``_jid``,
    ``_status``, sent when the job's last vector or its terminating vector is
    written to the FIFO.
  * ``io_sch_dlq_room`` (``DLQ_AW`` + 1): free FIFO entries minus the entries
    reserved for terminating vectors (one per open DL packet and one per
    terminating entry a soft reset still owes), counting writes and reads up
    to the previous cycle. A DL packet is opened only when the room is at
    least one, so every packet can always be closed.
  * ``io_sch_dclosed_*`` leave through a four-entry report queue, at the
    earliest two cycles after the closing vector or term reached the FIFO.
    A term and a last vector that close in one cycle are reported term
    first.
  * Every op of a batch has the path of the batch's first op, because the
    swap at the first op decides how the coefficients are laid out on the
    multipliers (the DL layout is the transpose of the UL one).
  * DL reports and readback between ``mtr_csr`` and ``mtr_dlout``:
    ``csr_dlo_rd_valid``, ``_tenant``, ``_sel``, ``_ant`` from registers in
    the first APB access cycle, ``dlo_csr_rd_data`` one cycle later (the
    read takes two wait states), and the pulses
    ``dlo_csr_report`` (with ``dlo_csr_report_jid``) and ``dlo_csr_clip``.

As built
--------

Pipelines
~~~~~~~~~

* ``mtr_gram`` takes one H row per cycle into 136 complex MACs (one per
  upper-triangle entry), so a group of 64 rows accumulates in 64 cycles.
  The block exponent and normalization run while the next group fills. The
  normalization takes LAY + 1 entries per cycle, so the group reaches
  ``mtr_ldl`` 16 cycles after its last row at full size.
* ``mtr_ldl`` factors one group at a time with the recurrences of the
  specification and hides the reciprocal latency (6 cycles) inside the
  column loop. It takes a new group every 236 cycles at full size.
* ``mtr_filt`` has an inverse stage (A^-1 and the interference terms), a
  product stage (W = A^-1 H^H on 64 complex MACs, reading the H buffer) and
  an output stage (quantization, noise term, header, cmem writes). The
  three stages work on successive groups. The worst interval between two
  records is 280 cycles at full size.
* ``mtr_apply`` multiplies in four tiles, each one multiplier stage and an
  adder tree of at most two adder levels per stage, then adds the four tile
  sums and rounds. A vector leaves 9 cycles after its op. Downlink and tile
  results skip the cross-tile sum and leave 7 cycles after their op. Each
  tile row has its own registered copy of the multiplier and adder-tree
  enables, and the record header is registered before it goes to
  ``mtr_demap`` and ``mtr_admm``, so no path crosses the unit from port to
  port. ``mtr_demap`` needs 9 more cycles. Its per-layer parameters come
  from two ``mtr_recip`` lanes and are ready 18 cycles after the header at
  full size.
* ``mtr_sched`` validates a push in a six-cycle pipeline and activates one
  queue head per cycle in round robin. Each tenant registers its offer
  (ready, class, UL or DL, cost) every cycle, and the issue stage chooses
  among the offers of the cycle before, so no path runs from one tenant's
  job table through the arbiter to another tenant's deficit or turn credit.
  It chooses the next batch ``PF_LEAD`` slots before the items ahead of it
  end, which covers the record prefetch, and issues one op per cycle across batch and tenant boundaries.
  A drain turn takes the committed position like a batch and moves behind
  the current item once both fit in ``PF_LEAD`` + 1 slots. A count of the
  slots left of the current item and that hold, kept as registered
  next-state, times the next choice, and choices are at least two cycles
  apart.
* ``mtr_io`` writes both ingress rings from a register stage one cycle after
  the beat and registers the read address one cycle after the pop, so the
  ring macros see no address logic. A vector reaches ``mtr_apply`` two
  cycles after its pop.
* ``mtr_admm`` registers the tile result and runs the box step in two
  stages, so lambda, d and the final values are written in cycle 10 of the
  12-cycle tile round trip, before the next iteration reads them.

Port to port paths
~~~~~~~~~~~~~~~~~~

A layout run of a unit gives every port half the clock period as input or
output delay, so no unit has a combinational path from an input port to an
output port. Where the interface reacts in the same cycle, we cut the path
as follows:

* Soft reset. Outputs of ``mtr_io`` and ``mtr_filt`` react in the first
  cycle of a soft reset. These units take ``csr_ten_rst_next`` and
  ``csr_ten_in_rst_next`` and register their own copy, as do ``mtr_io_out``
  and ``mtr_filt_out`` inside them. ``mtr_csr`` forms the next values from
  its registered APB write of ``TEN_RST`` and from the last count of each
  reset timer, so the copies equal ``csr_ten_rst`` and ``csr_ten_in_rst`` in
  every cycle. In ``mtr_io`` the copy is set for every tenant in the first
  cycle after ``rst_n``, in which the ring pointers load their partition
  bases. The other units take ``csr_ten_rst`` and ``csr_ten_in_rst``.
* Stream TREADY. ``mtr_top`` drives ``ul_ant_s_tready`` and ``lay_s_tready``
  from the synchronized reset and ANDs the TREADY of ``mtr_gram`` with it for
  ``est_s_tready``, after the synchronizer register. No unit gates an output
  with its ``rst_n`` input.
* Coefficient writes. ``mtr_filt`` applies the read and write collision rule
  to the read request of ``mtr_apply`` itself, in place of a ready from
  ``mtr_cmem``.

Two units still have such paths: the claim and bind answers of ``mtr_cmem``,
which follow the request in the same cycle, and the op valids and push answer
of ``mtr_sched``, which drop in the first cycle of a soft reset. Both are
timed at ``mtr_top``, where they start and end at registers, and are listed
as known issues.

Memories
~~~~~~~~

Every array sits behind ``mtr_sram_1rw`` or ``mtr_sram_1r1w``.

.. list-table::
   :header-rows: 1

   * - memory
     - unit
     - organization
   * - coefficient SRAM
     - ``mtr_cmem``
     - 32 sub-banks of 256 x 1,024 bits, 1RW, interleaved on the low address
       bits
   * - antenna ingress
     - ``mtr_io``
     - 2,048 x 2,048 bits, 1R1W
   * - layer ingress
     - ``mtr_io``
     - 2,048 x 512 bits, 1R1W
   * - egress
     - ``mtr_io``
     - two banks of 2,048 x 517 bits (beat, TLAST, status), 1R1W each
   * - DL output FIFO
     - ``mtr_io``
     - 128 x 2,048 bits, 1R1W
   * - H buffer
     - ``mtr_gram``
     - 256 x 512 bits (four groups), 1R1W
   * - filter product buffer
     - ``mtr_filt``
     - one group of W between the product and output stages, 1R1W
   * - interval charges
     - ``mtr_sched``
     - 64 entries per tenant, 1R1W
   * - ADMM state
     - ``mtr_admm``
     - matched filter and final results per tile lane (``LVEC_W`` wide),
       lambda and the clip differences split by tile lane, one row per slot
       and vector group, 1R1W each, every memory with one writer

Descriptor queues (16 x 136 bits per tenant) are ``mtr_fifo`` instances and
the completion queues are flops, because several completions of one tenant
can land in one cycle. Each queue entry carries the UL deadline and the DL
lead sampled at its push (32 bits), and the job tables keep the one that a
bound job still needs: the deadline in each UL entry, the lead in each DL
entry and in the active EST job (80 flops per tenant).

Ingress backlog
~~~~~~~~~~~~~~~

We bound the antenna and layer ring occupancy of one tenant T from the
turn credits of the batch arbiter (interface specification, arbitration).
T's vectors arrive on both rings together at no more than its peak rate
r = RATE_T / 256 on average over any window, with bursts of at most one
batch (48 vectors) above that average. We first take T's own batches at
one array cycle per vector (MMSE or ZF groups of 4 PRBs or more, charged
48 for 48 vectors), ready as soon as their vectors are in. Let n be the
number of counted tenants and SQ the sum of their quanta.

Let t be any cycle and t1 the last cycle at or before t in which T had no
ready batch that was not yet chosen. The ring at t holds:

* the vectors at t1 not yet in a chosen batch, fewer than 48;
* the burst above the average, 48;
* the vectors of T's chosen batches not yet popped at t;
* r L arrivals over L = t - t1 cycles, less 48 for every batch of T
  chosen in the window.

T offers in every cycle of the window, so by the rules of the arbiter a
batch is chosen whenever the issue stage can take one, and the window is
held by the current and committed batch of t1 (``RING_HOLD`` =
2 ``BATCH_HOLD``), by the tile ops pending in the other tenants' ADMM slots
at t1 (at most 2 (n - 1) ``TILE_MAX``, because a tile term is never below
the tile ops of its batch), and by the batches chosen in the
window, each for at most its charge. Let R round ends fall in the window,
with shifts s_1 to s_R, and count a round end of shift s as 2^s rounds, V
rounds in all. A round end raises another tenant u by at most Q_u << s. It
raises T by exactly Q_T << s, since T is not eligible then, as long as the
cap at Q_T does not cut the raise (see shifted round ends below). Over the
window u is charged at most Q_u + (C_MAX - 1) + V Q_u, and T is charged its
credit at t1 less its credit at t plus V Q_T, where its credit at t1 is at
least -47 (the debt of its last batch) and its credit at t is at most Q_T,
less the charge of those of its unpopped batches that were chosen after
the last round end. With the share check r SQ <= Q_T the V - 1 middle
rounds cancel, (V - 1)(r SQ - Q_T) <= 0, and what is left is

   ring(t) <= 4 x 48 + r (``RING_HOLD`` + 2 (n - 1) ``TILE_MAX`` + 2 (SQ - Q_T) + (n - 1)(C_MAX - 1))

The terms are:

* ``RING_FIX`` = 4 x 48. The partial batch (47), the burst (48), and T's
  unpopped batches with its own debt at t1, which together stay below
  96 + 1: a choice point has no committed batch, so at most ``PF_LEAD``
  vectors of a batch chosen before the last round end are unpopped, and a
  batch chosen after it lowers T's credit at t by what it still holds.
  The spare entries (13 at RATE 100) cover the cycle of the registered
  offer and the cycle after each ``sym_stb`` of the window, up to 30
  strobes at RATE 100.
* ``RING_HOLD``, the current and committed batch at t1.
* 2 (n - 1) ``TILE_MAX``, the tile ops of the other tenants' two slots.
* 2 (SQ - Q_T), one quantum of every other tenant before T's last round
  end and one after it, ahead of T in round-robin order.
* (n - 1)(C_MAX - 1), the overshoot of every other tenant's last batch in
  its turn, once, because its debt is paid from its next raise.

Multiplied by 256 this is the ring check of the host page, and the share
check is RATE_T x SQ <= 256 Q_T, doubled for a short quantum (below). Both
use products only.

Shifted round ends
^^^^^^^^^^^^^^^^^^

A round end with s > 0 comes only when every requester owes Q << (s - 1)
or more, T included. This happens in ordinary mixes whenever every
requester's quantum is below the batch charge of 48 (the 40, 30 and 20 MHz
tenants of the 50 + 40 + 30 + 20 MHz example below, while the 50 MHz tenant
has no batch ready). The raise of T is Q_T << s unless the cap cuts it,
which needs k_T + (Q_T << s) > Q_T at T's credit k_T:

* At s = 1 the cap never cuts, because k_T <= -Q_T.
* At s >= 2 it needs a debt of 2 Q_T or more. At one cycle per vector T's
  debt is at most ``BATCH_HOLD`` - 1 = 47, so a quantum with
  2 Q_T >= ``BATCH_HOLD`` (Q_T of 24 or more, RSV_T of 768 or more) is
  never cut, and the bound above holds as it stands.
* For a short quantum (2 Q_T < ``BATCH_HOLD``) a cut raise gives T only
  Q_T - k_T. From 2^(s-1) Q_T <= -k_T <= 47 the loss,
  (Q_T << s) + k_T - Q_T, is at most Q_T (2^(s-1) - 1) and at most
  47 - Q_T cycles of T's turn for that round.

T can stay backlogged through any number of rounds, so no fixed number of
ring entries pays for these losses, and they must come out of the share
check. A round with a cut raise adds 2^s (r SQ - Q_T) + (1 - r) loss to the
sum that the share check cancels, and this stays at most r SQ - Q_T, as for
a round without a cut, when (2^s - 1)(Q_T - r SQ) >= (1 - r) Q_T (2^(s-1) - 1).
Because (2^(s-1) - 1) / (2^s - 1) < 1/2, the doubled share check
2 r SQ <= Q_T gives this at every s. The host page therefore checks a short
quantum at twice its rate, 2 RATE_T x SQ <= 256 Q_T, and the ring check
keeps its form for every tenant. The earlier worked examples have quanta of
25 or more, so they do not change, and the 50 + 40 + 30 + 20 MHz row is the
example of the doubled check.

The doubled check is needed. With quanta 17, 18, 2 and 9 (RSV 544, 576, 64
and 288) and the first three tenants always ready, tenant 3 at RATE 50
passes the single check (50 x 46 <= 2,304) but falls behind its rate for
good. In the model's arbiter its ring grew to 727 entries within a million
cycles, where the host page's ring check asks for 422 (8,317 against 591 at
8 antennas and 4 layers). At RATE 25 it passes the doubled check.

The model's self-test checks the bound on its cycle-level arbiter at both
sizes, over 400,000 cycles per mix, with smooth, bursty and idle arrivals
and with neighbours that are always ready. In the 50 + 40 + 30 + 20 MHz mix
of the examples one round end in 8 to 14 has s > 0, and no ring came closer
to its bound than 100 entries in any mix.

Own extra ring
^^^^^^^^^^^^^^

A tenant whose own batches cost more than one array cycle per vector needs
more ring than the host page checks. This never affects another tenant,
whose bound above counts only quanta and constants. With C_T the charge of
a batch of v_T vectors (max(v, SPAN) + t(v) with the tile term
t(v) = K max(v / ``TILES``, ``TILE_RT``), so 84 for 48 vectors at ADMM K = 3
and 144 at K = 8 at the full size, 39 for an MMSE 2-PRB group and 135 for
an ADMM one at K = 8):

* Turns that carry the cost. When RATE_T x C_T x SQ x F <= 256 v_T Q_T,
  the derivation above holds in cycles of charge, and the ring needs in
  addition r x 2 t(v) for the tile terms of T's own two slots at
  t1 (its debt stays within the fixed part, below v_T). F is 2 when
  2 Q_T < C_T, because T's own debt can then reach 2 Q_T and a round end
  can cut its raise as above, and 1 otherwise.
* Turns that do not carry it. C_T here includes the job's drain term E
  spread over its batches. Otherwise T falls behind by at most
  r - v_T Q_T / (F C_T SQ) vectors per cycle while its vectors arrive, and
  for N_T vectors of one symbol the ring needs in addition at most
  N_T (1 - 256 v_T Q_T / (RATE_T C_T SQ F)). This assumes that every other
  tenant takes its full share throughout, so it is the largest case.
* Waits on its own batches. A batch that waits for a free ADMM slot of its
  tenant or for the drain of the tenant's last ADMM batch (every MMSE and
  AUTO batch after an ADMM batch) is not ready, so T does not request a
  batch meanwhile and its credit is not charged for it. Once the batch is
  ready it is chosen before the next round end, within the wait bound, so T
  gets at least one batch per round while Q_T covers C_T. The ring needs in
  addition r times the wait on its own batch: its tile term t(v), the
  ``TILE_RT`` round trip of its last results and the drain of every ADMM
  batch that a
  demapper-bound batch must wait for. An ADMM bank keeps one slot free for
  its next batch, because the next batch's own matched-filter and tile ops
  drain the batch before it.

The drain no longer depends on the other tenants' load. Every free demapper
cycle belongs to the tenant that owns its array slot, and a tenant that
waits for its drain with nothing of its own to issue offers a drain turn
(interface specification, drain turns). The turn is a request like a batch:
it is chosen within the wait bound W of the arbitration section, charged to
T's credit and deficit, and holds the array for its L slots, so its last
vector leaves ``mtr_demap`` within W + L + 19 cycles of the offer. The
drain wait of an AUTO tenant, or of a tenant that follows ADMM batches with
MMSE batches, is therefore at most ``TILE_RT`` + 2 plus one such drain bound
per draining slot (two at the end of an ADMM job), each with its two
cycles of count and offer, and it rests on the quanta and constants of the
build alone. Admission counts every turn in the job's drain term E, so the
turns are part of T's reservation and of its share of the quanta.

Examples
^^^^^^^^

Full size, 2,048-entry rings shared by all tenants, SYM_CYCLES 11,400.
Entries per ring are the host page's check, and the last column adds the
tenant's own extra ring. ``make model-examples`` prints every figure of
the table and of the notes below from the reference model.

.. list-table::
   :header-rows: 1

   * - load
     - RSV
     - Q
     - share check, RATE x SQ against 256 Q
     - ring check
     - with own extra
   * - two 100 MHz MMSE
     - 5,700 each
     - 178 each
     - 35,600 <= 45,568
     - 500 each, 1,000 in all
     - no extra
   * - ADMM K = 3 (RATE 100) beside MMSE (RATE 100)
     - 5,883, 3,776
     - 183, 118
     - 30,100 <= 46,848 and 30,208
     - 453, 504
     - ADMM 891 (438 more), 1,395 in all
   * - 100 + 40 + 40 + 20 MHz MMSE
     - 3,744, 1,600, 1,600, 800
     - 117, 50, 50, 25
     - 24,200 <= 29,952, 9,680 <= 12,800, 4,840 <= 6,400
     - 720, 425, 425, 312, 1,882 in all
     - no extra
   * - the same with ADMM K = 8 on the 40 MHz tenants
     - as above
     - as above
     - as above
     - as above
     - 40 MHz 844 each (419 more), 2,720 in all, does not fit
   * - the same with AUTO at K = 8, budget 3, on the 40 MHz tenants
     - 3,744, 1,719, 1,719, 800
     - 117, 53, 53, 25
     - 24,800 <= 29,952, 9,920 <= 13,568, 4,960 <= 6,400
     - 725, 425, 425, 313, 1,888 in all
     - 40 MHz 1,172 each (747 more), 3,382 in all, does not fit
   * - 50 + 40 + 30 + 20 MHz MMSE
     - 1,632, 1,312, 992, 736
     - 51, 41, 31, 23
     - 7,300 <= 13,056, 5,840 <= 10,496, 4,380 <= 7,936, and doubled for
       the short quantum 2 x 2,920 <= 5,888
     - 445, 397, 348, 298, 1,488 in all
     - no extra
   * - four 50 MHz MMSE
     - 2,850 each
     - 89 each
     - 17,800 <= 22,784
     - 512 each, 2,048 in all
     - no extra

Notes on the rows:

* Beside the ADMM carrier (5,883 with its drain term of 96) the MMSE
  carrier needs RSV 3,776 (Q 118). At RSV 3,744 (Q 117) its share check
  fails, 30,000 > 29,952. The ADMM carrier's own cost of 1.78 cycles per
  vector (84 + 96 / 69 per 48 vectors) is not carried by its turns
  (53,548 > 46,848), so its ring holds up to 410 more of the 3,276 vectors
  of a symbol, and 28 for the tile ops of its own slots.
* At RSV 1,600 a 40 MHz tenant at ADMM K = 8 admits 40 PRBs per symbol
  (ten batches of 48 vectors, 1,440 + 96 = 1,536 cycles), against 11
  batches (528 vectors) without the drain term. A 41st PRB would add a
  12-vector batch of 39 + 96 cycles. Its
  quantum of 50 is below half its batch charge of 144, so its turns count
  at half a quantum and carry less than a quarter of its peak rate. The
  host page accepts the mix at 1,882 entries, and then only the 40 MHz
  tenants' own rings can overflow. With AUTO at a budget of 3 groups of 4
  PRBs the cost per symbol is 1,287 + 288 + 144 = 1,719 cycles with the
  drain term, so the 40 MHz tenants need RSV 1,719 (Q 53), which also
  changes the others' ring checks. A quantum of 53 is below half the batch
  charge of 144, so the AUTO tenant's turns count at half a quantum and do
  not carry its 1.35 cycles per vector (628 more of its 1,272 vectors). Its
  waits without requests hold its three groups (3 x 156 cycles) and the
  other 40 MHz AUTO tenant's tile terms of 288 cycles per symbol (118
  more), so neither
  row fits 2,048 entries.
* The 20 MHz tenant's quantum (25) is below its batch charge, so round
  ends with s > 0 can come while it waits, but 2 x 25 >= 48 and its raise
  is never cut.
* In the 50 + 40 + 30 + 20 MHz mix each RSV covers one symbol of the full
  carrier: 133, 106, 78 and 51 PRBs cost 1,623, 1,287, 951 and 615 array
  cycles (1,598, 1,272, 936 and 612 at 8 antennas and 4 layers). The 40,
  30 and 20 MHz quanta are below the batch charge, and the 20 MHz quantum
  of 23 is short, so it is checked at twice its rate. It is refused at
  RATE 21 (6,132 > 5,888), which the single check passes, and at RSV 700
  (Q 21) also at RATE 20, 2 x 20 x 144 > 5,376.

At 8 antennas and 4 layers ``TILE_MAX`` is 192 and C_MAX 240, which raises
every ring. Two 100 MHz MMSE carriers need 612 entries each (1,224), but
the 100 + 40 + 40 + 20 MHz mix needs 1,058, 560, 560 and 380 (2,558) and
four 50 MHz tenants 681 each (2,724), which do not fit. Four tenants fit
up to about 120 MHz in all: four 30 MHz tenants need 485 each (1,940) and
50 + 30 + 30 + 20 MHz at RSV 4,384, 2,630, 2,630 and 1,753 needs 661, 487,
487 and 393 (2,028). Reservations close to the cost of a symbol leave
more room: the 50 + 40 + 30 + 20 MHz mix at RSV 1,632, 1,312, 992 and 736
needs 613, 532, 450 and 365 (1,960). ADMM K = 3 beside MMSE does not fit
the symbol at that size (8,306 + 3,278 = 11,584 cycles with the drain
term), so it is not an example there. With their own extra ring the 40 MHz
tenants of the 100 + 40 + 40 + 20 MHz mix need 882 entries each at ADMM
K = 8 (24 PRBs admitted at RSV 1,600) and 1,438 each at AUTO K = 8, budget
3 (RSV 1,992, Q 62), which do not fit either.

Every counted tenant needs a layer partition of this size, also one that
sends no DL jobs, because RATE covers both rings together.
