.. _scheduling:

The scheduler (``mtr_sched``) keeps one descriptor queue and one completion
queue per tenant. A pushed descriptor is validated and costed, and if it is
admitted it waits in its tenant's queue. Jobs leave the queue in order, claim
or bind a coefficient bank, and then run: an EST job in the filter pipeline,
an UL job as a series of batches on the apply array. Every admitted job ends
with exactly one completion entry, in the order in which its tenant pushed
it.

The rules below use these constants. The figures are for the full build
(``ANT`` = 64, ``LAY`` = 16), the formulas hold at every size.

.. list-table::
   :header-rows: 1

   * - name
     - value
     - meaning
   * - P_M
     - REC_WORDS + 1 = 26
     - prefetch time of an MMSE or ZF record
   * - P_A
     - P_M + ceil(3 LAY / 8) = 32
     - prefetch time of an ADMM record with its inverse slot
   * - BATCH_PRB
     - 4 (48 vectors)
     - largest batch
   * - TILE_RT
     - 12
     - tile round trip of an ADMM iteration
   * - TILES
     - ANT / LAY = 4
     - vectors carried by one ADMM tile op (2 at 8 antennas and 4 layers)
   * - TILE_MAX
     - 8 max(48 / TILES, TILE_RT) = 96
     - largest tile term of one batch, a full batch at K = 8 (192 at 8
       antennas and 4 layers)
   * - SPAN
     - max(REC_WORDS + ceil(3 LAY / 8) + 8, LAY / 2 + 12) = 39
     - most array cycles from a batch's first op to the next batch's first
       op, for a batch of fewer than SPAN vectors (14 at 8 antennas and
       4 layers)
   * - PF_LEAD
     - P_A + 4 = 36
     - ops of the current batch left when the next batch is chosen
   * - DM_FIRST
     - LAY / 2 + 9 = 17
     - fewest cycles from the accept of a prefetch to the first op of its
       batch
   * - DM_GAP
     - LAY / 2 + 11 = 19
     - fewest cycles between two prefetch accepts
   * - BATCH_HOLD
     - max(48, SPAN) = 48
     - most array cycles from a batch's first op to the next batch's first
       op, not counting tile ops (48 at 8 antennas and 4 layers)
   * - C_MAX
     - BATCH_HOLD + TILE_MAX = 144
     - largest charge of one batch (240 at 8 antennas and 4 layers)
   * - QSHIFT
     - 5
     - the quantum of a tenant is its reservation shifted right by QSHIFT
   * - RAISE_MAX
     - 8
     - largest shift of a round end
   * - EGR_SLACK
     - 8
     - egress beats kept free for packer and report delay
   * - DEADLINE_SPAN
     - 8
     - symbol strobes over which UL deadlines are timed

Time and deadlines
~~~~~~~~~~~~~~~~~~

We count strobes. The slot counter resets to 255 and the symbol counter to
13, so the first ``slot_stb`` starts slot 0, symbol 0. A ``slot_stb``
increments the slot counter modulo 256 and clears the symbol counter. A
``sym_stb`` without ``slot_stb`` increments the symbol counter. A free
running symbol index counts every ``sym_stb``. Counters change at the end of
the strobe cycle, so every rule below sees in cycle c the strobes of the
cycles before c.

Each job keeps its own deadline settings. In the cycle of its push
(``csr_sch_push_valid``) the job samples ``csr_cfg_ul_deadline`` as its
deadline D and ``csr_cfg_dl_lead`` as its lead λ, and it keeps both until
it ends. Every rule below that names D or λ uses the values of the job it
is applied to, and never the committed registers of a later cycle or of
another tenant. A commit therefore changes only the jobs pushed after it.

At push the target (slot, symbol) is turned into a target symbol index:
t = index + 14 d + symbol - current symbol, where d is the slot distance
(target slot minus current slot, modulo 256). An EST job gets the index of
symbol 0 of its slot. The deadline rules then work on indices only, so they
assume 14 symbol strobes per slot.

Two instants are derived from an index x:

* The strobe of x, and the cycles elapsed since it. The scheduler keeps the
  elapsed count of the last ``DEADLINE_SPAN`` strobes (saturating).
* The lead point L(x) of a job, the instant λ cycles before the strobe of x
  as predicted from ``csr_host_sym_cycles``. L(x) has passed in cycle c
  when the current index is x or later, or when it is x - 1 and the cycles
  since the last strobe plus λ reach ``csr_host_sym_cycles``. A lead of a
  whole symbol or more therefore puts L(x) at the strobe of x - 1.

.. list-table::
   :header-rows: 1

   * - job
     - deadline
   * - UL, target index t
     - the strobe of t has passed and more than D cycles have elapsed since
       it, or t lies ``DEADLINE_SPAN`` or more strobes back
   * - DL, target index t
     - L(t)
   * - EST, slot s starting at index t
     - L(t - 1), the lead point of the last symbol of slot s - 1

L(t - 1) of slot s is also the bind instant of the slot: no data job for
slot s binds a bank before its own L(t - 1) (see activation). An UL job
uses its λ for this instant only, and D for its deadline. When the EST job
and the DL jobs of a slot were pushed with the same lead, a ZF bank has a
whole symbol between its deadline and the deadline of the first DL job that
uses it.

An UL job is checked against its deadline until its last op is issued, a DL
job until its last op is issued and an EST job until it ends. The deadline
flags are registered, so the scheduler acts on a deadline one cycle after it
passes. A job whose
deadline has passed when it reaches the head of its queue ends at once with
DEADLINE.

Push and validation
~~~~~~~~~~~~~~~~~~~

``mtr_csr`` hands the three descriptor words to the scheduler and holds the
APB write until ``sch_csr_push_done``, which comes six cycles after
``csr_sch_push_valid``. Only one push is in flight. The rules below are
checked in this order, and the first one that fails gives the code in
``sch_csr_push_err`` and in the ``EL_PUSH`` log entry. A refused descriptor
changes no queue, cost or counter.

.. list-table::
   :header-rows: 1

   * - code
     - refused when
   * - VE_DISABLED
     - the tenant is disabled (``csr_ten_en`` low) or in soft reset
       (``csr_ten_rst`` or ``csr_ten_in_rst`` high in any cycle of the push)
   * - VE_TYPE
     - type is 3
   * - VE_PRB
     - PRB count is 0, or first PRB + count exceeds ``csr_cfg_nprb``
   * - VE_LAYERS
     - layers is 0 or above LAY, the mask is zero, or layers exceeds
       (ANT / 4) times the number of mask bits set
   * - VE_MODE
     - the kind bit is clear in ``csr_cfg_kinds``, or the kind does not suit
       the type: UL takes MMSE, ADMM or AUTO, DL takes ZF, EST takes any
   * - VE_MOD
     - never in this build, because every 2-bit modulation code is valid
   * - VE_ITER
     - an UL job of kind ADMM or AUTO has K outside 1 to 8
   * - VE_WINDOW
     - the target is outside the admission window below
   * - VE_CMEM
     - (EST) the bank size exceeds half of the tenant's cmem partition
   * - VE_ADMIT
     - (UL, DL) the job cost plus the cost already charged to its interval
       exceeds ``csr_host_rsv``
   * - VE_FBUDGET
     - (EST) the groups of the job plus the groups already admitted for its
       target slot exceed ``csr_host_fbud``
   * - VE_QFULL
     - the descriptor queue holds 16 descriptors
   * - VE_CQ_ROOM
     - 16 admitted jobs of the tenant are not yet popped from its completion
       queue
   * - VE_BUNDLE
     - never in this build, because every bundle code is valid

The admission window uses the slot distance d defined above:

* EST: d is 1 or 2.
* UL: d is 0 to 2, the symbol is at most 13, and for d = 0 the symbol is at
  or after the current symbol.
* DL: as UL, but for d = 0 the symbol must be after the current symbol.

The bundle of a job is ``csr_cfg_bundle`` at push, B = 2 << code PRBs, and
it is kept with the descriptor. The own budget of a job is
``csr_cfg_admm_budget`` as committed in the cycle of its push. An EST job
sizes its side area with it. An AUTO UL job is costed with b*, and an AUTO
EST job builds its bank with its effective budget, both defined in the
section on ADMM budgets below. Both are at least as large as needed for the
banks that the job can meet, whatever budget is committed between two
pushes.

Groups lie on the carrier's bundle grid: group g holds PRBs g B to
g B + B - 1. A job with PRBs p0 to p1 covers groups p0 / B to p1 / B
(shifts), G groups in all. The bank size of an EST job in cmem words is
G x REC_WORDS, plus G x ceil(3 LAY / 8) for ADMM, plus min(G, own budget) x
ceil(3 LAY / 8) for AUTO. It must not exceed (limit - base) / 2 of the
tenant's partition.

Cost and admission
~~~~~~~~~~~~~~~~~~

A job's PRBs split at group boundaries into portions, and a portion of m
PRBs splits into batches of ``BATCH_PRB`` PRBs, the last one holding
m mod 4 PRBs when that is not zero. A batch of v = 12 n vectors (n PRBs)
costs the array cycles it can hold:

   c = max(v, SPAN) + t(v)

where the tile term t(v) = K max(v / ``TILES``, ``TILE_RT``) for a batch of
an ADMM record at K iterations and t(v) = 0 otherwise. ``mtr_admm``
iterates one batch at a time, and tile op j of iteration i + 1 is ready
``TILE_RT`` cycles after tile op j of iteration i, so a batch holds the
array for t(v) cycles of tile ops although it issues only K v / ``TILES``
of them. At the full size no batch has more than ``TILE_RT`` tile ops per
iteration, so every ADMM batch has t(v) = 12 K. At 8 antennas and 4 layers
t(v) = K max(6 n, 12).

The first term covers the batch's full ops and the record spacing. While
the array is busy, the next batch is chosen two cycles after the current
batch's first op at the earliest (``mtr_apply`` frees its shadow
set the cycle after the swap), the prefetch is accepted in the next cycle,
and the batch's first op follows W + 5 cycles after the accept for a record
of W words (W = REC_WORDS, plus ceil(3 LAY / 8) for an ADMM record), and no
earlier than ``DM_FIRST``. So the gap from a batch's first op to the next
batch's first op is at most max(v, SPAN), and it is exactly SPAN for a
batch of fewer than SPAN vectors followed by a batch of an ADMM record (at
8 antennas and 4 layers, by any batch). The second term covers the batch's
iterations, its tile ops (one array cycle each, wherever they fall) and the
round trips in which it waits for them. A batch of SPAN vectors or more
runs back to back with the next one.

An UL or DL job costs the sum of max(v, SPAN) over its batches, plus the
drain term E of the job and a tile term:

* ADMM: the sum of t(v) over the job's batches.
* AUTO: min(G, b*) T_B, where T_B is the sum of t(v) over the batches of
  one whole group of B PRBs (B the bundle size in PRBs, b* the job's ADMM
  budget below). A group that the job covers only in part has no larger
  tile term than a whole one, so the AUTO term bounds the tile terms of
  whichever groups turn out ADMM.
* MMSE and ZF: none.

The drain term counts the drain turns (see drain turns) that the job's
batches can cause. Let v_1 to v_n be the vector counts of the job's
batches in issue order.

.. list-table::
   :header-rows: 1

   * - kind
     - drain term E
   * - MMSE, ZF
     - 0
   * - ADMM
     - the sum of the two largest v_i (v_1 when n = 1), plus v_i for every
       i <= n - 2 with v_(i+1) < v_i
   * - AUTO
     - min(12 B min(G, b*), 12 N)

The term follows from three facts of the drain turn.

* Every turn drains one batch, its tenant's oldest draining batch, and
  is charged at most that batch's v. The turn's length is the net count of
  ``mtr_admm``, so every cycle of the hold finds the batch still draining
  or empty, and a batch gets at most one turn. A turn is counted against
  the job of the batch it drains.
* A batch of an ADMM job gets no turn while the job's next batch has a free
  ADMM slot (offer rule 5). Its turn needs both slots held, by the batch and
  by the next batch b' of the same job, and b' past its last matched-filter
  op. b' is chosen only after the batch's first tile op, because no batch of
  an ADMM bank of the tenant is chosen while a started ADMM batch of the
  tenant waits for its first tile op (see ADMM batches). Its first op
  therefore comes at least P_A + 2 cycles later, and from there
  its v' matched-filter ops and K v' / ``TILES`` tile ops own the free
  demapper cycles that drain the batch. For v' >= v this covers all of v,
  and no turn comes. A batch followed by a smaller one within the job can
  need a turn, and the job's end, wherever it falls (the last batch, or an
  abort after batch i), leaves at most two batches to drain, v_(i-1) and
  v_i, at most the two largest. The ADMM term is the sum of these cases.
  With batches of at most four PRBs a batch followed by a smaller one
  before the last batch occurs only in the first portion, when it has more
  than four PRBs and not a multiple of four and the job has more groups.
* A batch of an AUTO bank is chosen only when both slots of its tenant are
  idle, so every batch whose record turns out ADMM needs its own turn before
  the tenant's next batch. The bank holds at most b* ADMM groups, so the
  job's are at most min(G, b*), each of at most B PRBs, and together at most
  the job's 12 N vectors.

The one turn that E does not count is the egress turn (offer rule 7), which
comes only when the tenant's egress partition is too small for its batches
and is the host's choice. The scheduler checker asserts in every test that
the drain cycles charged to a job, egress turns aside, never exceed its E.

Each tenant has a charge per symbol interval, the cycles between two
``sym_stb``. A job is charged to the interval in which it runs. An UL job
runs in the interval of its target symbol t. A DL job runs before L(t), so
it is charged to interval t - 1 when its lead λ is below
``csr_host_sym_cycles`` and to interval t - 2 otherwise. UL and DL jobs of
one tenant share the charge of an interval, also across a slot boundary
(an UL job of symbol 13 and a DL job of symbol 0 of the next slot). A job is
admitted only if the charge of its interval plus its cost is at most
``csr_host_rsv``. Admission adds the cost to the charge and nothing ever
refunds it, not even when the job is aborted. An interval keeps its charge
after it ends, because a DL job of the next symbol at a lead of a whole
symbol is charged to the interval before the current one. EST jobs cost no
array cycles. Their groups are charged per target slot against
``csr_host_fbud`` in the same way.

The charge holds a job inside its interval only while the tenant's batches
follow each other on the array at their cost. A tenant's next ADMM batch
waits for its own previous batch's first tile op and for the slot of the
batch two before, and a batch of an AUTO bank waits for both slots of its
tenant to be idle (see ADMM batches). The charge counts none of these
waits. When the ADMM batches of two tenants alternate, each tenant's waits
are filled by the other's batches. A tenant whose batches do not alternate
with another tenant's is spaced by its own waits, so a job whose cost fits
the interval can still end after it. With the deadline one cycle before
the next strobe, a job that costs c and ends e cycles after its strobe
misses it for every ``SYM_CYCLES`` from c to e. Admission keeps every job
of such a tenant inside its interval when ``SYM_CYCLES`` is at least the
figure below. The figures come from the reference model over every kind,
bundle, K and group count that a bank holds, with one job alone and its
vectors arriving at 255/256 per cycle (``make model-lone``).

.. list-table::
   :header-rows: 1

   * - tenant
     - full size
     - 8 antennas, 4 layers
   * - ADMM
     - 10,698 (4-PRB groups, K = 8, 69 groups)
     - 17,204 (16-PRB groups, K = 8, 18 groups)
   * - AUTO, every group ADMM
     - 25,774 (2-PRB groups, K = 8, 132 groups)
     - 21,964 (16-PRB groups, K = 8, 18 groups)

At the rated 11,400 cycles every lone ADMM job of the full size ends inside
its interval. A lone AUTO tenant whose groups turn out ADMM can end after
it (354 of the model's 1,741 admitted jobs). Beside an MMSE carrier of 273
PRBs, whose batches take the array at each of the tenant's waits, the
largest ADMM or AUTO job that fits the rest of the interval and of cmem ends
after it in 8 of 32 ADMM cases (K = 6 to 8) and 31 of 32 AUTO cases. The
README lists these cases.

Examples at the full size with 4-PRB bundles, where 273 PRBs form 68 groups
of 4 PRBs and one of 1 PRB (``make model-examples`` prints them from the
reference model):

.. list-table::
   :header-rows: 1

   * - job
     - cost
   * - MMSE, 273 PRBs
     - 68 x 48 + 39 = 3,303
   * - ADMM, K = 3, 273 PRBs
     - 3,303 + 36 x 69 + 96 = 5,883
   * - AUTO, K = 3, ADMM budget 30, 273 PRBs
     - 3,303 + 36 x 30 + 48 x 30 = 5,823
   * - MMSE, 1 PRB
     - 39

The ADMM job's batches are 68 of 48 vectors and one of 12, each with a
tile term of 36. Its drain term is 48 + 48 = 96 (an abort can leave two
48-vector batches to drain). The AUTO job has b* = 30 when no bank or
queued EST job of its tenant has a larger budget.

With 2-PRB bundles an ADMM job of 90 PRBs at K = 8 has 45 batches of 24
vectors. Each holds the array for 8 round trips of 12 cycles, so the job
costs 45 x (39 + 96) + 48 = 6,123 and is refused at R_T = 4,000. At that
reservation 29 such groups (3,963) are the most that are admitted.

Two MMSE carriers with R_T = 5,700 each are admitted (6,606 cycles of
11,400). An ADMM carrier with R_T = 5,883 beside an MMSE carrier with
R_T = 3,776 is admitted (9,186 in all), and 3,776 is also the smallest
reservation that passes the host page's share check for the MMSE carrier at
RATE 100 beside 5,883 (Q 183 and 118, 100 x 301 = 30,100 <= 256 x 118 =
30,208). Two ADMM carriers need 11,766 cycles per interval, and the host
page keeps the sum of the reservations at or below
``csr_host_sym_cycles`` (11,400), so the push of the second one is refused
with ``VE_ADMIT`` whatever the split. At 8 antennas and 4 layers a
12-vector batch costs 14, and 110 at ADMM K = 8.

An admitted descriptor gets a job id equal to the position of its entry in
the tenant's completion queue (4 bits). The entry is reserved at admission,
so ids are unique among the tenant's jobs that are not yet popped.

Activation
~~~~~~~~~~

The head of each tenant's queue is activated in order. One tenant is served
per cycle, round robin, and an activation takes four cycles during which the
tenant's head is not looked at again.

An EST job activates when the tenant has no active EST job. It claims a bank
(``sch_cm_claim_*``). If the claim is refused it stays at the head and
claims again later. Once granted, ``sch_gr_est_act`` rises with the job's
fields, the group count on ``sch_gr_est_ngroups`` is G, and
``sch_gr_est_budget`` shows the job's effective budget (see ADMM budgets of
AUTO jobs). The fields hold their values while ``sch_gr_est_act`` is high.

An UL job waits at the head until the bind instant of its slot has passed,
no active EST job of the tenant is for that slot or an earlier one, the bank
state of an EST job that ended has been sent to ``mtr_cmem``, fewer than two
UL jobs are active, and ``io_sch_egr_room`` is at least 1. Without an active
EST job it binds at the bind instant. It may bind while the tenant's
previous UL job is still receiving. It then binds (``sch_cm_bind_*``):

* No bank: the job ends with NOT_READY.
* A bank whose kind, layers, mask or bundle differ from the job, or whose
  PRB range does not contain the job's range: the reference is released
  and the job ends with MALFORMED.
* Otherwise the job opens its packet (``sch_io_open``), is queued for its
  receive with nvec = 12 x PRB count (see below) and starts its batches.

Jobs that end at the head send nothing to ``mtr_io``, so they leave no
packet on ``llr_m`` or ``dl_ant_m``.

A DL job activates by the same rules with these differences. It waits for
fewer than two active DL jobs of the tenant instead of UL jobs, and for
``io_sch_dlq_room`` above TEN instead of egress room, so that the packets
that every tenant may open at the same time all find their entry. Its bank
must be a ZF bank: a DL job bound to an MMSE, ADMM or AUTO bank, or an UL
job bound to a ZF bank, ends with MALFORMED, because the kinds differ. A
bound DL job opens its packet with ``sch_io_dopen`` (job id, slot and
symbol for TUSER) and is shown for its receive on ``sch_io_lrx_*``.

The bank of a slot is selected at a fixed instant. No data job of slot s
binds before its L(t - 1), which is the EST deadline of the slot when both
jobs were pushed with the same lead. A data job also waits for the
tenant's EST job of its slot to end, so another tenant's load on ``est_s``
can delay a build only into its deadline and never changes which bank a job
binds. At an uplink-to-downlink boundary the UL
jobs of slot n keep the MMSE, ADMM or AUTO bank they bound, and the DL jobs
of slot n + 1 bind the ZF bank after L(t - 1) of slot n + 1, so both run
side by side on the two banks.

ADMM budgets of AUTO jobs
~~~~~~~~~~~~~~~~~~~~~~~~~

An AUTO bank holds as many ADMM groups as the effective budget of its EST
job allows, and an AUTO UL job is costed with b*, a budget at least as large
as that of every AUTO bank it can bind. Only UL jobs are AUTO, because a DL
job is always ZF. The two values are taken from the tenant's own jobs and
banks only:

* b* of an AUTO UL job is the largest of its own budget, the recorded budget
  of each of the tenant's banks, and the effective budget of each AUTO EST
  job of the tenant in its descriptor queue.
* The effective budget of an AUTO EST job E is the smaller of its own budget
  and the least b* of the tenant's AUTO UL jobs pushed after E that have not
  bound a bank. These are the jobs behind E in the queue and an AUTO UL push
  still in admission. An EST job of another kind has its own budget as its
  effective budget.

Jobs ahead of E do not count. The queue is served in order, and an UL job
binds only a bank whose EST job has already run, so a job ahead of E never
binds E's bank. The effective budget of a queued EST job therefore only
falls while it waits, and every b* that was taken from it stays at least as
large as the budget it builds with.

A job is in the descriptor queue from the cycle after its
``sch_csr_push_done`` to the cycle in which it leaves the head, by a bind,
a claim or an end at the head. A job behind E cannot bind before E has left
the head, so while E is queued every AUTO UL job behind it counts.

Each of the two banks of a tenant has a recorded budget, zero after
``rst_n``. A granted claim sets the record of its bank to the effective
budget of the claiming EST job, or to zero when the job is not AUTO, from
the cycle after the claim. The record stays while the bank is building or
ready, with or without references, because a ready bank can be bound until
it is claimed again. The bank is released, and its record drops to zero from
the next cycle, in the cycle of its cancel (``sch_cm_cancel_valid``) and in
the cycle of ``csr_ten_rst``. A later claim of the same bank replaces the
record. An active EST job counts only through the record of its bank, and
it keeps counting there after it ends.

The cycle rules are these:

* b* is taken in the push cycle. The bank records are those of that cycle,
  and the queue terms use the queue as it was in the cycle before. The push
  itself is not in that queue, so it does not lower the effective budgets
  it reads.
* The effective budget of an EST job is taken for the claim in cycle g
  from the queue as it was in cycle g - 2. It is shown on
  ``sch_gr_est_budget`` from the job start and never changes after it.
* An AUTO EST job does not request its activation in a cycle that follows
  a cycle in which an AUTO UL push of its tenant was in admission, from its
  ``csr_sch_push_valid`` cycle to its ``sch_csr_push_done`` cycle six
  cycles later. Each such push, admitted or refused, holds the request for
  seven cycles. A request in cycle r is granted in cycle r + 1 at the
  earliest.

The hold is needed because a push can read the queue before E has entered
it. E's commit ends in cycle c and a push in cycle c + 1 reads the queue of
cycle c, without E. Its b* then does not cover E, and E must not claim
before the push is in the queue behind it. The push is in the queue from
cycle c + 8, E's request comes in cycle c + 9 at the earliest, and the claim
in cycle c + 10 reads the queue of cycle c + 8. In general a push in cycle p
holds E's requests in cycles p + 1 to p + 7, so the earliest claim is in
cycle p + 9 and reads the queue of cycle p + 7, the first that holds the
push. The effective budget that E builds with is therefore never taken
while an AUTO UL push behind it is in admission.

Together these rules give every AUTO UL job U a b* at least as large as the
effective budget of every AUTO bank it binds, in every order of pushes,
commits, claims and binds. Take E, the EST job of the bank that U binds,
so E was pushed before U:

* If E is in the queue that U's push reads, b* of U is at least E's
  effective budget of that cycle. E's claim reads the same value or a
  smaller one. A claim in the push cycle reads the queue one cycle older,
  which holds the same value, because a commit that lowers it holds E's
  request in the cycle before the claim.
* If E has claimed by then, U finds the record of E's bank.
* If E entered the queue after the cycle that U's push reads, U is behind
  E, and E's claim reads a queue that holds U, so E's effective budget is at
  most U's b*.

As an example, the tenant's queue holds V (AUTO UL, b* 5) and behind it E
(AUTO EST, own budget 30), with bank 0 ready and recorded at 5. E's
effective budget is 30, because V is ahead of it. U (AUTO UL, own budget 5)
is pushed in cycle p and takes b* = 30. V leaves the queue in cycle p + 2,
which changes nothing for E. E is claimed in cycle p + 9 with budget 30, and
U later binds E's bank with a cost that covers it.

No push is refused for the sake of these rules. A commit of another budget
changes only the cost of the AUTO UL jobs pushed after it, which stays at
the largest budget of a bank that can still be bound. A bank that is
cancelled or claimed again can no longer be bound, so its budget no longer
counts.

Receiving jobs
~~~~~~~~~~~~~~

The UL jobs of a tenant receive their vectors one job at a time, in queue
order. We show ``mtr_io`` the oldest job whose receive has not ended as the
current job (``sch_io_rx_*``), and the job bound behind it as the next job
(``sch_io_rx_next_*``). Both sets change only as follows.

* A job bound in cycle a is shown from cycle a+1, the cycle of its
  ``sch_io_open`` pulse. It is the current job if the tenant has no other
  job receiving, the next job otherwise.
* ``io_sch_rx_done`` in cycle c ends the receive of the current job. From
  cycle c+1 the next job is the current one and no next job is shown.
* In cycle c itself ``mtr_io`` already matches the tenant's beats against
  the next job. It does the same in every cycle in which ``sch_io_rx_act``
  is low.

A vector presented in cycle t is matched in cycle t+1, so the first vector
of the next job can be presented in the cycle right after the TLAST of the
current job. It is accepted when the next job was bound no later than the
cycle in which that vector is presented. Back-to-back symbols of a tenant
therefore need no idle cycle between them, as long as the job of symbol n+1
binds before symbol n ends.

A current job aborted while receiving (deadline) stays current for one more
cycle with ``sch_io_rx_act`` low, in which its vectors are counted, and the
next job becomes current in the cycle after. A next job that is aborted
before it becomes current owns no vector and leaves at once.
``sch_io_rx_next_act`` is high only while a current job is shown or is being
counted.

Batches and issue
~~~~~~~~~~~~~~~~~

The batches of an UL job issue in PRB order, and batches of one tenant
issue in queue order. A batch of tenant T is ready when the ADMM slot rule
below holds and:

* its vectors are in the ingress ring, that is ``io_sch_avail`` minus the
  vectors of T's chosen batches not yet popped is at least v;
* egress has room, that is floor(6 (D + v w) / W_B) + ``EGR_SLACK`` is at
  most ``io_sch_egr_room``, where w is layers x bits per symbol (the LLRs of
  one vector), D is the number of LLRs of T's chosen batches not yet seen on
  ``dm_io_valid``, 6 is the width of an LLR and W_B = 32 ``LAY`` is the width
  of an ``llr_m`` beat (512 bits at full size).

A batch that needs more beats than the tenant's egress partition can ever
offer is never ready. A 48-vector 256-QAM batch of 16 layers needs 72 beats
plus ``EGR_SLACK``, which a partition of 64 beats never has. Its job then
issues no further batch and ends with DEADLINE at its deadline, and egress
never overflows. The host must therefore size each partition for the
largest batch of its tenant, with at least floor(6 v w / W_B) +
``EGR_SLACK`` + 2 beats, rounded up to an even size because bit 0 of the
size is ignored. The 2 are for the two packets that a tenant can hold open,
each of which keeps one beat.

The issue stage holds its items in the order in which they were chosen:
the current item, which is issuing, at most one drain turn that follows it
(see hold items), and at most one committed item, a batch that waits for
its prefetch or a drain turn, which waits for the items ahead of it. The
next item, a batch or a drain turn, is chosen when:

* no item is committed;
* no item was chosen in the cycle before;
* the current item is not a batch that has yet to issue its first op;
* the current item and the drain turn behind it have at most ``PF_LEAD``
  array slots left in all, or there is no current item;
* ``ap_sch_pf_ready`` is high.

The slots left are taken from a register that holds the next-state value,
so the choice is made in the first cycle in which the rule holds. Choices
are therefore at least two cycles apart, and each choice sees the credits
and offers after the charge of the one before (see turn credit). The
tenant is picked by the arbiter below.
The choice sends ``sch_ap_pf_*`` with the record base, bank base + REC_WORDS
x (g - g0) for group g and the bank's first group g0, in the next cycle.
``sch_ap_pf_job_start`` is high when no batch of the job has been chosen
before, so it marks the first batch of every job whatever the job ids of
the jobs before it. A job whose first batch is dropped or faults ends, and
no later batch of it is chosen. ``mtr_apply`` passes the flag on with the
record header and with the first vector of a DL batch (see when settings
are sampled in the registers section). ``sch_ap_pf_ul`` is high for a batch
of an UL job (MMSE, ADMM or AUTO) and low for a DL batch, and ``mtr_apply``
returns it with the header, which makes the header an UL header or a DL
header (LLR scale per UL job in the registers section). A choice is not made until ``DM_GAP`` - 1 cycles after the previous accept. The
first op of the batch issues in the cycle after the last slot of the items
ahead of it, no earlier than the cycle after ``ap_sch_pf_done`` and no earlier than
``DM_FIRST`` cycles after the accept. Ops then issue one per cycle, each with
``sch_io_rd_valid`` and ``sch_ap_op_valid`` in the same cycle, so batches run
back to back when ``mtr_apply`` reports the prefetch within ``PF_LEAD`` - 2
cycles. A batch shorter than that leaves the array idle for the difference.

``DM_FIRST`` and ``DM_GAP`` keep the demapper's parameters ahead of the first
op (see parameter swap in the detection section). They never bind at the
full size, where the prefetch alone takes 28 cycles. At 8 antennas and 4
layers the record has 4 words, and a batch of 12 vectors then takes 14 array
cycles.

The op record carries the job's tenant, id, modulation and layers, the first
and last op of the batch and the last vector of the job. A prefetch that
ends with ``ap_sch_pf_fault`` drops its batch, gives back its vectors and
aborts the job with PARTITION. Whenever the scheduler abandons a prefetched
record, because its prefetch faulted or its tenant went into soft reset, it
pulses ``sch_ap_pf_drop``. This includes a batch whose first op a soft reset
stops after the batch became current. A drop comes in the cycle of its
record's ``ap_sch_pf_done`` or later, never while the prefetch runs, so it
always abandons the record in the shadow set and, for an ADMM record, the
tile shadow set loaded with it. The next prefetch waits for
``ap_sch_pf_ready`` as usual.

Result latency
~~~~~~~~~~~~~~

The LLRs of an MMSE op reach the tenant's egress partition a fixed number of
cycles after the op. The vector leaves ``mtr_apply`` 9 cycles after its op
(its ring read takes the first two), ``mtr_demap`` shows it on
``dm_io_valid`` 9 cycles later, and the packer commits the beat that it
completes 3 cycles after that. A committed beat can leave on ``llr_m`` 4
cycles after its commit (bank write, read, output queue and output
register), when the port is idle and the tenant holds a credit.

.. list-table::
   :header-rows: 1

   * - from the last op of a batch
     - cycles
   * - its last LLRs on ``dm_io_valid``
     - 18
   * - its last beat committed to egress
     - 21
   * - its last beat on ``llr_m``, port idle
     - 25

The figures hold at both sizes (measured at 8 antennas and 4 layers, and
from the same stage counts at the full size). The latency bound of an UL job
therefore allows 25 cycles from a batch's last op, and beats that are still
queued ahead of the batch's beats leave one per cycle before them, more
under backpressure. A batch of an ADMM record has no fixed latency. Its final
results are written back 12 cycles after its last tile op and then drain one
vector per free demapper cycle that its tenant owns (see drain turns). Each
drained vector passes ``mtr_demap`` in 9 cycles, and its beat follows 3 + 4
cycles later as above.

ADMM batches
~~~~~~~~~~~~

A tenant has two ADMM batch slots in ``mtr_admm``. A slot is in use while
``adm_sch_slot_busy`` shows it busy or while the scheduler holds a
reservation on it. Besides the conditions above, a batch is ready only when:

.. list-table::
   :header-rows: 1

   * - bank kind
     - extra condition
   * - MMSE
     - neither slot of the tenant is in use
   * - ADMM
     - a slot of the tenant is free, ``ap_sch_pf_tready`` is high and the
       tenant does not wait for a first tile op
   * - AUTO
     - neither slot of the tenant is in use, ``ap_sch_pf_tready`` is high and
       the tenant does not wait for a first tile op
   * - ZF
     - none

The MMSE rule keeps a tenant's LLRs in job order. MMSE results reach the
demapper at a fixed latency, ADMM results only when their batch drains, so
an MMSE batch waits until the tenant's earlier ADMM batches have drained. A
batch of an AUTO bank may turn out to be either kind, so it waits in the
same way. An AUTO tenant's ADMM groups therefore do not overlap their
iterations with the tenant's next batch. Other tenants use the array
meanwhile.

A tenant waits for a first tile op from the start of one of its ADMM
batches (``sch_adm_start_valid``, in the cycle of the batch's first
matched-filter op) until that batch has had its first tile op. The
scheduler takes the start cycle from its own start and every later cycle
from ``adm_sch_tile_wait``, which ``mtr_admm`` raises in the cycle after the
start (ADMM detection, slots). Like every readiness term, the wait of cycle
c withholds the offer of cycle c + 1. A choice in the cycle after a start
therefore finds the tenant's batch not offered, and no choice falls in the
start cycle itself, because the full shadow set still holds the starting
batch's record then (see cost and admission). A batch cancelled by a soft
reset before its first tile op still gets a dummy one, which ends the
wait. A batch of an AUTO bank whose record turns out MMSE starts no ADMM
batch and causes no wait.

The wait rule keeps at most one batch of each tenant between its start and
its first tile op. The other tenants can take the second tile shadow set in
that time, so two ADMM tenants whose batches alternate keep the spacing of
the cost section.

When a batch of an ADMM or AUTO bank is chosen, the lowest free slot is
reserved and named on ``sch_ap_pf_aslot``. ``ap_sch_pf_kind`` with
``ap_sch_pf_done`` gives the record kind. For an ADMM record every op of the
batch carries ``PATH_ADMM`` and the slot in ``OPM_ASLOT``, and the first op
comes with ``sch_adm_start_*``: tenant, slot, K, nvec and the batch meta
(tenant, job id, modulation, layers, the job's last-vector flag when the
batch is the job's last, ``PATH_ADMM`` and the slot). Every other op carries
``PATH_MMSE``. The reservation ends in the cycle of the start, because
``mtr_admm`` shows the slot busy from the next cycle. It also ends at
``ap_sch_pf_done`` when the record is not an ADMM record or the prefetch
faulted, when the batch is dropped, and at a soft reset of the tenant.

``adm_sch_tile_next`` high in cycle c gives cycle c + 1 to a tile op, so no
op issues in c + 1 and the rest of the current batch moves out by one
cycle. Egress room is reckoned as for MMSE: the LLR bits of an ADMM batch
are added when it is chosen and taken off as its final vectors leave
``mtr_demap`` on ``dm_io_valid``.

Drain turns
~~~~~~~~~~~

The final vectors of an ADMM batch need demapper cycles that no MMSE op
takes. Every such free cycle belongs to the tenant that owns the array slot
it comes from, and it drains that tenant's oldest draining batch (ADMM
detection, drain). A tenant's own matched-filter, tile and DL ops and its
own idle slots therefore drain its batches, whatever the other tenants
run. A tenant that still has vectors to drain and nothing of its own left
to issue offers a drain turn. The arbiter chooses and charges it like a
batch, and it becomes a hold item that keeps the array free of ops, and so
the demapper free for the tenant, for as many slots as there are vectors.

Slot owner
^^^^^^^^^^

An array slot is the cycle in which ``sch_ap_op_valid`` is, or would be,
high for one issue decision. In that cycle the scheduler tags the slot on
``sch_adm_own_valid`` and ``sch_adm_own_tenant``:

.. list-table::
   :header-rows: 1

   * - the slot holds
     - ``sch_adm_own_valid``
     - ``sch_adm_own_tenant``
   * - an op of ``PATH_MMSE``
     - 0
     - any
   * - a tile op (``adm_sch_tile_next`` high in the cycle before)
     - 0
     - any
   * - an op of ``PATH_ADMM`` or ``PATH_DL``
     - 1
     - the op's tenant
   * - a slot of a hold item of tenant T
     - 1
     - T
   * - nothing, after the first op or hold slot since ``rst_n``
     - 1
     - the tenant of the last op or hold slot issued
   * - nothing, before any op or hold slot since ``rst_n``
     - 0
     - any

Both outputs are registered. A soft reset that stops an op in its own slot
(``sch_ap_op_valid`` low for it) leaves the tag as the op would have had it.
``mtr_admm`` tags tile ops itself with the tenant of the tile op's batch and
delays every tag to the demapper cycle of its slot.

Drain count
^^^^^^^^^^^

``mtr_admm`` reports per tenant T, from registers:

* ``adm_sch_drain_cnt`` (``BATCH_W`` per tenant), written L_T below: the
  final vectors of T's oldest draining slot not yet sent, less the free
  cycles owned by T that are already in flight between their slot tag and
  the demapper. It is zero when T has no draining slot or is in soft reset.
* ``adm_sch_drain_aslot`` (1 per tenant): the ADMM slot of that oldest
  draining slot.

The scheduler keeps the job id of the batch it started last in each ADMM
slot of each tenant (``sch_adm_start_*``), so the draining slot names the
job of the draining batch.

Offer
^^^^^

T's candidate below is the next batch of T's oldest UL job that still has
batches to choose and is not aborted, as the readiness pipeline sees it. T
offers a drain turn of L = L_T in cycle c + 1, registered like a batch
offer, when every rule below holds in cycle c:

1. L_T is above zero.
2. T has no hold item pending, that is chosen and not yet ended or dropped.
3. No item of T (current or committed batch, hold item) is in the issue
   stage in c or in c - 1. The ops of such an item own slots whose tags
   ``adm_sch_drain_cnt`` shows only two cycles later.
4. T offers no batch in c + 1 (neither its UL nor its DL batch is ready).
5. T's candidate is not a batch of an ADMM bank of the draining batch's job
   while T has a free ADMM slot, whatever else holds it. That batch's own
   ops will drain the slot.
6. T's candidate is not held by egress room alone, that is with its vectors
   in, the ADMM slot rule met and only the room test failing.
7. Rules 5 and 6 do not apply when the room test fails even against T's
   whole partition, floor(6 (D + v w) / W_B) + ``EGR_SLACK`` >
   ``EGR_SIZE``, with ``EGR_SIZE`` taken from ``csr_host_egr_size``
   registered once. Such a candidate cannot become ready before the drain.
   A turn offered under this rule is an egress turn.

A tenant without a candidate meets rules 5 and 6. Rules 4 to 7 are judged
from the readiness pipeline, so after an abort or a prefetch fault of T,
while that pipeline restarts (three cycles), T offers no drain. The offer
is withheld in the same cycles as a batch offer (T chosen, ``sym_stb``, a
reserved AUTO charge of T, an abort of one of T's jobs, soft reset).

Drains therefore arise with both ADMM slots of T held, with an MMSE or AUTO
batch next, for a next job whose first vectors are late, at the end of a
job, and for an egress partition below the size that T's batches need.
Only the oldest draining slot is offered at a time, so a job whose last two
batches both drain takes two turns, one after the other.

Choice and charge
^^^^^^^^^^^^^^^^^

A drain offer has the cost L and no tile term, and its class is reserved
when T's deficit is at least L. It takes part in the requests, the
eligibility, the round ends and the turn of the arbitration below exactly
like a batch offer, and it is chosen only in a cycle in which the issue
stage can take an item. No offer is ever masked while a hold is pending. At
its choice the turn credit is charged L, and the deficit L when the class
is reserved. A ``sym_stb`` in the choice cycle drops the deficit charge as
for a batch.

Hold items
^^^^^^^^^^

A chosen drain becomes a hold item of length L. It takes the committed
position exactly like a batch, and a choice made while the current item
ends, or with no current item, makes it the current item at once. It needs
no prefetch. In the first cycle in which the current item (with k slots
left) has not ended, no hold is behind it yet and k + L <= ``PF_LEAD`` + 1,
the hold moves behind the current item and the committed position is free
again. A later hold stays committed, and no item is chosen, until the hold
behind the current item has become current itself. The next item is
then chosen under the rule above, in the cycle in which the two together
have at most ``PF_LEAD`` slots left, so a batch chosen behind a hold is
prefetched while the hold waits or runs and the array does not idle after
a short hold. A longer hold becomes the current item when the current item
ends, and the next item is chosen once it has ``PF_LEAD`` slots left. The
items ahead of any choice are therefore the current item, with the hold
behind it at most ``PF_LEAD`` + 1 slots in all, and the committed item.

A hold item takes one array slot in every cycle in which it is the current
item and ``adm_sch_tile_next`` is low, and issues no op in it
(``sch_ap_op_valid`` and ``sch_io_rd_valid`` stay low and the slot is
tagged with T). It ends in the cycle in which it takes its L-th slot, and
the next item takes the following slot. T's pending drain ends with it.

The committed batch is promoted when the items ahead of it end, under the
same conditions as before (prefetch done, ``DM_FIRST``), and the promote
reads the registered state of the items, as it does behind a batch.

Soft reset
^^^^^^^^^^

The issue stage sees the soft reset of T one cycle late, like the arbiter.
In the cycle after ``csr_ten_rst`` of T, and while ``csr_ten_in_rst`` of T
was high in the cycle before, T's hold item, current, behind the current
item or committed, is dropped and T's pending drain is cleared. A current hold item of T therefore still takes
the slot issued in the cycle of ``csr_ten_rst`` and no later one, and a
drain of T chosen in that cycle is dropped before it takes a slot. The
charge of a dropped turn stands. T offers no drain while it is in soft
reset, and its next ADMM job drains like any other.

Drain bound
^^^^^^^^^^^

Let T offer a drain turn of length L in the class being chosen from cycle
c0 in every cycle to its choice in c1, with k0, D, A0 and N taken as for
the wait bound of the arbitration section. The hold item's last slot is
then issued by cycle

   c0 + W + L

where W is the right side of the wait bound, 2 ``BATCH_HOLD`` + A0 + sum
over u != T of ((D + 1) Q_u + E (C_MAX - 1)) + N. The array cycles from c0
to that slot are held by the current and committed item of c0, the tile
ops of A0, the items chosen in the wait (their tile ops in their charges),
the strobes and the hold itself. The hold is chosen with the committed
position free and at most ``PF_LEAD`` slots ahead of it, so it is never
behind more than the current item and one short hold. The last vector that the hold drains is on ``dm_io_valid``
19 cycles after its last slot is issued (one cycle to the slot, 9 to its
demapper cycle and 9 through ``mtr_demap``).

A job's last batch is ready to drain ``TILE_RT`` + 2 cycles after its last
tile op at the latest, its count shows two cycles later, and its turns
follow one after the other. From the job's last tile op its last vector is
on ``dm_io_valid`` within ``TILE_RT`` + 2 plus two drain bounds, each with
the two cycles of the count and the offer register, W, its L and the 19
cycles above.

Arbitration
~~~~~~~~~~~

Two counters per tenant drive the choice of the next batch. The interval
deficit decides the class of a batch and gives each tenant its reserved
cycles in every symbol interval. The turn credit decides which tenant is
chosen within the class, in turns counted in array cycles, so that a
tenant's wait depends only on the quanta of the others and on constants of
the build, never on what the other tenants run.

Interval deficit and classes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each tenant has a deficit counter. It is loaded with ``csr_host_rsv`` (R_T)
at every ``sym_stb``, so nothing carries over from one interval to the next.
The batch cost c is the admission cost of the batch (see cost and
admission), max(v, SPAN) + t. A batch of an AUTO bank is charged as MMSE,
max(v, SPAN), when it is chosen, and its tile term t(v) when its record
turns out ADMM.

The class of a batch is fixed in the cycle it is chosen:

* reserved, when the tenant's deficit is at least max(v, SPAN) + t(v)
  (for every kind, so an AUTO batch is reserved only if its tile term is
  covered too). The deficit is reduced by c in that cycle.
* slack, otherwise. The deficit is left as it is.

A tenant whose next batch is ready and reserved requests in the reserved
class. When any tenant requests in the reserved class, the reserved class
is the one being chosen and only those tenants take part. Otherwise every
tenant with a ready batch requests in the slack class, so the array never
idles while a batch is ready. A chosen batch always runs to its last op, in
whichever class it was chosen.

When the prefetch of a reserved AUTO batch reports an ADMM record
(``ap_sch_pf_kind``), its tile term t(v) is taken from the deficit
then. The class test made sure that the deficit covers them, and
the batch keeps its class. A ``sym_stb`` loads R_T and drops a deficit
charge that falls in its cycle, of a choice or of an AUTO batch, because
the batch belongs to the interval that ended.

Turn credit
^^^^^^^^^^^

Each tenant has a signed turn credit and a quantum of array cycles

   Q_T = max(1, R_T >> ``QSHIFT``)

formed in ``mtr_sched`` from ``csr_host_rsv`` (178 for R_T = 5,700, 1 for
R_T below 64). The credit is charged for every array cycle that a batch of
the tenant holds, exactly once:

.. list-table::
   :header-rows: 1

   * - event
     - credit
   * - a batch of the tenant is chosen, in either class
     - less max(v, SPAN), and less t(v) for a batch of an ADMM bank
   * - a drain turn of the tenant is chosen, in either class
     - less L
   * - the prefetch of a batch of an AUTO bank reports an ADMM record
     - less t(v), in either class and whatever the credit, so
       after the turn has passed on it is debt for the tenant's next turn
   * - a round end (below)
     - min(Q_T, credit + (Q_T << s)), before the charge of the choice made
       in the same cycle
   * - ``csr_host_rsv`` changes
     - Q_T of the new value
   * - ``rst_n``
     - zero, with Q_T = 1 until ``csr_host_rsv`` gives another quantum

A choice in the cycle of ``sym_stb`` is charged to the credit as always,
and so is a late AUTO charge in that cycle. The strobe drops only the
deficit charge. A soft reset, an abort and a dropped batch leave the
credit as it is, so the charge of a batch dropped between its choice and
its first op stands. ``csr_host_rsv`` of a tenant changes only while the
host page does not count it (see the host page), that is while it has no
admitted job, so a new quantum never meets a turn in progress.

A change is written into the credit register in the cycle after its
event, so it shows from the second cycle after it. The event is the
choice, or the cycle of ``ap_sch_pf_done`` for the late AUTO charge. Both
land before the next choice. Choices are at least two cycles apart (see
batches and issue), which a hold item needs because it has no prefetch,
and after a batch the next choice also waits for the batch's first op,
which follows its prefetch report.

Choice
^^^^^^

The arbiter chooses in every cycle in which the issue stage can take a
batch (see batches and issue) and some tenant offers one. Within the class
being chosen a tenant is eligible when it requests in that class and its
credit is positive. The tenant that holds the turn, the tenant chosen
last, keeps the choice while it is eligible. Otherwise the choice goes to
the first eligible tenant after it in round-robin order (tenant index,
wrapping), which then holds the turn. Both classes share the holder. After
``rst_n`` tenant TEN - 1 holds the turn, so tenant 0 comes first.

When tenants request in the class being chosen but none is eligible, a
round ends in that same cycle, decided from the registered credits:

* s is the smallest value from 0 to ``RAISE_MAX`` for which
  credit + (Q << s) > 0 for some requester;
* every tenant's credit, requesting or not, becomes
  min(Q, credit + (Q << s));
* the requesters whose raised credit is positive are eligible, and the
  choice is made among them by the turn rule above.

The shift is common to all tenants, so a round end keeps the proportions
of the quanta, and the cap keeps a tenant without work from saving credit.
A credit is never below -(C_MAX - 1) and every quantum is at least one, so
s = 8 makes every requester positive at both sizes (C_MAX - 1 is 143 and
239). A round end therefore never costs an array cycle and never leaves a
choice cycle without a choice, and a lone tenant is never held back.

Offers are registered. A tenant offers its next batch or a drain turn,
with its class, its charge and its tile term, in cycle c - 1, and the arbiter chooses among
the offers in cycle c, with the credits registered in cycle c. No offer is
made in a cycle in which the tenant is chosen, ``sym_stb`` is high, the
tile term of a reserved AUTO batch of the tenant is taken from its deficit,
one of its jobs is aborted or the tenant is in soft reset, so an offer
that is chosen is always the tenant's current candidate and its class is
that of the current deficit. The credit is not part of the offer, and a
round end or a late charge withholds no offer. No path runs from one
tenant's job table through the arbiter to another tenant's deficit or
credit. The price is one cycle: a batch that becomes ready in cycle c is
offered from c + 1, and a choice cycle that follows a ``sym_stb`` finds no
offer and moves to the next cycle.

Bounds
^^^^^^

Credit range. Every credit stays within [-(C_MAX - 1), Q_T]. A raise is
capped at Q_T and a charge only lowers the credit. A tenant is chosen only
with a positive credit, and one batch is charged at most ``BATCH_HOLD`` +
``TILE_MAX`` = C_MAX in all. Its late AUTO charge falls before the next
choice of any tenant, because that choice waits for the batch's first op,
so the two charges of one batch always start from the positive credit of
its choice. The quantum is at most 2,047 (R_T has 16 bits), and the credit
fits ``CREDIT_W`` = 12 bits signed at both sizes.

Charge between round ends. From any cycle to the next round end, and
between two round ends, a tenant u is charged at most its credit at the
start plus C_MAX - 1, so at most Q_u + C_MAX - 1. Over any window u is
charged its credit at the start, less its credit at the end, plus its
raises. A raise with s = 0 is at most Q_u, and any raise is at most
Q_u + C_MAX - 1.

No idle choice. In every cycle in which the issue stage can take an item
and at least one tenant offers a batch or a drain turn, one is chosen: some requester of the
class being chosen is eligible, or a round end makes one eligible in that
cycle. The array therefore idles while a batch is ready only for the
prefetch of a batch chosen on an idle array, the spacing that SPAN covers,
the cycle of the registered offer and the cycle after a ``sym_stb``.

Wait bound. Tenant T waits from cycle c0 when it offers in the class
being chosen in c0 and in every cycle after, up to the cycle c1 of its
choice. A cycle in which T's offer is withheld for a ``sym_stb`` or for a
reserved AUTO charge of T counts as offered. A wait that ends otherwise
(T's batch no longer ready, its class no longer chosen, an abort, a soft
reset) is not checked. Three figures are taken at c0:

* k0, T's credit after every event before c0, less t(v) when a batch of
  an AUTO bank of T is chosen and its prefetch has not reported yet;
* D, the number of round ends T needs: 0 when k0 > 0, otherwise the
  smallest D with k0 + D Q_T > 0;
* A0, the tile ops not yet issued of every batch that holds an ADMM slot
  in c0 (busy or reserved, of any tenant, T included), counting K v /
  ``TILES`` for a batch that has not started and a batch of an AUTO bank
  as ADMM.

Then

   c1 - c0 <= 2 ``BATCH_HOLD`` + A0 + sum over u != T of ((D + 1) Q_u + E (C_MAX - 1)) + N

with E = 1 when k0 > -Q_T (D at most one) and E = D + 1 otherwise, and N
the number of ``sym_stb`` in cycles c0 to c1 - 1. A tenant that is not
chosen in the wait may be left out of the sum.

We derive it in three steps.

1. Time. T offers in every cycle of the wait, so a batch is chosen as
   soon as the issue stage can take one. The cycles from c0 to c1 are then
   held by the current and the committed item of c0 (at most
   ``BATCH_HOLD`` each, which also covers the prefetch after an idle
   array, with a short hold behind the current item counted with it), by the tile ops counted in A0, and by the batches chosen in the
   wait with their tile ops. A batch chosen in the wait holds the array
   for at most its charge, and T is chosen at the latest when the last of
   them has ``PF_LEAD`` ops left. A strobe adds at most one cycle in
   which nobody offers.
2. Round ends. A round end needs every requester ineligible, T included,
   so round ends in the wait come only while T's credit is not positive.
   Each raises T's credit by Q_T << s or to Q_T, and T is not charged in
   the wait (a late AUTO charge of T is in k0), so at most D round ends
   fall in the wait. When k0 > -Q_T, T itself passes at s = 0, so that
   round end has s = 0.
3. Charges. Every batch chosen in the wait is charged to its tenant u,
   which is chosen only while eligible. By the charge rule above u is
   charged at most Q_u + C_MAX - 1 plus its raises, that is
   Q_u + C_MAX - 1 + D Q_u when E = 1 and (D + 1)(Q_u + C_MAX - 1)
   otherwise. A late AUTO charge of a batch chosen before c0 is among
   them. After T's last round end, T stays eligible, and the holder and
   the tenants between it and T are chosen only while their credits last.

T's first op then issues within ``BATCH_HOLD`` cycles of c1 plus the tile
ops issued meanwhile, as after any choice.

The largest waits of a tenant whose credit at c0 is above -Q_T, with A0 at
its largest (two batches of ``TILE_MAX`` tile ops for every tenant,
2 TEN ``TILE_MAX``) and no strobe, are below. The reservations sum to 11,400.
Other quanta of 356 in all is the largest sum, for a tenant with R_T below
64 beside the others.

.. list-table::
   :header-rows: 1

   * - tenants
     - quanta
     - full size
     - 8 antennas, 4 layers
   * - two
     - 178 and 178
     - 96 + 384 + 356 + 143 = 979
     - 96 + 768 + 356 + 239 = 1,459
   * - two
     - 1 and 356
     - 96 + 384 + 712 + 143 = 1,335
     - 96 + 768 + 712 + 239 = 1,815
   * - four
     - 89 each
     - 96 + 768 + 534 + 429 = 1,827
     - 96 + 1,536 + 534 + 717 = 2,883
   * - four
     - 1 beside others of 356
     - 96 + 768 + 712 + 429 = 2,005
     - 96 + 1,536 + 712 + 717 = 3,061

A tenant can only reach a credit of -Q_T or below through its own charges,
when its quantum is smaller than the charge of one of its batches. It then
waits through up to D = ceil(C_MAX / Q_T) round ends, which is its own
share of the array and no other tenant's doing.

Reserved share
~~~~~~~~~~~~~~

The reservation is a number of array cycles per symbol interval. The turn
credits only order the tenants within a class, so the reserved share rests
on the deficit alone. Let an interval have S cycles, with S at least the
sum of R_t over the tenants (the host page keeps the sum over counted
tenants at or below ``csr_host_sym_cycles``, which is the strobe spacing).
A tenant T that has a ready batch in every cycle of the interval is charged
at least

   R_T - max(C_T - 1, X)

in it, where C_T is the largest class cost, max(v, SPAN) + t(v), of a
batch that T offered in the interval and X is the array
time of the interval not charged to a deficit in it:

* the cycles from the strobe to the first op of the first batch chosen
  after the strobe (the rest of the current batch, the batch committed
  before the strobe, a batch chosen in the strobe cycle, whose deficit
  charge the strobe drops, and their spacing);
* the tile ops in the interval, after that first op, of every batch whose
  tile term is not charged in the interval (batches chosen at or before
  the strobe, and slack batches);
* the tile ops of a reserved AUTO batch whose ADMM report falls in the
  strobe cycle, where the strobe drops its deficit charge, or after it,
  where the new deficit may not cover the charge and stops at zero;
* the cost of every slack choice in the interval.

The first part is at most 2 ``BATCH_HOLD`` plus the tile ops among those
cycles. When no slack choice is made in the interval, every batch of the
second part was chosen before the strobe and holds an ADMM slot, so there
are at most two per tenant with at most ``TILE_MAX`` tile ops each. A batch
of an AUTO bank is chosen only when both slots of its tenant are free, so
the third part holds at most one late AUTO charge per tenant, which we
count apart from the second. X is then at most 2 ``BATCH_HOLD`` +
3 ``TILE_MAX`` TEN, 1,248 cycles at the full size and 2,400 at 8 antennas
and 4 layers, and at most 96 without ADMM or AUTO load. The cycles in which
T's offer is withheld after its own choice, at the strobe, after an abort
and after an AUTO charge are not counted as cycles without a ready batch.

The bound follows from the batch cost. A batch's tile term is at least its
tile ops, so every charge covers the array cycles of its batch. T is ready
in every cycle, and a
tenant that requests in the reserved class is either eligible or brings on
a round end in the same cycle, so a choice is made as soon as the issue
stage can take one and the array is idle only within the spacing that SPAN
covers. S is then at most X plus the deficit charges of the interval. If
T's deficit was below the cost of its offer in some cycle, it is below C_T
at the end, because the deficit only decreases. Otherwise T requested in
the reserved class in every cycle, no slack choice was made, every other
tenant t was charged at most R_t, and T was charged at least S - X - (the
sum of R_t over the other tenants), which is at least R_T - X.

Downlink jobs
~~~~~~~~~~~~~

Each tenant keeps its DL jobs in a table of two, beside the two UL jobs,
with the same receive, ring, abort and completion rules on the DL ports:

.. list-table::
   :header-rows: 1

   * - UL
     - DL
   * - ``sch_io_rx_*``, ``sch_io_rx_next_*``
     - ``sch_io_lrx_*``, ``sch_io_lrx_next_*``
   * - ``io_sch_rx_done``, ``io_sch_rx_status``, ``io_sch_avail``
     - ``io_sch_lrx_done``, ``io_sch_lrx_status``, ``io_sch_lavail``
   * - ``sch_io_rd_*``, ``sch_io_skip_*``
     - ``sch_io_lrd_*``, ``sch_io_lskip_*``
   * - ``sch_io_open``, ``sch_io_term_*``, ``io_sch_closed_*``
     - ``sch_io_dopen*``, ``sch_io_dterm_*``, ``io_sch_dclosed_*``
   * - deadline as in the table above
     - L(t), until the job's last op is issued

A DL op carries ``PATH_DL`` and pops the layer ring (``sch_io_lrd_valid``)
instead of the antenna ring. A DL batch has no egress condition. It is ready
when its vectors are in the layer ring and the DL FIFO has room for it:
``io_sch_dlq_room`` must be at least the DL vectors already chosen and not
yet written to the FIFO plus v. A chosen DL vector counts until 13 cycles
after its op issues (10 cycles to the FIFO write and margin for the room
update), and vectors that will never issue (soft reset, dropped batch) are
taken off at once. ``dl_ant_m`` backpressure therefore holds only DL
batches back, for every tenant, and never a started batch.

The DL FIFO holds ``DLQ_DEPTH`` = 128 vectors, two full DL batches plus
the 13 vectors of the op-to-write latency with room to spare (109). While
``dl_ant_m`` takes a vector per cycle, the FIFO holds little more than the
batch being written, so a DL tenant's next batch passes the room test when
it is chosen, ``PF_LEAD`` ops before the current one ends, and the tenant
keeps its turn like an UL tenant. With 64 vectors the next batch passed
only a few ops before the current batch ended, after the choice point,
and a DL tenant got one batch per turn of its neighbour.

When a tenant has both an UL and a DL batch ready, its candidate alternates
between the two at every choice of the tenant. Both are charged to the
same deficit and the same turn credit, and a DL batch costs max(v, SPAN).
A tenant whose next batch waits on its own earlier batch (both ADMM slots
busy, an ADMM drain before an MMSE or AUTO batch) is not ready meanwhile.
While it waits for a free slot its turn can pass on with credit left, and
its credit stays positive, so once the batch is ready it is chosen before
the next round end, within the wait bound. While it waits for a drain it
offers the drain turn, which is chosen within the wait bound like a batch
(see drain turns). Such a tenant gets at least one batch per
round while its quantum covers the charge of one of its batches, and the
architecture states the ring it needs.

Ingress accounting
~~~~~~~~~~~~~~~~~~

We assume that ``io_sch_avail`` reflects every pop and skip issued up to the
previous cycle and, by the cycle of ``io_sch_rx_done``, every vector of the
job that ended. The vectors of a tenant's UL jobs lie in its ring in queue
order. ``io_sch_rx_done`` with OK gives the job nvec vectors. With LENGTH or
OVERFLOW the job holds the vectors written so far and is aborted with that
status. An aborted job chooses no new batch. Its remaining vectors are
dropped with ``sch_io_skip_*`` once the tenant has no chosen batch still
popping. The skip request is registered and its count is taken from
``io_sch_avail`` two cycles before the skip, so the skip outputs come from
registers, and no skip of a tenant follows its pop or skip within two
cycles. The vectors of a job whose receive was cut short are counted in the
cycle after ``sch_io_rx_act`` falls. A job bound while another job receives
starts at the ring position where that receive ends. Batches chosen before
the abort issue, and ``mtr_io`` drops their results.

Aborts
~~~~~~

.. list-table::
   :header-rows: 1

   * - cause
     - action
   * - deadline, UL
     - ``sch_io_term`` with DEADLINE; if the job is receiving,
       ``sch_io_rx_act`` (or ``sch_io_rx_next_act``) falls at once, so
       ``mtr_io`` discards the rest of its symbol, and the vectors already
       written are skipped
   * - ingress error (``io_sch_rx_done`` with LENGTH or OVERFLOW)
     - ``sch_io_term`` with that status
   * - prefetch fault
     - ``sch_io_term`` with PARTITION
   * - deadline, EST
     - ``sch_gr_est_act`` falls, ``sch_cm_cancel``, entry DEADLINE
   * - EST ended with ``flt_sch_est_fault``
     - ``sch_cm_cancel``, entry PARTITION
   * - soft reset
     - every queued and active job of the tenant that has not ended ends
       with RESET

A term is sent only for the tenant's oldest open packet, so the term of a
newer job waits until the older packet is reported closed. An UL job ends
when ``io_sch_closed`` reports it, and the entry takes the
reported status. Its bank reference is released then (``sch_cm_rel``). Only
the first abort of a job counts. An EST job ends OK on ``flt_sch_est_done``
with its id, the bank is marked ready (``sch_cm_ready``) and the entry info
holds ``flt_sch_est_nfloor``.

On ``csr_ten_rst`` in cycle r the tenant's descriptor queue is emptied, its
EST job is cancelled, its UL jobs release their banks, ops of the tenant
stop issuing at once and a batch chosen but not started is dropped. A job
whose packet is complete has already ended with the status of its packet,
and the soft reset ends every other reserved entry of the tenant's
completion queue with RESET, in place, so the entries keep their order:

* an UL job whose close ``io_sch_closed`` reports in cycle r - 1 takes the
  reported status, because its post lands in cycle r;
* every other open entry that is not a DL job takes RESET in cycle r;
* a DL entry waits, because ``mtr_io`` still reports the close of a packet
  whose TLAST entry reached the DL FIFO by cycle r. Such a report arrives
  by cycle r + 4, and the entry takes the reported status one cycle after
  it. Every DL entry still open in cycle r + 8 takes RESET in that cycle.

``mtr_io`` closes the tenant's open packets itself, so no ``sch_io_term`` is
sent. While ``csr_ten_in_rst`` is high, ``io_sch_dclosed`` reports of the
tenant are posted as above, other reports of the tenant from ``mtr_io`` and
``mtr_filt`` are ignored, and nothing of the tenant activates.

The skip and term requests and the arbiter see the soft reset one cycle
late, to keep ``csr_ten_rst`` and ``csr_ten_in_rst`` off the shared
arbiters. In the cycle of ``csr_ten_rst`` the tenant can therefore still
be chosen, and a skip or term of it can still be sent. The choice is
dropped like any batch chosen but not started. ``mtr_io`` ignores the skip
and the term, because it empties the tenant's rings and ignores its terms
in reset, and the scheduler does not count the skip in its ring position.

Completion queue
~~~~~~~~~~~~~~~~

An entry is written when its job ends and becomes visible once every older
entry of the tenant is visible, at most one entry per tenant per cycle.
``sch_csr_cq_count`` counts visible entries, ``sch_csr_cq_head`` shows the
oldest one with bit 31 set, or zero, and ``csr_sch_cq_pop`` removes it.

.. list-table:: Completion entry
   :header-rows: 1

   * - bits
     - field
   * - [7:0]
     - tag of the descriptor
   * - [11:8]
     - status (``ST_`` code)
   * - [13:12]
     - type
   * - [23:16]
     - EST: groups that hit the pivot floor, zero otherwise
   * - [31]
     - valid

When an entry becomes visible the scheduler pulses ``sch_csr_cnt_done``
(status OK) or ``sch_csr_cnt_abort`` (any other status) for the tenant. An
entry with a status other than OK also logs an ``EL_JOB`` event with the
status as code, the tag, and the job id and type in info bits [3:0] and
[5:4]. A refused push logs ``EL_PUSH`` with the ``VE_`` code, the tag, and
the type in info bits [1:0]. ``sch_csr_cnt_admit`` pulses for every admitted
descriptor. The event port carries one event per cycle. ``EL_PUSH`` goes
first, then ``EL_JOB`` round robin over the tenants, and an entry waits for
its event before it becomes visible.

Status word
~~~~~~~~~~~

.. list-table:: ``sch_csr_status``, per tenant
   :header-rows: 1

   * - bits
     - field
   * - [4:0]
     - descriptors in the queue
   * - [9:5]
     - admitted jobs not yet popped
   * - [10]
     - EST job active
   * - [11]
     - UL job receiving
   * - [13:12]
     - active UL jobs
   * - [14]
     - soft reset in progress (``csr_ten_rst`` or ``csr_ten_in_rst`` in the
       cycle before)
   * - [31:16]
     - deficit counter

Invariants
~~~~~~~~~~

The bound checker of ``mtr_sched`` asserts the following in every unit and
top-level test.

* Completion. Every admitted job gets exactly one completion entry. A post
  to an entry that is not reserved and open, or two posts to one entry in
  one cycle, is an error. Entries become visible in admission order, one at
  a time per tenant. While strobes run, an entry is done no later than 64
  ``sym_stb`` after it was reserved (the admission window is 42 strobes and
  an UL deadline at most ``DEADLINE_SPAN`` more).
* Close reports. Every ``io_sch_closed`` and ``io_sch_dclosed`` report
  posts its job's entry with the reported status in the next cycle, and
  every post comes from such a report. No ``io_sch_closed`` report names a
  tenant in soft reset. A soft reset ends every open entry of the tenant
  that is not a DL job in its first cycle, and every open entry by cycle
  r + 8.
* Charge. The deficit changes only at a ``sym_stb`` (to R_T), by the cost
  of a reserved choice, or by the tile term of a reserved AUTO batch whose
  record is ADMM, and a charge that falls in the cycle of a ``sym_stb`` is
  dropped. A choice is reserved exactly when the deficit covers
  max(v, SPAN) + t(v) (L for a drain turn), and a slack choice
  happens only in a cycle in which no tenant requests in the reserved
  class. Every drain turn is charged L to the credit, and L to the deficit
  when it is reserved.
* Credit. A credit changes only by the charges, raises and restarts of
  the turn credit table, and stays within [-(C_MAX - 1), Q_T].
* Choice. In every cycle in which the issue stage can take an item and a
  tenant offers a batch or a drain turn, one is chosen. The chosen tenant requests in the class
  being chosen and has a positive credit after the raise of that cycle. It
  is the holder of the turn when the holder is eligible, and otherwise the
  first eligible tenant after it. A round end happens exactly when tenants
  request in the class and none of them has a positive credit, with the
  smallest shift that makes one positive.
* Reserved share. At every ``sym_stb``, for every tenant that had a ready
  batch in every counted cycle of the interval: the interval's cycles are
  at most X plus the charges of all tenants in it, and, when the interval
  is at least the sum of R_t, the tenant's deficit is below C_T or at most
  X (see reserved share).
* Wait bound. Every checked wait of a tenant, from the first cycle of its
  offer in the class being chosen to its choice, stays within the bound
  of the arbitration section, taken with k0, D and A0 of its first cycle.
* Hold items. Hold items take slots in the order of their choices, a
  tenant has at most one, and the array slots that the issue stage holds
  (the current item, the hold behind it and the committed item) are covered
  by the charges of their choices. No hold of a tenant takes a slot after the cycle of its
  ``csr_ten_rst``.
* Choices. A choice is made only with no committed item, and two choices
  are at least two cycles apart.
* Drain counted. The drain cycles charged to a job, egress turns aside,
  never exceed its drain term E.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - ``io_sch_closed`` and the deadline of the same job in one cycle
     - the close wins, no term is sent
   * - ``io_sch_closed`` of a job in the cycle before ``csr_ten_rst`` of its
       tenant
     - the job ends with the reported status
   * - ``io_sch_dclosed`` of a tenant in soft reset
     - the DL job ends with the reported status
   * - ``flt_sch_est_done`` and the EST deadline in one cycle
     - the job ends OK
   * - push and ``csr_ten_rst`` of its tenant during the push
     - refused with ``VE_DISABLED``
   * - completion posted and the pop of the same tenant in one cycle
     - the pop removes the old head, the new entry becomes visible later
   * - ``sym_stb`` and a push in flight
     - the window and the interval are those of the ``csr_sch_push_valid``
       cycle, the second access cycle of the ``DESC2`` write. A strobe
       counts for the push when it comes no later than the first access
       cycle, and a strobe from the second access cycle on does not. The
       push is checked against the whole charge of that interval, also
       when the strobe ends the interval before the push completes
