Design review
=============

The plan was reviewed before any RTL was written, and once more later by
working concrete cases through it. Each row below is a case that broke the
plan as it stood, the fix we took, and the test or run that covers it. A row
says "not yet covered" until a test that exercises the case runs in
``make test``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - covered by
   * - 16 layers at 256-QAM make 768 LLR bits (1.5 beats) per vector. With
       one egress beat per cycle a 48-vector batch needed 72 cycles, so
       LLRs were lost or the array stalled, and a 256-QAM carrier cost
       4,914 cycles instead of 3,290.
     - high
     - Egress is two banks interleaved on beat address and takes two beats
       per cycle.
     - ``mtr_io`` unit test (two beats per cycle at 16 layers, 256-QAM) and
       the top-level test throughput16 (16 layers, 256-QAM then 64-QAM at
       one vector per cycle, every LLR checked, 1.046 cycles per vector).
   * - ADMM tiles return four final vectors per cycle while an MMSE batch
       sends one per cycle into a demapper that takes one.
     - high
     - MMSE full ops own their demapper slot. The ADMM drain uses the other
       cycles. A tenant's next demapper-bound batch waits for its drain.
     - top-level tests admm_mmse_mix (one ADMM and one MMSE 100 MHz carrier,
       both LLR streams bit-exact) and four_tenants_admm, the ``mtr_demap``
       checker (never two vectors offered in one cycle) and the ``mtr_admm``
       checker (drain only in free demapper slots), and the drain-order case
       of the ``mtr_sched`` unit test.
   * - The throughput target held only for arrival rates between 0.60 and
       0.78 vectors per cycle. At one vector per cycle the egress backlog
       (about 4,000 beats) overflowed, and the arrival profile was not
       stated.
     - high
     - The front-end envelope is specified (bursts up to one vector per
       cycle, the FFT rate on average). Egress holds 4,096 beats.
     - top-level tests throughput2 (two carriers interleaved at the FFT rate,
       10% TREADY low), throughput2_burst (each symbol in one burst at one
       vector per cycle) and arrival_profiles (five arrival profiles), each
       reporting the last-LLR latency of every symbol.
   * - Four 50 MHz tenants with 64-vector ingress partitions: the tenant
       served last waits 144 cycles or more, overflows and aborts because
       of the other tenants' load.
     - high
     - Larger antenna ingress, and a host-page size check on every enabled
       tenant's partition.
     - ``mtr_csr`` unit test (undersized antenna and layer partitions
       refused), top-level tests four_tenants and four_tenants_admm (four
       tenants with interleaved arrivals, one at ADMM K = 8, no overflow for
       tenants within their reservations).
   * - The wait bound missed tile ops that pre-empt a waiting batch, the
       batch committed at the prefetch point and batches whose class
       changed halfway. One tenant could hold both shared ADMM buffers.
     - high
     - The class is fixed when a batch is chosen and its whole cost is
       charged then. A started batch runs to completion. Each tenant owns
       two ADMM batch slots. The bound has the form the arbiter implements.
     - top-level tests reserved_wait and isolation (every batch wait and job
       latency against the model's reserved-share bound), the wait-bound
       assertion of ``mtr_sched_chk`` in every test, and the arbiter cases
       of the ``mtr_sched`` unit test. The formal proof is not set up.
   * - ADMM and AUTO records of 31 words take 32 cycles to prefetch, not
       26. Two AUTO carriers at 31-word strides needed 8,556 words of
       8,192.
     - medium
     - Every record is 25 words. ADMM inverses live in 6-word side slots.
       P is the record length plus one for each kind.
     - scheduler admission cases (ADMM cost with P_A) and top-level test
       admm_auto (AUTO bank with side slots, budget-limited ADMM groups). The
       two-AUTO-carrier admission case is not yet covered.
   * - DL jobs of slot n+1 run during slot n. Binding the active bank at
       activation gave them slot n's MMSE bank, and they were aborted as
       malformed at every uplink-to-downlink boundary.
     - high
     - Banks carry a slot tag, and a job binds the newest ready bank whose
       tag is at or before its target slot.
     - ``mtr_cmem_banks`` unit test (bind by slot tag) and top-level test
       ul_dl_boundary (UL of slot n beside DL of slot n+1 on both tenants,
       each identical to the tenant running alone).
   * - One write port per ADMM state memory for both batch buffers lost a
       write when a yMF fill met a z or lambda write-back.
     - high
     - Every state memory has exactly one writer.
     - ``mtr_admm`` unit test (2-PRB bundles and 12-vector tail batches with
       the next batch filling during iterations, bit-exact), the one-writer
       assertion of ``mtr_admm_chk``, and top-level tests admm_iters and
       admm_mmse_mix.
   * - A tenant soft reset cleared the downstream credits, which are never
       returned, and cut a packet in mid-flight on the shared port.
     - high
     - Credits survive a soft reset. A presented beat completes and an open
       packet is closed with a RESET terminating beat.
     - ``mtr_io`` unit test (soft reset in mid-packet with a held beat) and
       the top-level test soft_reset.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - covered by
   * - Two identical users with rho = 0.001 and a pivot floor of 0.1: the
       second pivot is raised, and a demapper that only sees the diagonal
       of the inverse claims about 20 dB SINR on layers whose real SINR is
       near 0 dB, with the wrong gain on the second layer.
     - high
     - ``mtr_filt`` computes each layer's real gain and error variance from
       the inverse, rho and the added diagonal, and stores both in the
       record header. ``mtr_demap`` scales with them.
     - ``mtr_filt`` unit test (identical users, header SINR within 1 dB of
       double precision) and the top-level test pivot_floor (header SINR
       against the filter actually built, LLR magnitudes per layer).
   * - An EST job aborted after 40 of 69 groups: the front end still sends
       the old groups with the right TID and TLAST, and the next EST job
       takes them as its own, so every filter belongs to other PRBs.
     - high
     - ``est_s`` carries the target slot and the group index in TUSER.
       ``mtr_gram`` accepts only the active job's slot and next group, and
       drops and counts the rest.
     - top-level test est_abort (stale groups of an aborted job dropped and
       counted, the next job's filters bit-exact)
   * - Another tenant's estimates on ``est_s`` delay B's build past the
       instant its DL job binds a bank, so B precodes with old
       coefficients although both tenants stayed within F_T.
     - high
     - The EST deadline is a fixed instant before any data job of the
       target slot can activate, and a slot's bank is chosen only after it.
     - top-level test dl_est_load (another tenant's estimates on ``est_s``
       leave the bank a DL job binds unchanged) and the scheduler's DL unit
       cases.
   * - Admitted ADMM load from tenant A grows tenant B's ingress backlog by
       12 vectors per round until B overflows, and the memories were
       smaller than the plan's own sizing rule for four tenants.
     - high
     - Antenna ingress grows to 2,048 vectors and layer ingress to 512.
       The host page checks each partition against the backlog over a
       configured window. Deficit arbitration bounds every tenant's wait, and
       the backlog bound derived from it sizes the antenna ring (2,048) and
       the layer ring (2,048).
     - ``mtr_csr`` unit test (size check) and top-level test admm_k5_mmse
       (A at ADMM K = 5, B MMSE, both 100 MHz, B never overflows and matches
       B alone).
   * - Admission charged a tenant's UL jobs of slot n and DL jobs of slot
       n+1 to different symbols although they run in the same strobe
       interval, so two admitted tenants needed 13,160 cycles in 11,400.
     - high
     - Each job is charged to the strobe interval in which it executes,
       DL jobs shifted by their lead.
     - top-level test charge_ul_dl (UL of slot n and DL of slot n+1 charged
       to one interval, the job that does not fit refused) and the
       scheduler's admission unit cases.
   * - 2-PRB bundles at K = 8: each ADMM iteration waits for the 12-cycle
       tile round trip, so a 24-vector batch iterates for 96 cycles while
       admission charged 48. A bank of 45 such groups at RSV 4,000 was
       admitted at 3,963, and its last LLR left 4,010 cycles after the
       target strobe, so the job ended DEADLINE.
     - high
     - Every batch of an ADMM record is charged its tile term
       K max(v / ``TILES``, ``TILE_RT``) in the job cost, the AUTO term,
       the batch charge, the class cost and the reserved test
       (``mtr_sched_admit``, ``mtr_sched_ul``, the scheduler checker and
       the arbitration proofs). The same job now costs 6,123 and is
       refused, and 29 groups (3,963) are admitted. ``TILE_MAX`` and C_MAX
       keep their values, because no batch holds more than 48 vectors.
     - ``mtr_sched`` unit test (45 groups refused and 29 admitted at
       RSV 4,000, and a 2-PRB job at K = 8 refused one cycle below its
       cost, all failing with the old charge) and the top-level test
       admm_bundle2_k8 (2-PRB bundles at K = 8, the job ends OK within its
       interval).

Review of the batch cost and fast-tenant backlog change
-------------------------------------------------------

The change charges every batch the array time it holds, states the
reserved share as cycles per symbol interval, and bounds the ingress
backlog of a 100 MHz tenant beside three others. It was reviewed from the
requirements and the changed plan alone.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - covered by
   * - The ring bounds left out a tenant's own arrival burst: a 40 MHz
       tenant whose full batch just missed its turn receives 0.156 x 288 +
       96 vectors in the wait and overflows a ring of 141.
     - high
     - The arrival contract is stated: the peak rate on average over any
       window, with bursts of at most one batch above it, and the burst is
       added to the bound (48 vectors, or 48 / r cycles of window). The
       size rule of the host page is unchanged and the window set by
       software carries the burst time.
     - not yet covered (no test drives a burst above the average rate
       against a minimum-size ring).
   * - Another tenant pushing 1-PRB jobs (cost 39 for 12 vectors) keeps a
       round at 48 + 3 x 33 cycles, so a 100 MHz tenant gains 9 vectors per
       round and overflows after a few intervals. The plan's bound counted
       the other tenants' vectors, not their batches.
     - high
     - The batch arbiter gives each tenant a turn of up to Q_T batches,
       Q_T = ceil(RATE x n x TURN / 12,288), while the declared rates sum
       to at most 200. A round then holds at most the sum of the quanta in
       batches of at most TURN cycles, whatever their size, and the host
       page refuses an enable whose round does not carry every tenant's
       rate. The fast-tenant formula built on the other tenants' vectors
       is dropped.
     - ``mtr_sched`` unit test (turn quantum case, choices replayed
       against round robin with turns) and ``mtr_csr`` unit test (quanta of
       100 + 40 + 40 + 20 and a refused round). The top-level mix test is
       written by verification.
   * - At 8 antennas and 4 layers the plan's text put the next choice 4
       cycles after a batch's first op, which makes the demapper spacing 16
       cycles and the span 14 too small.
     - medium
     - None needed in the RTL. The choice follows the first op by 2 cycles
       (the shadow set frees one cycle after the swap), so the demapper
       path gives LAY / 2 + 12 and the span is 14 at that size. The
       specification now states the derivation with these delays.
     - measured with an instrumented top-level build at 8 antennas and
       4 layers (mmse_bundles): first op to the next accept 3 cycles,
       accept to first op 11, smallest gap between first ops 14. The bound
       checker's occupancy assertion runs in every test.
   * - Two-PRB groups and ADMM on the other tenants raise their array time
       per vector above one, so the host page's check passed mixes whose
       bound failed.
     - medium
     - With turns the other tenants' batch sizes no longer matter. Their
       tile ops lengthened a round, up to 96 per ADMM batch, until the
       arbiter revision below counted turns in array cycles.
     - the turn quantum cases above, and for the ADMM part the rows of the
       arbiter revision.
   * - An AUTO batch chosen reserved with a deficit of 48 and a record that
       turns out ADMM at K = 8 leaves 96 tile cycles uncharged, so X could
       exceed its stated bound.
     - medium
     - An AUTO batch is reserved only when the deficit also covers its tile
       ops, so the ADMM charge is always taken in full. The tile-op part of
       X counts every batch whose tile ops are not charged in the interval.
     - ``mtr_sched_arb_chk`` (class from the deficit and the class cost)
       and ``mtr_sched_chk`` (reserved share) in every unit and top-level
       test with AUTO load.
   * - BACKLOG_CYCLES was not checked against the number of tenants, and
       can be lowered after the enable.
     - medium
     - The enable check requires BACKLOG_CYCLES >= (2 + sum of Q) x TURN
       while the declared rates sum to at most 200, and a later write below
       that window is refused while the enabled tenants' quanta apply. RATE
       is already locked while its tenant is enabled.
     - ``mtr_csr`` unit test (backlog one below the round refused at
       enable, and refused as a later write).
   * - The LLR port is shared, so at peak rates some tenant waits on egress
       for reasons outside its own consumer, which the backlog bound
       counted as the tenant's own wait.
     - medium
     - Closed later. Tenants with a beat and a credit share ``llr_m`` in
       proportion to their declared rates (share counters refilled at a
       round end in the choice cycle), and the stream specification states
       the share and the egress rule a tenant's partition must keep.
     - ``mtr_io`` unit case of two backlogged tenants against a model of
       the share, the ``a_share_*`` assertions of the stream checker, and
       the top-level test egress_share (two 100 MHz tenants at 16 layers
       and 256-QAM, one with a slow consumer).
   * - An AUTO batch might be chosen with both ADMM slots of its tenant
       busy.
     - low
     - Already excluded: an AUTO batch is offered only with both slots
       idle and holds a slot from its choice. The checker now asserts that
       a batch start never finds its slot busy.
     - ``mtr_sched_chk`` (start in a free slot) in every test.
   * - A job's batches straddle two strobe intervals when a tenant's symbol
       is not aligned to ``sym_stb``.
     - low
     - None. The strobe is the symbol boundary of every tenant by the
       interface contract, and jobs are charged to the interval in which
       they run.
     - not covered.
   * - The charge of a batch dropped between its choice and its first op
       (prefetch fault, soft reset).
     - low
     - The charge stands. The reserved-share assertion skips intervals
       with a drop or a soft reset.
     - not covered.

Code review
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - covered by
   * - A batch of fewer than about 33 vectors holds the array for 33
       cycles (39 before an ADMM record) and was charged 26, so a tenant of
       short batches took more than its reservation from the others.
     - high
     - ``mtr_sched_admit`` and ``mtr_sched_ul`` cost every batch
       max(v, SPAN) plus its tile term, in admission and in the
       deficit.
     - ``mtr_sched`` unit test: reserved share case (tenant 0 on 24-vector
       batches, the others' deficits at the strobe; the old cost leaves 226
       against at most 96) and the admission cases (carrier costs 3,303
       and 5,760, fail with the old cost).
   * - The reserved share was stated only through the wait bound, and no
       assertion checked that the charges of an interval cover its array
       time.
     - medium
     - ``mtr_sched_chk`` measures each interval (cycles, carry-in X,
       charges, ready tenants) and asserts the occupancy and share
       statements of the specification at every strobe.
     - every unit and top-level test with the scheduler. The reserved share
       case of the ``mtr_sched`` unit test makes every tenant ready through
       two intervals.
   * - The registered offers see the DL FIFO room and the ADMM slots one
       cycle late, and nothing checked that this cannot overflow either.
     - low
     - ``mtr_sched_chk`` asserts that the DL room, with the vectors counted
       in both the room and the commitment added back, never falls below
       the commitment, and that a batch start never finds its ADMM slot
       busy.
     - every unit and top-level test with DL or ADMM load.
   * - A 100 MHz tenant beside three others is served one batch per round
       of four and falls behind its arrivals.
     - high
     - ``mtr_sched_turn`` gives each tenant up to its quantum of
       consecutive choices, ``mtr_csr_host`` derives the quanta from the
       enabled tenants' RATE and checks the round condition and the backlog
       window at enable, and the checker's wait bound takes the quanta.
     - ``mtr_csr`` unit test (quanta of 100 + 40 + 40 + 20, a round that
       does not carry tenant 0 refused, a window one short refused), the
       ``mtr_sched`` turn case (choices replayed against round robin with
       turns), and the formal proofs ``mtr_sched_issue/arb`` and ``wait``
       with any held quanta.
   * - An AUTO batch could be reserved with a deficit that did not cover its
       tile ops, so part of its ADMM charge was lost.
     - medium
     - The offer's class uses max(v, SPAN) + t(v) for every kind, the
       charge at choice stays max(v, SPAN) for AUTO.
     - ``mtr_sched_arb_chk`` (class against the deficit and the class
       cost) in every test with AUTO load.
   * - The host page's enable check had no concurrent assertion.
     - low
     - ``mtr_csr_chk`` recomputes the size rule, the round condition and
       the window at every enable, and the quanta one cycle after a change.
     - every unit and top-level test that enables tenants.
   * - A ZF bank whose CFG_ZF_POWER is committed at a slot strobe while
       the build runs: ``mtr_gram`` forms alpha from the old P at row 0 of
       a group, ``mtr_filt`` normalizes the same group to the new P, and
       the groups before and after the strobe use different values.
     - high
     - Every setting the build reads (rho, floor, sigma^2, P, AUTO
       threshold, ADMM budget) is sampled once at the EST job start in
       ``mtr_gram``, and P, threshold and budget travel with the group tag
       through ``mtr_ldl`` to ``mtr_filt``.
     - ``mtr_gram`` unit test (settings changed every five cycles from the
       cycle after the job start, every group checked against the values
       at the start) and the top-level tests cfg_commit_zf and
       cfg_commit_auto.
   * - A DL batch running while new gains are committed: ``mtr_dlout``
       read the committed gains for every vector, so one batch used two
       gain sets.
     - medium
     - The gains are taken with the first vector of each batch and held
       for the batch. An assertion checks that no other DL vector comes
       between the vectors of one batch.
     - ``mtr_dlout`` unit test (gains changed inside batches) and the
       top-level test cfg_commit_batch.
   * - A soft reset while AUTO groups are in the filter pipeline:
       ``CNT_AUTO_MMSE_b`` and ``CNT_AUTO_ADMM_b`` counted the choice at
       row 0, so groups that were never written to cmem were counted.
     - low
     - ``flt_csr_auto_valid`` pulses after the header word of the group is
       accepted by ``mtr_cmem`` and passes the partition check.
     - ``mtr_filt`` unit test (+auto run with an AUTO group dropped by a
       soft reset and an AUTO job whose writes fault) and the top-level
       test cfg_auto_count_reset.
   * - ``mtr_admm`` read its M and difference memories in every cycle with
       a batch queued, while filling and while waiting for the tile round
       trip.
     - low
     - Each tile lane reads only for a live vector of an issued tile op,
       and the difference memory not in the first iteration.
     - ``mtr_admm`` unit test with the assertions a_m_read_live and
       a_d_read_after_first, and every ADMM top-level test.
   * - A claim or bind of a disabled tenant in the cycle after the host
       moves its partition gets the old bank start, because the bank start
       registers follow the partition one cycle later and the admitted jobs
       of a disabled tenant still run. The specification said a disabled
       tenant makes no claim or bind.
     - low
     - No RTL change, since the partition check of every access uses the
       new values at once and no access crosses a partition. The interface
       specification states the cycle and asks the host to let the
       tenant's jobs drain before it moves the partition.
     - formal proof ``mtr_cmem/bases`` (bank start of the current
       partition, host changes only while disabled) and the
       ``mtr_cmem/partition`` proof with free partitions.
   * - An AUTO EST job pushed at ADMM budget b, with the budget raised
       before the job starts: the filter build sampled the budget again at
       the start and chose more ADMM groups than the b side slots the bank
       was sized for, so the side slots were written over the tenant's
       other bank.
     - high
     - ``mtr_sched_admit`` takes the budget in the push cycle and queues it
       with the descriptor. The active job shows it on
       ``sch_gr_est_budget``, and ``mtr_gram`` puts that value in the group
       tag in place of ``csr_cfg_admm_budget``.
     - ``mtr_sched`` unit test (budget raised between push and start,
       ``sch_gr_est_budget`` checked while the job is active), ``mtr_gram``
       unit test (committed budget differs from the job's) and the
       top-level test cfg_budget_push.
   * - A tenant commits a shorter ``CFG_UL_DEADLINE`` or a longer
       ``CFG_DL_LEAD`` at a slot strobe while one of its jobs waits in the
       queue or runs. The scheduler read both registers in every cycle, so
       the job was aborted at a deadline that did not exist when it was
       admitted.
     - medium
     - ``mtr_sched_admit`` samples both registers in the push cycle, with
       ``CFG_NPRB``, ``CFG_BUNDLE`` and ``CFG_KINDS``, and the queue entry
       carries them. The queue head, the UL and DL job tables and the
       active EST job test deadlines and lead points with the job's own
       values. An UL job keeps the lead for its bind instant too.
     - ``mtr_sched`` unit test (commit at the strobe with an UL job bound,
       an UL job pushed in the strobe cycle, a DL job at the head and an UL
       job of another tenant) and the top-level test cfg_deadline_job.
   * - Nothing checked that ``sch_gr_est_budget`` holds while its EST job
       is active, only the unit tests sampled it.
     - low
     - Concurrent assertion a_est_budget_held in the scheduler checker,
       from the EST job start rule of the specification.
     - Every test with the checkers bound, among them the ``mtr_sched``
       unit test, which raises the budget while an AUTO job waits.
   * - A 100 MHz MMSE tenant beside 40, 40 and 20 MHz tenants running ADMM
       at K = 8: the host page gives quanta 2, 1, 1, 1 and accepts, but each
       ADMM batch holds the array for 48 + 96 cycles, so a round lasts 528
       cycles and 206 vectors arrive for 96 served. The backlog grows by
       110 vectors per round, so even the whole 2,048-entry ring would
       overflow within 19 rounds. The round check counts batches without
       tile ops, and the limitation leaves the condition to the host.
     - high
     - The plan that counted every batch with its tile ops was reviewed
       and not built (see the review of the round-length plan below). The
       arbiter revision counts turns in array cycles and charges every
       batch its tile ops, and the host page checks each ring against a
       bound that uses only quanta and constants.
     - top-level tests isolation_admm_fast and isolation_admm_load at full
       size (the mix at full reservations, the smallest rings that the host
       page accepts for the window with tile ops, 10% TREADY low), both
       known failures. The host page accepts both. In isolation_admm_fast,
       where the 20 MHz tenant runs MMSE, the 100 MHz ring fills to 715 of
       715 entries (bound 669) and every job of that tenant ends with
       OVERFLOW. In isolation_admm_load the two AUTO tenants overflow their
       own rings instead. At 8 x 4 the host page refuses both mixes at
       enable, because the window with tile ops and the ADMM reservations
       double there.
   * - At 8 antennas and 4 layers a tile op carries two vectors, so a batch
       of v vectors at K iterations issues K v / 2 tile ops, while
       admission, the deficit charge and the class cost took K v / 4. A
       48-vector batch at K = 8 held the array for 192 tile cycles against
       96 charged, and the reserved share and wait bounds did not hold at
       that size.
     - high
     - The tile term divides by ``TILES`` of the build everywhere
       (K max(v / ``TILES``, ``TILE_RT``), K max(6 n, 12) at 8 x 4), in
       ``mtr_sched_admit``, ``mtr_sched_ul``, the scheduler checker and the
       model. An ADMM carrier at K = 3 beside an MMSE carrier costs 11,584
       cycles at 8 x 4 with the drain term and does not fit there. The
       requirement figure is at the full size.
     - ``mtr_sched`` unit test at 8 x 4 (a 2-PRB ADMM job at K = 8 refused
       one cycle above R_T and admitted at R_T, and the deficit after one
       48-vector batch at K = 8), the layout-size costs of the model
       self-test, and the top-level test admm_two_refused at 8 x 4, which
       compares every admission with the model.
   * - An UL job running across a committing slot strobe: ``mtr_demap``
       sampled ``CFG_LLR_SCALE`` at every record header, so the batches
       before the strobe used the old scale and the rest the new one.
     - medium
     - The scheduler marks the prefetch of a job's first batch
       (``sch_ap_pf_job_start``), and ``mtr_apply`` passes the flag on with
       the record header (``ap_dm_hdr_job_start``). The demapper keeps one
       scale per tenant and samples the committed value at a header with
       the flag. Job ids are not compared, because they repeat every
       sixteen jobs. The rule is in the registers section under when
       settings are sampled.
     - ``mtr_demap`` unit test against the reference model (jobs of one to
       several batches, scale changes, dropped records, jobs with the id of
       the tenant's previous job, and jobs whose first header arrives before
       the previous job's last op), the ``mtr_sched`` unit test and checker
       (the flag at the first batch of every job), and the top-level tests
       cfg_llr_scale_job and cfg_strobe_edge.
   * - A DL job running across a committing slot strobe: ``mtr_dlout``
       took the committed gains at every batch, so one job used two gain
       sets. A second gain set per tenant would cost 2,048 flops per tenant
       at full size.
     - medium
     - The commit marks the tenant's DL gains pending. At the first vector
       of the tenant's next DL job, which ``mtr_apply`` marks with
       ``ap_dl_job_start`` from the scheduler's first-batch flag,
       ``mtr_dlout`` uses the shadow gains and pulses
       ``dlo_csr_gain_take``, and the page copies the shadow gains of the
       cycle before. All ports between the units are registers, and a batch
       in the cycle after a take keeps the gains just taken.
     - ``mtr_dlout`` unit test (pending copies against running jobs, jobs
       with the id of the tenant's previous job, a batch in the cycle after
       a take, soft resets), ``mtr_csr`` unit test
       (commit leaves the gains, a write beside the take stays in the
       shadow, commit beside a take), the ``mtr_dlout`` checker, and the
       top-level tests cfg_dl_gain_job, cfg_commit_batch and
       cfg_strobe_edge.

Review of the round-length plan
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The plan for the 100 MHz row of the code review gave the host page a largest ADMM
iteration count per tenant (ITER_MAX), split the tenants into rate tenants
(ITER_MAX = 0) and ADMM tenants, and counted every batch of tenant t in the
round at C_t = ``TURN`` + ``TILE_OPS`` x ITER_MAX_t, with new quanta, a new
enable check, a push refusal ``VE_RING`` for ADMM tenants and a limit of 200
on the sum of RATE. Its worked numbers at both sizes, the carries between
rounds and the 48-vector burst term held up. It was not
built, because the review found the faults below.

.. list-table::
   :header-rows: 1
   :widths: 45 8 47

   * - failing case
     - severity
     - proposed fix
   * - An ADMM tenant's two-job table turns slow service into dropped
       beats. At full size a 40 MHz tenant at ITER_MAX 8 with a 512-entry
       ring gets one batch per 720-cycle round, job n + 1 is not done when
       the first vector of job n + 3 arrives, and the job ends with
       DEADLINE. At 8 x 4 it fails even with the fast tenant at its average
       rate.
     - high
     - Give an ADMM tenant a quantum that carries its own rate at its C_t,
       and refuse a rate that no quantum carries.
   * - ``VE_RING`` refuses the whole-carrier ADMM jobs of passing tests
       (admm_mmse_mix and admm_k5_mmse need 6,552 entries against 2,048),
       and mix4's 20 MHz ADMM tenant with a 96-entry ring could push at
       most 4 PRBs.
     - high
     - Drop ``VE_RING`` and bound an ADMM tenant's ring by its service, as
       for a rate tenant.
   * - One pass of the quanta does not settle. mix4 (100 + 40 + 40 MMSE and
       20 MHz ADMM at K = 3) gets quanta 3, 1, 1, 1 and a round of 324, so
       the 40 MHz check fails (40 x 324 = 12,960 > 12,288) while 4, 2, 2, 1
       would pass. isolation_mix is refused the same way.
     - high
     - Repeat the quantum pass until the quanta stop changing (at most
       ``QUANTUM_MAX`` passes, one per cycle of the check).
   * - Disabling a tenant while others run cuts the fast tenant's quantum
       (6 to 4) while the disabled tenant's admitted jobs run on, 52 more
       vectors per round for about 11 rounds against a margin of 46.
     - high
     - Keep a disabled tenant in the round until its last admitted job has
       ended.
   * - The ring-size rule checks only tenants being enabled. Enable T alone
       with BACKLOG 144 and rings of 160, raise BACKLOG to 1,275, then
       enable three ADMM tenants: every check passes, and T's bound is 594
       against a ring of 160.
     - high
     - Check the ring rule for every tenant enabled after the write.
   * - UL and DL alternation halves a rate tenant's UL share of its turn. A
       ZF tenant gets 3 UL batches of a turn of 6, 144 UL vectors per
       720-cycle round against 207 arriving.
     - high
     - Count a tenant's UL and DL batches against separate quanta, or size
       the quantum of a tenant with DL jobs for both directions.
   * - At 8 x 4, with t = 6 K n, ADMM at K = 3 beside MMSE costs 11,470 >
       11,400 cycles, so the pair no longer fits at the layout size.
     - medium
     - None in the design, since the requirement is stated at full size.
       Layout-size tests use smaller carriers.

Review of the arbiter revision
------------------------------

The revision replaces turns of Q_T batches with a signed turn credit per
tenant, counted in array cycles, with quantum max(1, R_T >> QSHIFT), a
round end in the choice cycle, and a host-page ring check from the wait
bound. It was reviewed from the requirements, the revised plan and the
specification it changes.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - covered by
   * - A 100 MHz DL-only ZF tenant (RSV 4,600) beside a 100 MHz MMSE
       tenant that drains a backlog of 1,000 vectors. With a 64-vector DL
       FIFO the ZF tenant's next batch passes the room test only 3 ops
       before its current batch ends, so at each choice point it is not
       ready, a round ends and the neighbour takes a whole turn. It gets
       48 of every 227 cycles (0.21 vectors per cycle against 0.39
       arriving) and its layer ring overflows.
     - high
     - The DL FIFO holds 128 vectors, two DL batches plus the op-to-write
       latency, so a DL tenant's next batch is ready at its choice point.
       A tenant held back by its own earlier batch (ADMM slots, a drain)
       keeps a positive credit and is chosen before the next round end once
       its batch is ready. The architecture states that tenant's own ring.
     - top-level test dl_zf_beside_mmse at full size, 10% TREADY low: the
       ZF tenant's DL output identical to its run alone, no OVERFLOW, its
       layer-ring peak printed against its bound.
   * - A tenant with RSV 20 has quantum 20 >> 5 = 0 and is never
       eligible, so every choice point ends a round, the array idles and no
       slack batch runs until the tenant's job ends with DEADLINE. With a
       quantum of one and 48-vector batches, 47 round ends in a row left
       the array idle, and every round end cost a cycle that no tenant was
       charged.
     - high
     - Q_T = max(1, R_T >> QSHIFT). The round end is taken in the choice
       cycle from the registered credits, every credit rises by its quantum
       shifted by the smallest common s from 0 to 8 that makes a requester
       positive, capped at its quantum, and the choice is made among the
       raised credits.
     - top-level tests arb_rsv20 (RSV 20 alone and beside others) and
       arb_quantum_one (quantum one with 48-vector batches), every job
       against the model, and the no-idle assertion of the scheduler
       checker (no choice cycle passes without a choice while a tenant
       offers) in every test.
   * - The plan's own reservation of an ADMM carrier beside an MMSE carrier
       (5,800 and 3,400) fails the new share check for the MMSE carrier:
       100 x 287 = 28,700 > 256 x 106 = 27,136.
     - medium
     - RSV follows RATE as well as cost. Beside 5,800 the MMSE carrier at
       RATE 100 needs RSV 3,744 (Q 117, 29,800 <= 29,952), and the
       specification's examples use such values.
     - ``mtr_csr`` unit test (3,400 refused and 3,744 accepted beside
       5,800) and the top-level test admm_mmse_mix with accepted values.
   * - Charging the turn credit at the instants of the interval deficit
       drops it for a reserved choice in the cycle of ``sym_stb``, so a
       batch of up to 144 cycles (240 at 8 antennas and 4 layers) ran free
       once per strobe.
     - low
     - The credit is charged at every choice. The strobe drops only the
       deficit charge.
     - ``mtr_sched`` unit case strobe_choice (a reserved choice in the
       strobe cycle, the credit checked).
   * - The drain of a tenant's ADMM batch uses only demapper cycles that no
       MMSE op takes. An AUTO tenant, or one whose MMSE batch follows an
       ADMM batch, waits for that drain without requesting, while other
       tenants' 48-vector MMSE batches run back to back and take every
       demapper cycle. Neither its credit nor a round end gives it those
       cycles, so its wait and its own ring depend on the other tenants'
       MMSE backlog.
     - high
     - Every free demapper cycle belongs to the tenant whose op, tile op
       or hold took its issue slot, and a tenant whose drain would wait
       offers a drain turn that is chosen and charged like a batch (see
       the review of the drain turn below).
     - top-level tests arb_auto_drain (both sizes), arb_auto_late_mmse and
       arb_drain_job_end, each failing on the design before the change,
       and the isolation scenarios isolation_drain.

Review of the drain turn
------------------------

The drain turn gives a tenant the demapper cycles that its ADMM results
need, so that its drain no longer waits on the other tenants' MMSE load
(the open high row above). Each of two plans was reviewed from the
requirements, the plan itself and the specification sections it changes.
The change is built. The rows of both reviews name the tests that cover
them, and the review of the build decisions follows the revised plan.

First plan
~~~~~~~~~~

A tenant whose next batch waited only on its own drain offered a drain
turn of the vectors still to send. The turn was chosen and charged like a
batch and kept MMSE ops off the array for its cycles. A drain was offered
whenever the tenant's next batch met the slot rule, and drain offers were
left out of the choice while a hold was pending. The plan was returned for
row 1, which needs another mechanism.

.. list-table::
   :header-rows: 1
   :widths: 45 8 47

   * - failing case
     - severity
     - proposed fix
   * - An ADMM carrier at K = 3 on 273 PRBs (RSV 5,820) beside an MMSE
       carrier at RSV 5,580 that pushes up to its reservation. Each
       48-vector batch leaves 24 vectors that its own ops do not drain (12
       on the tail), so the ADMM tenant pays up to 1,644 cycles of drain
       turns per interval that admission did not count. It falls behind and
       misses deadlines that it does not miss alone. Counting these drains
       in admission makes the pair 12,172 cycles, more than a symbol.
     - high
     - Drain a job's interior from the tenant's own cycles (a third batch
       slot is one way), or show that the mix fits with every drain
       charged. Either is a change of mechanism and needs a new review.
   * - Drain offers were masked while a hold was pending, so a round end
       could come while the waiting tenant still had credit. With three
       tenants draining beside a backlogged MMSE tenant, the MMSE tenant
       gains two raises that the wait bound does not count.
     - high
     - Never mask a drain offer, or queue the holds and derive the new
       first term of the wait bound.
   * - A candidate held by the slot rule and also by missing vectors or
       egress room made no offer. An MMSE or AUTO batch behind a drain, or
       a job whose first vectors are late, then waited on other tenants'
       MMSE load, and a partition below 152 beats (16 layers, 256-QAM)
       waited without bound.
     - medium
     - Offer the drain whatever else holds the candidate. An ADMM
       candidate with a free slot still offers nothing.
   * - The owner of a demapper cycle behind a matched-filter op had no
       source. The demapper busy flag covers MMSE ops only, and
       ``mtr_admm`` sees matched-filter results one cycle too late.
     - medium
     - The scheduler tags every issue slot without an MMSE op with its
       owner, and ``mtr_admm`` adds its own tile ops.
   * - The worked examples change and the plan gave no figures. The ADMM
       reservation of 5,800 and the AUTO cost of 4,383 rise, and the AUTO
       row on the 40 MHz tenants no longer fits with its own extra ring.
     - medium
     - State the new costs, reservations, quanta and ring rows, and
       re-baseline the tests that use them against the model.
   * - arb_auto_drain could pass on the current design. A backlog of
       1,000 vectors keeps the MMSE tenant back to back for about 1,000
       cycles, less than either drain bound.
     - medium
     - State a feed that stays back to back longer than the bound, and
       record the failing run before the fix lands.
   * - A soft reset that cuts a hold in the cycle of ``csr_ten_rst`` puts
       the reset on the promote path to ``sch_ap_op_valid``, which is the
       soft-reset path that already fails timing at the unit.
     - medium
     - Cut the hold with the registered reset of the arbiter, and let one
       more hold cycle pass.
   * - The formal environment never let the drain count grow. It then
       excluded the jump to the next slot's count, and with it the stale
       count and the two drains at the end of a job.
     - medium
     - Let the count load any value up to ``BATCH_MAX`` in the cycle after
       the shown slot goes idle, and never grow otherwise.
   * - A choice one cycle late after a hold leaves an array cycle that no
       charge covers, and the occupancy assertion fails.
     - low
     - Register the next-state value of the remaining items, so the choice
       is exact.
   * - The job-end case allowed one drain wait and 25 cycles. The last two
       batches of a job both drain, and ``llr_m`` is shared.
     - low
     - Allow two drain bounds, measured on ``dm_io_valid``.
   * - A tail drain chosen after ``sym_stb`` is charged to the next
       interval, so the tenant's next MMSE job can be up to 60 cycles short
       of reserved deficit.
     - low
     - Count it in the next interval or bound it in X.
   * - A hold also keeps DL and matched-filter ops off the array, though
       neither uses the demapper.
     - low
     - Optional: count the hold down only in slots without an MMSE op.

The revised plan took the fixes of rows 2 to 11 and answered row 1 with the
owner rule. The rows are covered as follows:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - row
     - covered by
   * - 1, uncounted drains of an ADMM carrier
     - arb_admm_cover, ``a_drain_counted`` in every top-level test, and the
       model's drain simulation (make test-model)
   * - 2, masked drain offers
     - the no-idle assertion of the scheduler checker in every test and
       the formal gap and wait tasks
   * - 3, no offer while other conditions hold the candidate
     - arb_auto_late_mmse and arb_drain_egress
   * - 4, owner behind a matched-filter op
     - the ``mtr_admm`` unit test and its checker (one recipient for every
       free demapper cycle)
   * - 5, worked examples
     - make model-examples
   * - 6, arb_auto_drain passing on the old design
     - arb_auto_drain, which failed before the change (waits of 8,120
       cycles at 8 x 4 and 8,900 at full size)
   * - 7, soft reset on the promote path
     - ``mtr_sched`` unit case drain_reset and arb_drain_reset
   * - 8, drain count in the formal environment
     - the formal issue tasks, whose environment loads any count up to
       ``BATCH_MAX`` after the shown slot goes idle
   * - 9, a choice one cycle late after a hold
     - the occupancy assertion of the scheduler checker in every test
   * - 10, two drains at a job end
     - arb_drain_job_end
   * - 11, a tail drain charged to the next interval
     - not covered. The charge of a drain chosen after ``sym_stb`` falls
       in the next interval, and the known issues list it.
   * - 12, holds also keep DL and matched-filter ops off
     - declined, because every slot must keep exactly one owner

Revised plan
~~~~~~~~~~~~

Each free demapper cycle belongs to the tenant whose op, tile op or hold
took its issue slot 9 cycles earlier, and that tenant's oldest draining
slot sends in it. Between two ADMM batches of one job, the matched-filter
and tile ops of the next batch then drain the previous one. The plan shows
this for every pair of batch sizes from 12 to 48 vectors and every K from
1 to 8 at both sizes (83 cycles for 48 vectors at K = 3, for example).
Drain turns remain for the end of a job, a smaller batch after a larger
one and a demapper-bound batch behind an ADMM batch. They are offered,
chosen and charged like batches, queue in the issue stage as hold items
under the choice rule of batches, and admission counts them with a term
per job. We rejected two other mechanisms: charging every ADMM batch its
drain at its choice, which makes the requirement's pair 14,828 cycles, and
a third batch slot, which grows the ADMM state memories by half and still
needs drain turns at the end of a job.

The plan takes the proposed fixes for rows 2 to 11 of the first review
and answers row 1 with the owner rule and an exact admission term. It
declines row 12, because every slot must keep exactly one owner. The
review accepted it with the fixes below. Row 1 narrows the offer rule
within the plan's mechanism, so no further review was needed, but the
test that shows it must pass before the row closes.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - covered by
   * - A second ADMM tenant U holds the tile shadow set, so T's next batch
       of the same job waits with a free slot and is not offered. T's
       batch starts its drain with no batch of T in flight, and T is
       charged a drain of 48 that the next batch's own ops would have
       covered. Beside a 40 MHz tenant at K = 8 this costs T up to 480
       unadmitted cycles per interval, and T at RSV 5,808 falls to slack
       and misses.
     - high
     - A candidate of the draining batch's own ADMM job that has a free
       slot never offers a drain, whatever holds it. Drains then arise
       only with both slots busy, with an MMSE or AUTO bank next, or at
       the end of a job.
     - top-level test arb_admm_cover with U (ADMM K = 8, 40 MHz) beside T
       and an MMSE tenant: zero DEADLINE for T, T's LLRs identical to T
       alone, at most two drain turns per job of T and a_drain_counted
       with no exemption but row 3's. ``mtr_sched`` unit case with a free
       slot of the same job and ``ap_sch_pf_tready`` low for U's record,
       where no drain is offered.
   * - The own extra ring of the AUTO row left out the other tenants' tile
       ops, which stretch the items ahead of the tenant's hold and the hold
       itself. The other 40 MHz AUTO tenant adds 288 tile ops per symbol,
       so the row needs 544 entries per 40 MHz tenant and 2,126 in all.
     - medium
     - The other tenants' tile ops per symbol count in the wait without
       requests, in the model's ring load and in the method of the
       architecture notes. The AUTO row is stated as not fitting 2,048
       entries.
     - the model's ring load with the new term, and the AUTO ring peaks of
       arb_auto_drain at full size against the model's bound.
   * - The egress branch of the offer fires when T's room is short only
       for a while, because another tenant's beats share ``llr_m``. With
       a 152-beat partition beside a tenant at equal rate, T pays drains
       that its next batch would have covered, and a_drain_counted exempts
       them.
     - medium
     - A drain is offered for egress only when the room test fails with
       T's whole partition empty. The scheduler takes T's partition size
       from the host page as a registered value, and the exemption is
       limited to that case.
     - ``mtr_sched`` unit cases with room short at a 152-beat partition
       (no offer) and at a 100-beat partition (offer). Top-level case with
       T at 152 beats beside a tenant loading ``llr_m``, 10% TREADY low,
       with a_drain_counted.
   * - The feed of arb_auto_drain was not admissible. At 0.75 vectors per
       cycle B needs about 8,550 cycles per interval against RSV 2,000, so
       its pushes are refused, its backlog runs out and the test can pass
       on the current design. A backlog of 1,800 vectors also leaves 248
       ring entries at 8 x 4 for the AUTO tenant.
     - medium
     - The test states B's jobs, the symbol length and both ring
       partitions, shows that the host page accepts them, and prints B's
       admitted cost per interval.
     - arb_auto_drain, first on the current design (fails, the wait
       printed), then on the change.
   * - A soft reset drops T's hold, but nothing cleared T's pending drain,
       so T would never offer a drain again. A drain chosen in the cycle of
       ``csr_ten_rst`` is possible too, because the arbiter sees the reset
       one cycle late.
     - low
     - A dropped hold clears the pending drain like a hold that ends, and
       a drain chosen in the reset cycle is dropped the same way.
     - ``mtr_sched`` unit case: a drain chosen in the cycle of
       ``csr_ten_rst``, a hold dropped midway, then a new ADMM job of T
       that must drain.
   * - The job-end case measured from the last matched-filter op, which
       leaves out the last batches' tile ops, the tile round trip and the
       offer.
     - low
     - Measure from the job's last tile op, with ``TILE_RT`` + 2 ahead of
       the two drain bounds.
     - the top-level job-end case.
   * - Only the oldest draining slot is offered, so the end of a job takes
       two turns and two drain waits.
     - low
     - Optional, to be decided in the build.
     - ``mtr_sched`` unit case with two draining slots.
   * - The promote of the committed batch now waits on the holds ahead of
       it, whose count depends on ``adm_sch_tile_next``. The promote
       drives ``sch_ap_op_valid``, the end point of the soft-reset path
       that fails timing at the unit.
     - low
     - The promote reads the registered next-state of the items, as issue
       reads the current batch today, and the path from
       ``adm_sch_tile_next`` joins the unit's port budget.
     - unit synthesis of ``mtr_sched`` with its port-budget report, where
       the path to ``sch_ap_op_valid`` is no longer than before.

Review of the build decisions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Building the revised plan took four decisions that it left open: an idle
issue slot belongs to the tenant of the last item issued, a free cycle whose
owner has no draining slot goes to the oldest draining slot of any tenant, a
tenant offers no drain while an item of its own is in the issue stage, and
admission counts a job's drains with a term per job. One reviewer who had no
part in the plan read these decisions with the revised plan and worked cases
through them. The build takes every fix below.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - covered by
   * - Interior drains with both slots busy. With 48-vector batches at
       K >= 4 the next batch's first one or two matched-filter ops reach the
       demapper before the previous batch starts draining. The net count is
       2 when the next batch leaves the issue stage, the next-but-one
       candidate has no free slot, and a drain of 2 is charged on every
       transition that admission did not count (14 to 24 per transition at
       2-PRB bundles and K = 8).
     - high
     - The net count also subtracts the tile ops of the tenant's younger
       slot that are still to issue, because they are cycles the tenant
       will own. The older batch then drains on them.
     - ``mtr_admm`` unit test (counts lowered by tile ops still to come),
       the model's drain simulation in make test-model (no turn inside a
       job), and ``a_drain_counted`` in every top-level test.
   * - A smaller batch after a larger one inside a job (K = 3, 8-PRB
       bundles, a job from PRB 2 gives 48 then 24 vectors) needs one turn
       that a job-end term leaves out.
     - high
     - The ADMM term adds the vectors of the larger batch of such a pair.
     - the model's drain term and drain simulation (make test-model), and
       ``a_drain_counted`` in every top-level test.
   * - AUTO with 8- or 16-PRB bundles needs a turn after every ADMM batch,
       because the next AUTO batch waits for both slots. At K = 8, budget 3
       and 16-PRB bundles that is 470 to 576 cycles against a term of 144.
     - high
     - The AUTO term is 12 x bundle PRBs x min(groups, budget) vectors,
       capped at the job's vectors.
     - arb_auto_drain at both sizes with ``a_drain_counted``.
       ``cfg_commit_auto`` shows a remaining gap (see the known issues).
   * - The count reaches the scheduler two cycles after the tag of its
       issue slot, so every hold is followed by a spurious hold of one or
       two cycles, and at K = 3 every transition is offered 1 or 2 cycles.
     - medium
     - A tag of issue cycle c is in the count of cycle c + 1, and the
       scheduler offers no drain within two cycles of the tenant's last
       item.
     - ``mtr_admm`` unit test (holds of the shown count, after which the
       slot never shows a count again).
   * - Holds of several tenants chosen in consecutive cycles queue ahead
       of a committed batch, 36 + 96 cycles that neither the wait bound nor
       ``RING_HOLD`` counts.
     - medium
     - A hold takes the committed position like a batch, so the items
       ahead of any tenant stay the current item and one committed item.
       Offers are never masked.
     - the wait-bound assertion of the scheduler checker in every test,
       and the formal wait task.
   * - With a 100-beat partition the room test fails with T's partition
       empty, but T's next batch is an ADMM batch of the same job with a
       free slot, so the exemption suppresses the offer and T waits on the
       other tenants' MMSE load.
     - high
     - The egress case offers a drain whatever the same-job exemption
       says.
     - ``mtr_sched`` unit case drain_room, and arb_drain_egress (152 beats
       no egress turn, 100 beats one).
   * - The ADMM carrier of the requirement's pair costs 5,760 + 60 with a
       job-end term and is refused at RSV 5,800.
     - low
     - The examples are restated from the model. The term also covers an
       abort after any batch (the two largest batches), so the carrier
       costs 5,883 and the MMSE carrier beside it needs RSV 3,776.
     - make model-examples, admm_mmse_mix with the model's reservations.

Review of the ring bound at shifted round ends
----------------------------------------------

The ring bound took every round end with shift s = 0. A reviewer who had no
part in it worked mixes in which no quantum covers its batch charge. The
plan that came out of the derivation checks a short quantum (2 Q_T below
``BATCH_HOLD``) at twice its rate in the host page's share check and keeps
the ring check. A second reviewer read that plan and the build decisions of
the drain turn.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - covered by
   * - Quanta 17, 18, 2 and 9 (RSV 544, 576, 64, 288) with the first three
       tenants always ready. Tenant 3 at RATE 50 passes the single share
       check, but capped raises at shifted round ends cost it turn cycles
       in every round, and its ring grows without bound (727 entries within
       a million cycles against 422 at full size).
     - high
     - The host page checks a quantum with 2 Q_T < ``BATCH_HOLD`` at twice
       its rate, 2 RATE_T x SQ <= 256 Q_T.
     - the model's ring simulation on its cycle-level arbiter (make
       test-model), ``mtr_csr`` unit cases on either side of the bound,
       and arb_shift_ring at both sizes.
   * - The 50 + 40 + 30 + 20 MHz example at RSV 1,500, 1,200, 1,000 and 736
       passes the host page, but a full 50 MHz carrier costs 1,623 cycles
       per symbol and a 40 MHz one 1,287, so every full push of those
       tenants is refused.
     - medium
     - The example uses RSV 1,632, 1,312, 992 and 736.
     - arb_shift_ring with full carriers, every push admitted.
   * - A hold item has no record prefetch, so two choices can come in
       consecutive cycles, and a credit charged in the first is still
       positive in the registers of the second. A tenant charged twice
       owes up to 95, and a quantum of 24 to 47 could then be cut at a
       shifted round end.
     - medium
     - Choices stay at least two cycles apart.
     - the choice-spacing assertion of the arbiter checker, and the formal
       issue tasks.
   * - The text said the worked examples keep quanta of 25 or more, and
       quoted the model's real bound of 421 where the host page asks 422.
     - low
     - Corrected in the architecture notes.
     - make model-examples.

Review of soft reset against completion
---------------------------------------

A case worked through the soft reset rules showed that a job's completion
entry and its packet could disagree. We now hold that a soft reset discards
only what belongs to jobs that have not ended, and that a job whose packet
is complete in its output buffer has ended with the status of that packet.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - covered by
   * - An UL job of 24 vectors under ``llr_m_tready`` low has its first beat
       presented, its packet closed and its entry posted OK. A soft reset of
       its tenant then cleared the egress partition, so ``llr_m`` carried
       the presented beat and a RESET beat while the entry said OK.
     - high
     - The egress counts the unread beats of reported packets and keeps
       them across the reset, with the beats already read out for them, and
       the packer writes on behind them. A close reported in the cycle
       before the reset posts its status in the reset cycle.
     - ``mtr_io`` unit test (closed packets waiting behind a held beat
       across a soft reset, closed by the last vector and by a term) and the
       ``mtr_io`` checker (every reported close leaves as a TLAST beat with
       its status, and is never lost), and the top-level test
       reset_closed_ul at both sizes.
   * - A DL job's TLAST entry is written to the DL FIFO one to three cycles
       before its tenant's soft reset. The packet left whole on
       ``dl_ant_m`` while its close report waited in the report queue, and
       the scheduler, which ignored reports in reset, ended the job RESET.
     - high
     - The completion queue holds the tenant's DL entries for eight cycles
       after ``csr_ten_rst``, and the DL job table posts every close report
       that arrives in the meantime. Entries still open then take RESET.
     - the close checker of the scheduler (every report posts its entry
       with its status), the completion-queue checker and its formal proof,
       and the top-level test reset_closed_dl (the reset 0 to 10 cycles
       before the TLAST beat, the entry against the packet) at both sizes.

Review of the changed plan: soft reset, job start, tile term and AUTO budgets
-----------------------------------------------------------------------------

The four changes above (soft reset against completion, the job start from
the scheduler's first-batch flag, the tile term of ADMM batches and the
ADMM budgets of AUTO jobs) were reviewed from the requirements and the
specification alone. The review recomputed the cost examples, the wait
table, the share checks and the AUTO term for every bundle size, and found
them right. The faults found:

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - covered by
   * - Two 273-PRB ADMM carriers at K = 2 cost 5,055 each and pass every
       host check. There is one tile shadow set, so the next ADMM record is
       chosen only after the previous batch's first tile op: a 48-vector
       batch has its first op 98 cycles after the previous one, against a
       charge of 72 at K = 2. Their 138 batches need 13,452 cycles per
       symbol against 11,400, so the backlog grows, and one tenant's load
       makes the other miss.
     - high
     - A second tile shadow set in ``mtr_apply``, and a tenant's next
       ADMM or AUTO batch waits only for the first tile op of its own
       started batch (review of the changed plan below). Charging the
       chain instead would refuse the ADMM and MMSE pair of the
       requirements.
     - admm_two_carriers at full size and admm_tile_order at both sizes,
       the ``mtr_apply`` unit test and checker, and the drain simulation
       of the model's self-test.
   * - While another tenant's ADMM record holds the tile shadow set, T's
       ADMM batch is not ready, so neither the wait-bound check nor the
       reserved-share check counts the cycles it waits.
     - medium
     - None yet. With two tile sets T waits only while the records of
       two other batches hold both. Count such a cycle as offered in both
       checks.
     - README, known issues.
   * - No bound covers the wait of an ADMM batch from its last matched
       filter result to its first tile op behind another batch's
       iterations (about 25 cycles at the full size and 54 at 8 x 4 in the
       example of the review).
     - low
     - None yet. State the bound (TILE_MAX + 2) and add it to the own
       extra ring.
     - README, known issues.
   * - AUTO budgets: an EST job's effective budget counted every unbound
       AUTO UL job of its tenant, also those ahead of it, which never bind
       its bank. When such a job leaves the queue the budget can rise after
       an AUTO UL job pushed behind it took its b* from the lower value.
     - medium
     - Only the AUTO UL jobs pushed after the EST job count, so its
       effective budget can only fall while it waits. The RTL could not
       reach the failing claim, because the activation hold keeps E's
       request out of cycles p + 1 to p + 7 and the claim in p + 9 reads
       the queue of p + 7, which holds U (without the hold E claimed in
       p + 6 at 30). The hold stays, because a push in the cycle after E's
       commit reads a queue without E.
     - ``mtr_sched`` unit test (the chain, with the bound checker's
       a_auto_bank_covered) at both sizes, the formal tasks
       ``mtr_sched/bmc``, ``deep_est``, ``deep_ops`` and ``cover_est``, and
       the top-level test auto_budget_lowered (the chain, U's b* and the
       bank's ADMM groups against the model) at both sizes.
   * - Soft reset: a tenant's complete packets stay in its egress partition
       after the reset while its consumer is stalled. With the tenant then
       disabled, its host registers unlock and another tenant can be given
       the partition and overwrite the kept beats, and no register shows
       when the partition is empty.
     - high
     - A tenant whose egress holds a beat, an open packet or an owed
       RESET beat stays in the egress overlap rule of the host page, with
       its ``EGR_BASE``, ``EGR_SIZE`` and ``RATE`` locked, and
       ``TEN_STATUS`` shows it (review of the changed plan below).
     - The top-level tests reset_kept_partition and egress_busy_unlock at
       both sizes, the ``mtr_csr`` and ``mtr_io`` unit tests and
       checkers.
   * - Soft reset: a packet counts as complete by its close report, and
       close reports of all tenants leave one per cycle. T's close can be
       pushed into the reset cycle by another tenant's report in the same
       cycle, so whether T's packet is kept depends on another tenant's
       traffic.
     - medium
     - None yet. Define completeness by the write of the last beat by the
       cycle before the reset, and post such closes during the reset.
     - The top-level test reset_close_contention at 8 x 4, which found no
       outcome changed by meeting closes (README, known issues).
   * - Soft reset: the Reset section says that only what belongs to jobs
       that have not ended is discarded, while both coefficient banks of
       the tenant are emptied, ready ones included.
     - medium
     - The Reset section states that the banks are emptied whatever their
       state.
     - reviewed text.
   * - Soft reset: whether a RESET beat owed at a second soft reset is sent
       once or twice, the cycle of an EST post at the reset, and the
       close-report invariant that calls every post a report, were left
       open or stated too widely.
     - low
     - A tenant owes at most one RESET beat, and a further soft reset
       before it is sent adds none (streams, tenant soft reset). The cycle
       of an EST post at the reset and the close-report invariant stay
       open.
     - The ``mtr_io`` unit test (two and three soft resets before the
       RESET beat) and its checker; the rest in the README, known
       issues.
   * - Job start: a batch chosen the cycle before its tenant's soft reset
       has its prefetch accepted in the reset cycle. The specification does
       not say when ``sch_ap_pf_drop`` reaches ``mtr_demap`` against the
       header of that record.
     - medium
     - The scheduler sends the drop in or after the cycle of the
       record's ``ap_sch_pf_done``, and the drop applies to the last
       header, UL or DL. The array interface states both.
     - The top-level tests review_pf_drop_sweep and review_dl_drop at
       both sizes, and the ``mtr_apply`` checker.
   * - Job start: a DL record whose header word faults reads as an MMSE
       header, and with the first-batch flag it samples
       ``CFG_LLR_SCALE`` into the tenant's held UL scale while an UL job
       of the tenant is running.
     - low
     - The scheduler names the direction of every prefetch
       (``sch_ap_pf_ul``), ``mtr_apply`` returns it with the header
       (``ap_dm_hdr_ul``), and only UL headers sample or change the held
       scale or load a parameter set.
     - The top-level tests dl_fault_scale and dl_fault_scale_first at
       both sizes, the ``mtr_demap`` unit test and checker.

Review of the changed plan: tile shadow sets, counted egress and UL headers
---------------------------------------------------------------------------

The three mends of the faults above (a second tile shadow set in
``mtr_apply``, a tenant kept on the host page while its egress holds beats,
with ``TEN_STATUS``, and the direction of every prefetch carried to the
demapper) were reviewed from the requirements, the changed plan and the
specification alone. The review recomputed the gap between consecutive
first ops of ADMM batches with a cycle model of the choice, prefetch,
tile-op and drain rules, at K = 1, 2, 3 and 8, at both sizes, for 48-vector
and 12-vector batches, with one and with two ADMM tenants.

With two ADMM tenants the second set gives the gap of the cost section
back. At the full size and 48 vectors the gaps are 60, 72, 84 and 144 at
K = 1, 2, 3 and 8, equal to the charges, against 96, 96, 96 and 155 with one
set. At 8 antennas and 4 layers they are 72, 96, 120 and 240 against 83,
107, 131 and 251. Batches of 12 vectors stay below their charges, and pairs
of tenants at different K come out at their mean charge. The review also
found these parts right: the sets are freed in load order, a faulted ADMM
header takes no set while a faulted side word's set is freed by its drop,
the per-slot demapper sets and beta are untouched by the second set, the
counted state and the busy flag taken in the first access cycle can only
refuse a write that would pass a cycle later, and the UL flag closes the
case of the faulted DL header.

Building the plan showed one more fault, listed last. The faults found:

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - covered by
   * - A drop during a running ADMM prefetch. A's batch waits for its
       first tile op with set X loaded, B's ADMM record is being read into
       set Y, and B is soft reset before the read ends. "The newer set" is
       then X, so either A's batch iterates with B's inverse or Y stays
       loaded with no batch and every later first tile op takes the wrong
       set.
     - high
     - The scheduler already holds every drop to the cycle of its record's
       ``ap_sch_pf_done`` or later, so the newest set is always the
       dropped record's. The array interface states it, and the
       ``mtr_apply`` checker keeps its own queue of loaded sets and asserts
       that a drop never frees the set of a started batch.
     - The top-level test review_pf_drop_sweep at both sizes (B reset in
       every cycle from its accept to two cycles after its
       ``ap_sch_pf_done``), admm_tile_order, the ``mtr_apply`` unit test.
   * - Dummy first tile ops with two sets. Two started batches can wait
       for their first tile op. If a reset tenant owes one dummy for two
       batches, a set is lost for good, and if the dummy loses its place in
       start order, a younger batch of another tenant takes the older
       inverse.
     - high
     - ``mtr_admm`` already keeps one dummy per started slot in its
       iteration queue, in start order. The ADMM section states that at
       most two batches wait for a first tile op, one per set and at most
       one per tenant (last row).
     - The top-level tests review_dummy_order and admm_tile_order at
       both sizes, the ``mtr_admm`` checker (at most one waiting batch per
       tenant, two in all).
   * - The second set does nothing for a lone ADMM tenant. Its batch
       n + 2 also needs n's slot, which is free only once n has drained, so
       its first ops are 84, 90, 96 and 155 cycles apart at K = 1, 2, 3 and
       8 against charges of 60, 72, 84 and 144. The model-ring case keeps
       this wait.
     - medium
     - The specification states that the gap of the cost section holds
       when ADMM batches of two tenants alternate, and that one tenant's
       batches n and n + 2 are also spaced by n's drain, which the own
       extra ring covers only in part.
     - model-ring (known failure), and the top-level test admm_k1_gap
       at full size (each first op against the later of the cost gap and
       the slot's drain).
   * - A drop of a DL record. X's MMSE batch has had its first op and its
       parameters wait in the demapper. Y's DL batch is prefetched, and Y
       is soft reset. If the demapper ignores DL headers, the last header it
       took is X's, and the drop discards X's parameters.
     - high
     - The demapper takes its last-header flag at every header, UL or DL,
       so a DL header clears it and a drop of a DL record changes no
       demapper state. ``mtr_admm`` keeps no state for a drop.
     - The top-level test review_dl_drop at both sizes (Y reset 0 to 10
       cycles after its accept), the ``mtr_demap`` unit test and checker.
   * - A disabled tenant with a stalled consumer would stay counted for
       good. Its kept packets or owed RESET beat need credits that never
       come, so with the planned rule it stays in the RSV sum, SQ and n and
       every host register stays locked, and a tenant on other partitions
       is refused for ever.
     - medium
     - Only the egress overlap rule takes a tenant whose egress is busy,
       and only its ``EGR_BASE``, ``EGR_SIZE`` and ``RATE`` stay locked.
       Its egress share keeps its weight while it drains. With a consumer
       that never returns credits, only ``rst_n`` frees the range.
     - The ``mtr_csr`` unit test (a new tenant beside the busy one on
       other partitions accepted, one on its egress range refused), the
       top-level test egress_busy_unlock at both sizes, the model's
       self-test of the host rules.
   * - A second soft reset with a RESET beat owed could be read as owing a
       second beat, which leaves the fall of the busy bit and
       ``TEN_STATUS`` open.
     - low
     - A tenant owes at most one RESET beat. The busy bit falls in the
       cycle after the last beat's transfer when nothing else is held.
     - The ``mtr_io`` unit test (second and third soft resets before the
       RESET beat, one during the first reset) and the checker's
       a_reset_beat_owed_once.
   * - The drain term rests on a job's next batch being chosen only after
       the batch's first tile op. With two sets the next batch of the same
       tenant can be chosen before it, and the model's drain simulation
       then showed two drain turns inside one job and a turn credit of
       -190 against the floor of -143.
     - high
     - A batch of an ADMM or AUTO bank of T is offered only while no
       started ADMM batch of T waits for its first tile op
       (``adm_sch_tile_wait``). Two tenants still alternate on the two
       sets.
     - The model's drain simulation (every check of the drain term and
       the credit floor), the ``mtr_sched`` unit test and checker,
       admm_two_carriers.

Review of the changed plan: no port-to-port path in a unit
----------------------------------------------------------

The plan removes every combinational path from an input to an output port
of a unit, so that each layout run meets the half-period port budgets of
the one SDC. The bank table moved into ``mtr_sched`` (``mtr_sched_banks``),
``mtr_sched``, ``mtr_io`` and ``mtr_filt`` register their own copies of the
soft reset from ``csr_ten_rst_next`` and ``csr_ten_in_rst_next``, the write
collision rule is evaluated in both ``mtr_cmem`` and ``mtr_filt``, and the
TREADY of ``ul_ant_s``, ``lay_s`` and ``est_s`` is gated with the
synchronized reset in ``mtr_top``. The review worked from the requirements,
the plan and the RTL of the change.

We found the transfers at the ``mtr_top`` ports unchanged. Every copy of the
soft reset loads in the same edge the value that the host page loads, which
is a pulse when TEN_RST is written with the bit set while the tenant's timer
is zero, and in reset until the cycle after the timer reads one. All copies
are reset by the same ``rst_n_sync``, so they equal ``csr_ten_rst`` and
``csr_ten_in_rst`` in every cycle after reset. The copies in ``mtr_io``
reset to all ones and load at the first edge, which is exactly the cycle of
the old ``init_cycle``. The two collision rules are the same expression on
the same nets, with ``CMEM_SUB_W`` from the same parameters at 8 x 4 and
64 x 16, and a write that is not valid cannot transfer on either side, also
from unknown state. The stream TREADYs follow the same ``rst_n_sync`` net
as before. The partition check of every access stays in ``mtr_cmem`` and
reads the host registers itself, so a wrong bank start from the moved table
still faults instead of crossing a partition, and a soft reset still
empties the tenant's banks in the cycle of ``csr_ten_rst``.

We checked the aim with Yosys, selecting the input cone of every output
port up to flip-flops and memory write ports, on every unit and every
laid-out sub-block at 8 x 4 and on every unit but ``mtr_apply`` at 64 x 16.
No unit has a port-to-port path. On the RTL before the change the same check
finds the paths that the README lists for ``mtr_cmem``, ``mtr_io``,
``mtr_sched``, ``mtr_filt`` and ``mtr_gram``. Only ``mtr_csr_host`` keeps
some (row 5). The change adds no long path. ``mtr_sched`` synthesized at the
layout size with its full queue depth meets setup by 426.3 ps at WC, and its
paths through the bank table (a queue read pointer through ``u_req`` and
``u_banks`` to the job head) arrive at 1.1 to 1.4 ns with at least 1,748 ps
of slack. In ``mtr_filt_out`` the path from ``ap_cm_rd_addr`` to the write
queue takes 253 ps after the input budget and meets setup by 1,278 ps.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 32

   * - failing case
     - severity
     - fix
     - covered by
   * - The formal tasks of ``mtr_sched`` had free bank answers. With the
       table inside, a cover added to the environment of ``mtr_sched/bmc``
       reaches a granted claim in step 11, but no ready bank and no granted
       bind within the 16 steps of the task, where the RTL before the change
       grants a bind in step 11. The task still passes, so no property is
       checked on a trace with a bound data job. ``mtr_sched_fv`` drives the
       removed ports, so ``deep_est``, ``deep_ops`` and both cover tasks no
       longer elaborate, and ``mtr_cmem_fv`` likewise.
     - high
     - Cut ``u_banks`` in every ``mtr_sched`` task, keep the environment's
       assumptions on its outputs, and add covers of a granted claim and
       bind to ``bmc``. Prove ``mtr_sched_banks`` alone in the ``banks``
       and ``bases`` tasks with the free-request harness of ``mtr_cmem``
       moved to it. Its assumptions become checks of the scheduler: at most
       four references per tenant (``a_references_bounded``), no claim or
       bind in the first cycle after reset, and none of a tenant whose
       partition changes in that cycle, asserted in ``mtr_cmem_bank_chk``.
     - not yet covered. The bind cover of ``mtr_sched/bmc`` and the
       retargeted ``mtr_cmem`` tasks.
   * - The soft reset is evaluated twice, in ``mtr_csr`` for the copies and
       in ``mtr_csr_host`` for ``csr_ten_rst``, which seven units still use.
       A change to one, such as dropping ``~csr_ten_in_rst`` from
       ``csr_ten_rst_next``, pulses the copies in ``mtr_sched``, ``mtr_io``
       and ``mtr_filt`` on a TEN_RST write during a running reset while the
       other units see none. No assertion compares the copies with each
       other or with the host page.
     - medium
     - Load the pulse and the timer of the host page from the same
       next-state terms, so the rule is written once. Assert in
       ``mtr_csr_chk`` that ``csr_ten_rst`` and ``csr_ten_in_rst`` equal
       the previous cycle's next values, and in a checker bound to
       ``mtr_top`` that every copy equals them in every cycle after reset.
     - not yet covered. Both assertions in every top-level test.
   * - The collision rule is written twice. ``a_wr_take_rule`` in the
       ``mtr_cmem`` checker and in ``mtr_cmem_part_chk`` restates the line
       of ``mtr_cmem`` and fails only if that line is edited.
       ``a_wr_hold`` catches a word that the filter drops while
       ``mtr_cmem`` waits, but nothing catches a word that ``mtr_cmem``
       takes while the filter keeps it. The word is then written twice, and
       a write outside the partition is logged and counted twice.
     - medium
     - Assert in a checker bound to ``mtr_top`` that the filter's accept
       equals ``wr_take`` of ``mtr_cmem`` in every cycle. The cmem section
       states the transfer condition as the contract of both units.
     - not yet covered. The assertion in every top-level test, and row 4.
   * - Mutant M08 names the text ``flt_cm_wr_ready = rst_n &&`` in
       ``mtr_cmem.v``, which the change removed, so its row fails and
       ``make mutants`` fails.
     - medium
     - Move M08 to the line that now does the job, ``wire wr_take =
       flt_cm_wr_valid &&`` in ``mtr_cmem.v``, with the same operator. The
       fault makes the two collision rules disagree, so it also tests row
       3.
     - not yet covered. M08 against mmse_bundles.
   * - ``mtr_csr_host_layout`` keeps its port-to-port paths (from
       ``host_word`` to ``host_rdata``, ``host_locked`` and
       ``host_chk_need``, from ``host_wdata`` to ``host_chk_need`` and from
       ``sch_csr_live`` to ``host_locked``) and its budget table in the SDC,
       so one layout run still needs special budgets. Nothing stops a later
       change from adding such a path to a unit before a layout run.
     - medium
     - Lay out ``mtr_csr`` whole, which has no such path, or keep the
       table and say in the README that this run is the exception. Add the
       input cone check above to ``make elab`` for every unit and laid-out
       sub-block.
     - not yet covered. ``make elab`` with the check.
   * - The bank table, the ping-pong swap and the ready flags, which the
       requirements place in ``mtr_cmem``, are now in ``mtr_sched``. The
       architecture, the cmem interface section and the bank binding
       section still describe the bank ports, ``flt_cm_wr_ready``, the
       TREADY outputs of ``mtr_io`` and ``mtr_gram``, and ``mtr_top`` as
       wiring only.
     - medium
     - State where the banks are and why, move the bank rules to the
       scheduling section, give the transfer condition of record writes
       without a ready, and list the TREADY gates of ``mtr_top``.
     - reviewed text.
   * - ``syn/config.mk`` gives ``mtr_sched`` at the small size queue depths
       of 4 instead of 16. No run of ``PNR_RUNS`` uses it, and a layout at
       that size would not hold the queues the block ships with.
     - low
     - Drop it, or name the run that needs it in the README with the full
       depth timed by ``make synth``.
     - reviewed text.
   * - The coverage exclusion of the APB state default arm names line 412
       of ``mtr_csr.v``. The new lines moved the arm to line 425, so the
       exclusion now hides the branch on ``sch_csr_push_done`` and leaves
       the default arm counted.
     - low
     - Move the exclusion to line 425.
     - ``make coverage``.

We acted on the review as follows. The bank table went back into ``mtr_cmem``
(row 6). A second form, in which the table exports its registers and
``mtr_sched`` evaluates the answer rule from them, met every port path in the
full-size unit syntheses of both units and passed the top-level tests at
8 x 4, but the unit testbench and the formal tasks of ``mtr_sched`` were not
brought to its ports in time, so ``mtr_sched`` and the bank table are as
before the change, with the combinational answer of ``mtr_cmem`` and the
soft reset gating of ``mtr_sched`` as known issues. Row 1 no longer applies,
and row 2 concerns ``mtr_io`` and ``mtr_filt`` only. A checker bound to ``mtr_top``
(``mtr_top_chk``) asserts that the copies of the soft reset in ``mtr_io``,
``mtr_io_out``, ``mtr_filt`` and ``mtr_filt_out`` equal the CSR's, and
``mtr_csr_chk`` that the next values lead ``csr_ten_rst`` and
``csr_ten_in_rst`` by one cycle (row 2). The same checker asserts that the
filter's accept equals ``wr_take`` of ``mtr_cmem`` in every cycle (row 3).
M08 now turns the collision rule of ``mtr_cmem`` off, and the unit test of
``mtr_cmem`` kills it (row 4). ``make elab`` runs the input cone check on
every unit and every layout top and fails on any path outside the budget
table of ``mtr_csr_host`` and the two known ones (row 5). The queue depth of
the small ``mtr_sched`` run is named in the README (row 7), and the coverage
exclusion follows its line (row 8).
