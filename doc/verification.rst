Verification
============

Every expected value in the testbenches comes from one transaction-level
reference model in ``dv/model``, written from the interface specification
without reading the RTL. The model is plain C++17 with no library beyond
the standard one. It runs at any ``ANT``, ``LAY`` and ``TEN`` given at run
time (``full_sizes()`` and ``layout_sizes()`` give the two shipped builds).
Where the model and the RTL disagree, the specification decides which one
is fixed.

Reference model
---------------

The model has one function per stage, bit-exact at the boundaries that the
specification defines, so a unit testbench can feed a stage the same
inputs as the RTL and compare its outputs word by word. Each numeric stage
also has a double-precision counterpart.

.. list-table::
   :header-rows: 1

   * - stage
     - functions
     - boundary checked
   * - gram
     - ``gram``, ``normalize``, ``mask_h``, ``rank_users``
     - exact Gram, block exponent E, N(G), N(rho), N(floor), norms, ranking
   * - ldl
     - ``ldl``, ``ldl_linv_beat``, ``recip``, ``rsqrt``
     - every field of the ldl-to-filter beat, table entries, leaf outputs
   * - filt
     - ``filt_inverse``, ``filt_product``, ``filt``, ``record_pack``
     - U and its exponent, F, the 25 record words
   * - apply
     - ``apply``, ``record_coefs``, ``header_unpack``
     - x in Q3.12 per op
   * - demap
     - ``demap_params``, ``demap_op``, ``llr_vector_bits``
     - per-layer gain mantissa and exponent, ``dm_io_llr``
   * - egress
     - ``pack_llrs``, ``ul_soft_reset``, ``dl_soft_reset``
     - ``llr_m`` beats with TLAST, TUSER and TDEST, what a soft reset
       leaves of a tenant's packets and their entries
   * - scheduler
     - ``validate_push``, ``job_cost``, ``batch_cost``, ``span_cycles``,
       ``job_batch_list``, ``bank_words``, ``record_addr``,
       ``completion_entry``, ``error_entry``
     - push codes in rule order, charges per executed interval and slot,
       batch costs, batch split, entry words
   * - scheduler timing
     - ``turn_cycles``, ``reserved_wait_bound``, ``first_op_bound``,
       ``ul_latency_bound``, ``uncharged_bound``, ``reserved_share_floor``
     - latest cycle of every batch's last LLR on ``llr_m``, least charge of
       a tenant that is ready through an interval
   * - ingress backlog and turns
     - ``quantum``, ``turn_wait_bound``, ``ring_entries``, ``ring_bound``
     - turn quanta from the declared rates, the wait bound with quanta,
       the ring entries the host page requires and a tenant's ring
       occupancy bound
   * - cmem banks
     - ``BankTable``, ``bind_status``
     - claim, ready, cancel, bind and release of one tenant's two banks,
       bank bases, NOT_READY and MALFORMED at activation
   * - double path
     - ``mmse_double``, ``rzf_double``, ``apply_double``, ``demap_double``
     - W, P, x, gain, SINR, max-log LLRs

The top-level harness uses the two job-level entry points. ``est_job``
turns an EST descriptor, the tenant configuration and the H groups into
the bank image that ``mtr_filt`` must write. ``ul_job`` turns an UL
descriptor, the bound bank and the antenna vectors into the expected LLR
packet and completion entry.

Each entry point takes the configuration as it was committed at the instant
the registers section gives for the setting. ``est_job`` takes the one
committed at the start of the EST job and uses it for every group.
``ul_job`` and ``dl_job`` take the job's configuration and, where a test
commits in the middle of a job, one configuration per batch in issue order
(the LLR scale at the batch's header, the DL gains at its first vector).
``est_job_groups`` builds each group with its own configuration. It stands
for a build that read a setting after the job start, and the tests use it to
show that such a build would give other outputs. A stage whose bit-level rules are not yet
specified stops the program with a message instead of returning a value.
Every kind (MMSE, ADMM with its side slots, AUTO and ZF) and the downlink
output are modelled now.

Unit tests of the model
-----------------------

``make test-model`` builds the model as a library and runs its self-test.
The expected values are known answers that do not come from the model:

* the reciprocal against 1/x over every 7th 24-bit mantissa (relative
  error below 2^-17) and the inverse square root against double;
* the Gram of hand-made H (one non-zero entry, masked groups, layers past
  L) against a long-double sum, the exponent and N() rounding;
* the LDL of the identity, the LDL of 50 regularized Rayleigh Grams
  rebuilt as L^-H D^-1 L^-1 and multiplied by A, and two identical users
  that hit the pivot floor;
* records against a double MMSE filter of the same integer H, including
  mu and v, and the floored case against (G + diag(rho + delta))^-1;
* the apply array on hand-placed coefficients, one of them straddling two
  cmem words, with rounding, saturation and shift 63;
* every QAM label against the TS 38.211 formulas typed in per
  modulation, and the demapper against the piecewise max-log LLR in real
  arithmetic (at most one LSB apart over 4,000 random headers);
* LLR packing of hand-made vectors, an LLR straddling a beat, the OK and
  terminated packet lengths and the 128-bit layout beat;
* descriptor packing, the cost figures of the scheduling section (SPAN of
  39, a 273-PRB MMSE job at 3,303, ADMM at K = 3 at 5,883, AUTO with a
  budget of 30 at 5,823, one PRB at 39, and 14 for a 12-vector batch at the
  layout size), single batch costs with tile ops, batch portions, bank
  sizes and each push code in rule order;
* the reserved-share floor R_T - max(C_T - 1, X) with X of 96 and 864,
  the quanta and ring entries of the microarchitecture's ingress table
  (quanta 2, 1, 1 and 1 for 100 + 40 + 40 + 20 MHz, a window of 336
  cycles and 228, 149, 149 and 123 entries, 468, 245, 245 and 171 with
  bursts, 153 for four 50 MHz tenants, 171 for two 100 MHz tenants), and
  the latency bound of a 1-PRB job with one and two tenants on ``llr_m``;
* bank claims and binds through every case of the claim rule, tags 128
  apart, and the activation checks;
* the host page with a disabled tenant whose egress is busy: ``TEN_STATUS``
  words, only its ``EGR_BASE``, ``EGR_SIZE`` and ``RATE`` locked, its RSV
  out of the sum (a third tenant at RSV 5,700 fits beside one at 5,700 at a
  ``SYM_CYCLES`` of 11,400), its coefficient memory and rings free to
  another tenant and its egress range refused to one.

The self-test also runs the model's cycle simulation of the array, the
ADMM slots and the demapper, which keeps two tile shadow sets in load order
and offers a batch of an ADMM or AUTO bank only while no started ADMM batch
of its tenant waits for its first tile op. Every run checks that no record
loads without a free set, that first tile ops take the sets in load order,
and that at most one batch per tenant and two in all wait for a first tile
op. Two ADMM tenants at K = 2 with 48-vector batches must alternate, with
first ops spaced by at most the batch charge (72 at full size, 96 at 8 x 4).
One tenant alone must be spaced by more, and the same check must fail with
one set.

``make model-lone`` runs the same simulation for one ADMM or AUTO job
alone, over every kind, bundle, K and group count that a bank holds, and
at the rated symbol beside an MMSE carrier. It prints the symbol lengths
of the scheduling section and the jobs that end after their interval. It
checks only that every job ends, so it is not part of ``make test``.

``make test-model-py`` runs ``dv/py/crosscheck.py`` against a dump of 40
seeded cases from the model (both build sizes, random masks and layer
counts). NumPy and SciPy solve the MMSE filter and the RZF precoder on
their own, and py3gpp ``nrSymbolModulate`` maps every bit pattern of QPSK
to 256-QAM for comparison with the model's constellation. The Python
packages are pinned in ``dv/py/requirements.txt``.

Accuracy
--------

``make test-accuracy`` measures the two accuracy targets on the
bit-accurate model. The top-level tests bit-match the RTL against the same
model on seeded subsets, so the figures hold for the RTL too.

* Symbol error. 2,000 i.i.d. Rayleigh 64x16 channels (amplitude 1,000 LSB
  per entry, SNR per antenna and layer cycling through 10, 20 and 30 dB),
  12 vectors of 256-QAM symbols each. The error is the fixed-point x minus
  W y in double for the same integer H, rho and samples, relative to the
  symbol energy.
* BER. Uncoded 64-QAM over 1,000 channels of 12 vectors per SNR point,
  0 to 8 dB in 1 dB steps (1,152,000 bits per point). The fixed path
  decides on the sign of the 6-bit LLR at an LLR scale of 2.0, a zero LLR
  counting as half an error. The double path decides on the exact max-log
  LLR. The SNR at 1e-3 is interpolated on log10(BER).

.. list-table::
   :header-rows: 1

   * - measurement
     - target
     - result
   * - MMSE symbol error relative to double
     - at least 38 dB below signal
     - 67.9 dB below
   * - 64-QAM BER 1e-3, fixed against double
     - within 0.3 dB
     - 5.86 dB against 5.81 dB, 0.05 dB
   * - 64-QAM BER 1e-3, fixed ADMM at K = 3 against double ADMM at K = 3
     - within 0.3 dB
     - 5.85 dB against 5.82 dB, 0.03 dB
   * - ADMM at K = 3 against MMSE, same channels
     - reported only
     - +0.01 dB fixed, 0.00 dB double
   * - ZF precoder output error relative to double, three (P, alpha) points
     - at least 38 dB below the output at each point
     - 61.7 dB below, worst point 55.0 dB
   * - ZF precoder Frobenius norm squared against P
     - within 0.05 dB
     - 0.001 dB

The ADMM figures use the 2,000 symbol-error channels with 12 vectors each
at SNR 3 to 8 dB. The ADMM criterion is the one the requirements set for
MMSE. At 64 antennas and 16 i.i.d. users ADMM at three iterations gains
nothing over MMSE, as expected for a large antenna-to-user ratio. The ZF
points use P = 2^30, 2^26 and 2^22, because both ZF registers are 32 bits
and alpha is at most 16 x 2^32 / P.

Top-level tests
---------------

``make test-top`` builds ``mtr_top`` at full size once and runs every test
with its own fixed seed. Each test drives the streams and APB, checks every
LLR beat and completion entry against the model, and stops on a cycle
watchdog.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - registers
     - reset values, access types, host-page refusals, one wait state,
       ``TEN_STATUS`` after reset and after every ``TEN_EN`` write, and a
       write of every host register of an enabled and then an idle tenant,
       each taken or refused as the model's lock (``host_reg_locked``) has
       it
   * - mmse_layers, mmse_masks, mmse_bundles
     - EST then UL jobs at 1, 4 and 16 layers, antenna masks down to one
       layer on one antenna group, 2- to 16-PRB bundles with partial groups,
       QPSK to 256-QAM
   * - mmse_fullscale
     - full-scale estimates and samples at the 256-QAM corner points
   * - pivot_floor, pivot_imag, variance_range
     - two identical users, header SINR against the filter actually built,
       users 90 degrees apart, layer powers over 15 octaves
   * - throughput16
     - 16 layers at 256-QAM then 64-QAM at one vector per cycle
   * - backpressure, latency
     - 10% TREADY low with limited credits, last-LLR latency per symbol
   * - filter_build
     - 138 groups of two carriers offered back to back
   * - reset_mid
     - ``rst_n`` in mid-packet, an APB access and a beat in the first cycle
       after reset
   * - soft_reset
     - tenant soft reset in mid-packet with a held beat
   * - desc_errors
     - every push validation code, PSLVERR and the error-log entry
   * - est_abort
     - an aborted EST job whose stale groups arrive after the next job
       started
   * - ul_abort, ul_abort_tenant3
     - UL deadline with half the vectors sent, the tail discarded
   * - rx_no_gap
     - two symbols of one tenant with no idle cycle between them
   * - bank_shadow
     - a partition that covers the whole coefficient memory
   * - lockstep
     - misaligned antenna lanes and dropped ``lay_s`` beats

Multi-tenant tests
------------------

These tests run two tenants on one block, each with its own partitions and
its own seeded data. Antenna vectors are queued per tenant with the cycle
from which each may be presented, and the lanes take the due tenants round
robin. The accept cycle of every vector is kept, so latencies are measured
at the ports.

The latency bound of an UL job comes from the model (``ul_latency_bound``).
A batch is ready when its last vector is accepted, and no earlier than the
previous batch of its job has issued. Its last op issues within the first-op
bound plus its cost, where the first-op bound is the wait bound of the
scheduling section with no ADMM load, (TEN + 1) x TURN, plus one more TURN
(288 cycles at both sizes). The bound of each beat of the batch is the
later of that op plus the result latency of the scheduling section (25
cycles to an idle port) and one cycle after the bound of the beat before
it, plus one cycle for each other tenant sharing ``llr_m``. ADMM
batches drain without a fixed latency, so the model gives no bound for
ADMM and AUTO jobs and stops if it is asked for one.

.. list-table::
   :header-rows: 1

   * - test
     - size
     - what it covers
   * - throughput2, throughput2_burst
     - full
     - two 273-PRB carriers at 16 layers and 256-QAM, 10% TREADY low,
       vectors interleaved at 0.385 per cycle each or each symbol in one
       burst at one vector per cycle; the last LLR of every symbol against
       11,400 cycles from its first subcarrier
   * - isolation
     - layout, full
     - seeded scenarios, each run twice (tenant B alone, then with tenant A)
   * - stall_deadline
     - full
     - tenant B's credits withheld from 300 cycles before the deadline of
       its job to 300 cycles after it, tenant A streaming

In every isolation scenario tenant B runs one UL job per symbol for three
symbols of two slots, with seeded PRB ranges and modulations, on its own
seeded data. Tenant A, in the second run only, pushes its EST jobs and fills
its reservation with UL jobs at 0.6 vectors per cycle. One of its jobs gets
only part of its vectors and runs into its deadline, one is pushed with a
layer count that its bank does not have, and three malformed descriptors
are pushed at random symbols. Its credits are withheld over a seeded range
of symbols, its bundle and layer count change at the boundary of the two
slots, and a soft reset hits it at a seeded cycle. B's packets and
completion entries must equal the model and the run of B alone, B must
miss no deadline, and every batch of B must meet its latency bound. Each
scenario prints its plan, tenant A's outcome counters and B's smallest
margin to the bound, and every miss and mismatch is printed with the
scenario seed.

Where the tests run:

* ``make test`` runs the full-size tests with four symbols of the
  throughput cases and two isolation scenarios, and runs
  ``ISOLATION_SCENARIOS`` (50) isolation scenarios on a second top built at
  the layout size (8 antennas, 4 layers, 4 tenants), which takes about a
  minute.
* ``make test-throughput2-slot`` runs both throughput cases over a whole
  slot of 14 symbols (about 80 seconds each).
* ``make test-isolation`` runs all 200 scenarios at the layout size, seeds
  1000 to 1199 (about four minutes).

.. list-table::
   :header-rows: 1

   * - measurement
     - target
     - result
     - make target
   * - last LLR after the first subcarrier, two carriers, interleaved at the
       FFT rate, 14 symbols
     - 11,400 cycles
     - 11,037 to 11,178 cycles
     - ``make test-throughput2-slot``
   * - the same, each symbol in one burst
     - 11,400 cycles
     - 10,964 to 11,128 cycles
     - ``make test-throughput2-slot``
   * - isolation scenarios with tenant B identical to B alone, no deadline
       miss and every batch within its bound
     - 200 of 200
     - 200 of 200
     - ``make test-isolation``

The smallest margin of a B batch to its latency bound over the 200
scenarios was 162 cycles with a 64-cycle pipeline allowance, and is 123
cycles with the 25-cycle result latency of the specification. The two full-size scenarios of ``make test``
(seeds 140 and 141) pass and take about 50 seconds.

Earlier runs of the isolation scenarios failed in 60 of 200 seeds. At the
layout size a record is only four words long, so back-to-back 12-vector
batches put a first op at the demapper two cycles before its parameters
were ready (``a_swap_ready``). The scheduler now spaces prefetch accepts
and first ops by the demapper's parameter latency (``DM_FIRST`` and
``DM_GAP`` in the scheduling section). A soft reset between the promotion
of a batch and its first op also left the record in the shadow set, which
now gets ``sch_ap_pf_drop``.

``stall_deadline`` gives tenant B an egress partition of 64 beats, less than
one 48-vector batch at 16 layers and 256-QAM needs (72 beats plus
``EGR_SLACK``). No batch of the job may issue, and the job ends with
DEADLINE. The test found that the egress room check counted a 256-QAM
symbol as zero bits (a two-bit sum wrapped) and treated one LLR as one bit.
Both are fixed, and the test passes.

Corner, review, ADMM and downlink tests
---------------------------------------

These tests reuse the multi-tenant bench. Every job is started by a cue on
its symbol strobe (``dv/top/tb_plan.cpp``), so the vectors of a job follow
the strobe of its target symbol, or of the symbol before for a DL job. Every
LLR packet, DL packet and completion entry is compared with the model, and
``CNT_DROP`` and every ``CNT_ABORT`` counter that the test does not expect
must stay zero.

The downlink side of the harness has two more parts:

* The ``lay_s`` driver keeps one timed queue per tenant like the antenna
  lanes, with TID, TUSER ``{slot, sos, symbol}`` and TLAST per vector.
  Layers above the job's layer count carry random values, which the
  precoder must ignore.
* The ``dl_ant_m`` monitor drops TREADY on each lane at random, checks the
  hold rule per lane, checks that no lane presents an entry before every
  lane has taken the one before, checks that TID, TUSER and TLAST agree
  across the lanes and stay constant within a packet, and rebuilds packets
  per TID from TLAST. The scoreboard compares every entry with ``dl_job``
  of the model.

After a DL job the test reads ``DL_REPORT``, every ``DL_POWER_a`` and every
``DL_CLIP_a`` of the tenant over APB and compares them with a ``DlOut``
model fed with the precoded vectors of the tenant's jobs. The clip read
clears the counters, so a second read of ``DL_CLIP_0`` must return zero.

For ADMM jobs the scoreboard also checks the box without the model's LLRs.
For each group it scans every Q3.12 value from -B to B on both parts
through the demapper parameters of the group's header, and every LLR of the
packet must lie within the range of that bit over the box. The model's final
x of every ADMM group is checked against [-B, B] as well.

.. list-table::
   :header-rows: 1

   * - test
     - tenants
     - what it covers
   * - slot_reconfig
     - 2
     - A changes from 16 layers on 4-PRB bundles to 6 layers on 2-PRB
       bundles at a slot boundary, with jobs in the last two symbols of
       one slot and the first two of the next, while B streams every symbol
   * - one_layer_group
     - 1
     - one layer on each antenna group alone, every modulation
   * - fullscale_loaded
     - 2
     - estimates and samples at the rails and at the 256-QAM corner points
       on A while B streams 96 PRBs of 16-layer 256-QAM
   * - arrival_profiles
     - 2
     - two 273-PRB carriers, one symbol per arrival profile: even spacing,
       random bursts at one vector per cycle per carrier, the same bursts on
       both, and B half a symbol behind A (first review, arrival profile)
   * - four_tenants, four_tenants_admm
     - 4
     - four 133-PRB tenants with interleaved arrivals at 0.19 vectors per
       cycle each, and tenant 3 at ADMM K = 8 in the second test (first
       review, four tenants)
   * - reserved_wait
     - 4
     - tenant 0 delivers two symbols of work in one interval, so about half
       of it runs in the slack class; every batch of tenants 1 to 3 within
       the model's reserved-share bound (first review, wait bound)
   * - charge_ul_dl
     - 1
     - UL of symbol 13 and DL of symbol 0 of the next slot in one interval,
       DL charged two intervals back at a lead of one symbol; every push
       against ``validate_push`` and the ``EL_PUSH`` entries (second review,
       interval charge)
   * - admm_bundle2_k8
     - 1
     - 2-PRB bundles at K = 8: the largest job that fits a symbol's
       reservation at the tile term (84 batches at 135 cycles each at full
       size) admitted with its deadline at the next strobe, ending OK with
       its last LLR inside its interval, and one batch more refused with
       ``VE_ADMIT`` (second review, tile round trip)
   * - admm_k5_mmse
     - 2
     - A at ADMM K = 5 and B MMSE, both 273 PRBs; B equal to B alone, no
       overflow (second review, ADMM load)
   * - admm_iters
     - 1
     - ADMM at K = 1, 3 and 8 for every modulation, ``CNT_ADMM_ITER``
   * - admm_mmse_mix
     - 2
     - ADMM K = 3 beside MMSE, both 273 PRBs, 10% TREADY low, last LLR per
       symbol against 11,400 cycles
   * - admm_auto
     - 1
     - AUTO on eight groups, four of them with two identical users, ADMM
       budget 2; ``CNT_AUTO_ADMM`` and ``CNT_AUTO_MMSE``
   * - admm_two_refused
     - 2
     - two 273-PRB ADMM carriers at K = 3 over four splits of
       ``SYM_CYCLES``; at most one admitted, the other refused with
       ``VE_ADMIT`` in its error log
   * - dl_layers
     - 1
     - DL of 1 to 16 layers over single and multiple antenna groups and all
       four bundle sizes, gains near 2 and 1 + j on three antennas, 20%
       TREADY low per lane, power reports and clip counters per slot
   * - dl_abort
     - 1
     - a DL job with one batch and a quarter before its deadline (lead of
       500 cycles); the batch, one all-zero TLAST entry, DEADLINE, the tail
       discarded without a count, the next job exact
   * - dl_soft_reset
     - 2
     - A reset after 40 entries of its DL job; A's entries, then one
       all-zero TLAST entry and RESET. B's UL job and two DL jobs exact
   * - ul_dl_boundary
     - 2
     - each tenant binds its MMSE bank of slot n for UL of symbols 12 and 13
       and its ZF bank of slot n+1 for DL of symbols 0 and 1; each tenant
       alone and both together give the same packets (first review, UL to
       DL boundary)
   * - dl_est_load
     - 2
     - A offers 69 groups on ``est_s`` ahead of B's new ZF bank; B's DL job
       of slot n+1 must precode with the new bank and the one of slot n
       with the old (second review, ``est_s`` load)
   * - dl_stall_ul
     - 2
     - every TREADY of ``dl_ant_m`` low across A's DL deadline; A's packet
       holds what reached the FIFO, then one all-zero entry, and B's UL jobs
       in the same symbols stay exact and within the reserved-share bound

Results of the last run on the merged RTL, one process per test, four at a
time on the shared 8-core machine:

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - time
     - result
   * - slot_reconfig
     - 150
     - 6 s
     - pass
   * - one_layer_group
     - 151
     - 3 s
     - pass
   * - fullscale_loaded
     - 152
     - 4 s
     - pass
   * - arrival_profiles
     - 153
     - 21 s
     - pass, 9,198 to 11,079 cycles against 11,400
   * - four_tenants
     - 154
     - 13 s
     - pass, 8,704 cycles
   * - four_tenants_admm
     - 155
     - 15 s
     - pass, 10,044 cycles
   * - reserved_wait
     - 156
     - 9 s
     - pass, smallest margin 183 cycles (25-cycle result latency)
   * - admm_k5_mmse
     - 157
     - 23 s
     - pass
   * - admm_bundle2_k8
     - 158
     - 7 s
     - pass, last LLR 14,263 cycles after the target strobe (after the
       cost change)
   * - admm_iters
     - 159
     - 10 s
     - pass
   * - admm_mmse_mix
     - 160
     - 25 s
     - pass, 11,183 to 11,230 cycles against 11,400
   * - admm_auto
     - 161
     - 3 s
     - pass, 2 ADMM and 6 MMSE groups
   * - admm_two_refused
     - 162
     - 1 s
     - pass
   * - charge_ul_dl
     - 163
     - 1 s
     - pass
   * - dl_layers
     - 164
     - 15 s
     - pass, 22 clips over 16 packets
   * - dl_abort
     - 165
     - 5 s
     - pass, 48 vectors and the terminating entry
   * - dl_soft_reset
     - 166
     - 3 s
     - pass, A's packet of 48 entries and the terminating entry
   * - ul_dl_boundary
     - 167
     - 17 s
     - pass
   * - dl_est_load
     - 168
     - 13 s
     - pass, B's bank of slot n+1 ready in symbol 7 of slot n
   * - dl_stall_ul
     - 169
     - 4 s
     - pass, 96 vectors before the deadline (two batches in the DL FIFO of
       128 vectors)

In ``dl_stall_ul`` the DL job stops after its second batch, because a DL
batch is chosen only when the FIFO has room for all of it. The test
requires exactly those batches and the terminating entry.

Settings committed in the middle of a job
-----------------------------------------

A tenant can commit new settings at any slot strobe, also while one of its
jobs runs. The registers section lists the instant at which each unit samples
each setting. These tests force the committing strobe into a job and check
every output against the model given the configuration of that instant. Each
test also builds the model outputs that a unit reading the setting too late
would give, and fails when they equal the expected ones, so a test that
cannot see a wrong instant stops with a message instead of passing. The
strobe is moved by the harness (``strobe_in``) while the symbol in progress
is the last of its slot, so it is a slot strobe and commits.

.. list-table::
   :header-rows: 1

   * - test
     - tenants
     - what it covers
   * - cfg_commit_zf
     - 1
     - ZF build of 12 groups, sigma^2 and P changed after the job started
       and committed once half of the estimates are in. A DL job over the
       whole bank against the model with the values of the job start. The
       model with the new values from the strobe on (both, sigma^2 only,
       P only) must give other DL samples.
   * - cfg_commit_auto
     - 1
     - AUTO build of 8 groups, four with two identical users, three of them
       after the strobe. Noise variance, pivot floor, AUTO threshold and
       ADMM budget committed after group 2. ``CNT_AUTO_MMSE_b`` and
       ``CNT_AUTO_ADMM_b`` against the model's choices, two UL jobs at K = 3
       over the bank against the model, the ADMM box check, and a changed
       output for each setting read late.
   * - cfg_commit_batch
     - 1
     - The LLR scale of an MMSE job, the DL gains of a DL job and the LLR
       scale of an ADMM job at K = 3, each in its own slot and committed at
       a strobe forced as soon as the first output of batch 1 is seen on
       ``llr_m`` or ``dl_ant_m``. The later batches arrive 1,500 cycles
       later. Every batch keeps the value of the job's first header or
       first vector, and the split of a per-batch sample (batches 0 and 1
       old, the rest new) must differ. The new DL gains are written after
       the DL job's first vector, which takes the copy left pending by the
       bring-up commit. ``DL_POWER_a``, ``DL_CLIP_a`` and ``DL_REPORT`` are
       read back.
   * - cfg_auto_count_reset
     - 2
     - Tenant A's AUTO build with tenant B's one-group build after A's
       group 2 on ``est_s``. A is reset as ``irq_tenant`` shows B's
       completion, so groups 0 to 2 of A are in cmem and groups 4 and later
       are dropped. The AUTO counters must equal the model's choices of the
       groups written, three or, if group 3 finished its record in the few
       cycles before the reset, four. A clean AUTO build follows and adds
       each of its groups once.
   * - cfg_budget_push
     - 1
     - AUTO build of 8 groups, four with two identical users, pushed with
       an ADMM budget of 1 and held at the queue head behind an UL job
       until a budget of 8 is committed at a slot strobe. The partition is
       sized so that the AUTO bank fills bank 0 and a second side slot
       would fall on bank 1. Three UL jobs bind bank 1 before the build,
       and two of them receive after it. The AUTO counters, the UL jobs on both banks against the
       model with the budget of the push, and more ADMM groups and other
       LLRs from the model with the raised budget.

The tolerance of one group in ``cfg_auto_count_reset`` comes from the ports.
Nothing at the top shows when a header word is accepted, and a record at
the layout size is four words long. A counter that also counted the dropped
groups in the filter reads at least five groups, which the test rejects.

No setting is sampled per batch any more. The LLR scale and the DL gains
follow the per-job rules of the registers section, which cfg_commit_batch
predates. ``mtr_admm`` reads no tenant setting, and the variance floor of the
demapper is a constant.

All five run with ``make test-top`` and ``make test-top-small-all`` (seeds
180 to 184). ``make top-run-<test>`` and ``make top-small-run-<test>`` run one
of them on an existing build. ``make coverage`` runs them as well, but the
coverage figures below were measured before they were added.

Results on the merged RTL, one run each on the shared 8-core machine:

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - full size
     - layout size
   * - cfg_commit_zf
     - 180
     - pass, 10 s, strobe after 6 of 12 groups
     - pass, 1 s
   * - cfg_commit_auto
     - 181
     - pass, 12 s, 3 of 8 groups ADMM
     - pass, 1 s
   * - cfg_commit_batch
     - 182
     - pass, 13 s, strobes 168, 182 and 314 cycles after the first vector,
       with the per-batch expectations it had then (see settings kept per
       job for the current ones)
     - pass, 1 s
   * - cfg_auto_count_reset
     - 183
     - pass, 10 s, 1 MMSE and 2 ADMM groups counted
     - pass, 1 s
   * - cfg_budget_push
     - 184
     - pass, 5 s, 1 of 8 groups ADMM (4 with the raised budget)
     - pass, 1 s

We also ran the tests on the RTL before settings were sampled per job
(layout size), where all of them must fail:

* cfg_commit_zf failed at DL entry 192 of 576, the first vector of group 4,
  which was still in the filter at the strobe.
* cfg_commit_auto failed at vector 48, in group 1 (two identical users),
  which took the new threshold in ``mtr_filt`` and was built as MMSE.
* cfg_commit_batch failed in the middle of batch 1 of the DL job (entry 58),
  because the gains were read per vector. Its MMSE part passed, because the
  demapper already took the LLR scale with the header. The ADMM part was
  added later and has not run on that RTL.
* cfg_auto_count_reset read 2 MMSE and 3 ADMM groups, five in all, where
  three were in cmem.
* The ``mtr_dlout`` unit test failed at the first gain change inside a
  batch.

On the RTL whose filter took ``CFG_ADMM_BUDGET`` at the job start,
cfg_budget_push fails at both sizes. The build makes 4 of the 8 groups
ADMM where the budget of the push allows 1, the counters read 4 MMSE and
4 ADMM groups, and the extra side slots land on bank 1. The two UL jobs
that bind bank 1 and receive after the build return wrong LLRs from their
first vector, the ``a_swap_ready`` checker of ``mtr_demap`` fires, and the
UL jobs on the AUTO bank differ from the model as well.

The unit testbench of ``mtr_dlout`` (``make test-mtr_dlout``, both sizes)
drives whole batches with ``OPM_FIRST_BIT`` on their first vector and no
other vector between, changes the gains of a tenant at random cycles (also
inside a batch) and expects the gains of the first vector for the whole
batch. About 60 changes per run fall on the cycle of a first vector, whose
batch must take them, and about 50 on the cycle after it, which the batch
must ignore. It also places the soft reset window on exact cycles. Eight times,
one tenant gets one vector per cycle from eight cycles before the
``csr_ten_rst`` pulse to four cycles past the 16-cycle window, so both the
arrival of a vector and its count stage four cycles later meet the first and
the last cycle of the window. The last vector of the job moves over the
edges (arrivals 6, 5 and 4 cycles before the pulse, at the pulse, and 11,
12, 15 and 16 cycles after it). A vector counts when its count stage lies
outside the window, as the downlink section states, and the clip and report
pulses, every clip counter and every power report are compared with the
model. Counting one vector more at either edge makes the test fail, which
we checked by moving the expected edge by one cycle in the testbench.

Settings kept per job
---------------------

Every setting that a job uses is sampled once for that job, and the model
follows these rules:

* ``CFG_UL_DEADLINE`` and ``CFG_DL_LEAD`` are taken at the push with
  ``CFG_NPRB``, ``CFG_BUNDLE`` and ``CFG_KINDS``, and the job keeps them
  for its cost interval, lead points and deadline checks
  (``push_settings``, ``ul_deadline_cycle``, ``lead_point_cycle``).
* ``CFG_LLR_SCALE`` is taken at the job's first UL header on
  ``ap_dm_hdr_valid`` (the header of the batch that the scheduler marks as
  the job's first, or the first UL header after ``rst_n`` or a soft reset)
  and holds for every batch (``DemapScale``, and ``ul_job`` with one scale
  for the job). A DL header, faulted or not, leaves the held scale alone.
  Job ids repeat every sixteen jobs, so the model never compares them.
* A commit marks the DL gains pending. The first vector of the tenant's
  next DL job (of the batch marked as the job's first) copies the shadow
  gains of its cycle, so a ``DL_GAIN_a`` write after the strobe is taken
  as well, and a soft reset leaves the copy pending (``DlGains``, and
  ``dl_job`` with one gain set). The DL power sum restarts at that vector
  too (``DlOut``).
* An instant in the committing strobe cycle samples the old value, and one
  in the cycle after samples the new value.

The instants of the last rule are not seen at the ports. The top build
binds probes to named unit ports (``csr_sch_push_valid``,
``ap_dm_hdr_valid``, ``ap_dl_valid`` with ``OPM_FIRST_BIT`` and the rise
of ``sch_gr_est_act``) and logs the cycle of each, in the same cycle count
as the strobes that the harness drives. The push edge sits on the cycle of
``csr_sch_push_valid``, as the registers section puts it. A probe on
``csr_cfg_nprb`` at the scheduler also logs the carrier width in the push
cycle, in the cycle after it and in the first cycle that shows a new value,
and the test requires the new value from the cycle after the strobe.

An earlier version placed the push edge one cycle after
``csr_sch_push_valid`` and still passed, for two reasons. With the strobe
one cycle after the push, a push samples the old value whether it samples
in its own cycle or one cycle later, so that run could not tell the two
apart. The run with the strobe one cycle earlier committed the narrow
carrier that the run before had already committed, so no value changed
at its strobe. The second placed run now commits the wide carrier back.
With the edge on the push cycle the RTL passes: the carrier width is still
the old one in the strobe cycle and the new one from the cycle after.

.. list-table::
   :header-rows: 1

   * - test
     - tenants
     - what it covers
   * - cfg_deadline_job
     - 2
     - Tenant A commits an UL deadline of 2,000 cycles in place of 6,000
       at a slot strobe 1,800 cycles after the strobe of symbol 13, while
       its job of symbol 13 receives and its job of symbol 0 waits. Both
       get two batches early and the rest 2,300 cycles after their target
       strobe, so they end OK with the deadline of their push and would be
       cut with the new one. A job pushed after the strobe is cut after its
       two batches. Tenant B's three jobs must equal the model.
   * - cfg_lead_job
     - 2
     - The same for a DL lead of 2,000 cycles in place of 0. A's job of
       symbol 1 holds its first batch at the strobe of symbol 0, its job of
       symbol 2 waits, and both end OK. A job pushed after the strobe is cut
       after its first batch. Tenant B precodes beside A.
   * - cfg_llr_scale_job
     - 1
     - MMSE job of four batches with the scale committed after the first
       output of batch 1. The probe confirms that the strobe falls between
       the job's first and last header. The whole job keeps the old scale,
       and the next job takes the new one.
   * - cfg_dl_gain_job
     - 1
     - DL job of four batches with the gains committed between batch 1 and
       batch 2, then ``DL_GAIN_a`` writes after the strobe. The job takes
       the copy left pending by the bring-up commit at its first vector, so
       the committed gains are written after that vector. The job keeps
       its gains, the next job copies the shadow gains with the later
       writes, and a third job keeps them after a shadow change without a
       commit. Gains then committed with no DL job running stay pending
       across a soft reset, and the first DL job after it copies them with
       a ``DL_GAIN_a`` write made after the reset. Power reports are read
       back.
   * - cfg_strobe_edge
     - 4
     - Each instant is learnt with the strobe far away, then the same
       stimulus is repeated with the committing strobe on the instant (old
       value) and on the cycle before it (new value): the first UL header
       (``CFG_LLR_SCALE``), the first DL vector (gains, with a job between
       the two edges that takes the pending copy), the EST job start
       (``CFG_FLOOR``, seen in the pivot count of the completion entry) and
       the push (``CFG_NPRB``, admitted or ``VE_PRB``, and the UL deadline
       of the admitted job). A probe that sees the instant elsewhere fails
       the test.

Each test checks that the old and the new value give different outputs
in the model, and fails otherwise. ``make top-run-<test>`` runs one of them
on the full-size build (seeds 185 to 189). They are not in the known
failures list.

Results on the RTL before the per-job settings, one run each at full size
(``make top-run-<test>``), together with ``cfg_commit_batch`` under the new
expectations. The runs at the layout size (``make top-small-run-<test>``)
fail in the same places.

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - result
   * - cfg_deadline_job
     - 185
     - fail: A's running and queued jobs end with DEADLINE after two
       batches (73 and 37 beats, entries 0x80001202 and 0x80001203), where
       the model expects OK. The job pushed after the strobe and tenant B
       match.
   * - cfg_lead_job
     - 186
     - fail: A's DL jobs of symbols 1 and 2 end with DEADLINE after one
       batch (49 entries of 192). The later job and tenant B match.
   * - cfg_llr_scale_job
     - 187
     - fail: the job's batches 2 and 3, whose headers follow the strobe,
       take the new scale (first wrong LLR at vector 96). The next job
       matches.
   * - cfg_dl_gain_job
     - 188
     - fail: batches 2 and 3 of the first job take the new gains (entry 96),
       the next two jobs miss the ``DL_GAIN_a`` writes made after the
       strobe, the job after the soft reset misses the write made after the
       reset, and the power reports differ.
   * - cfg_strobe_edge
     - 189
     - fail: the job pushed with the strobe on its push instant takes the
       new deadline and is cut. The UL header, DL vector and EST start
       edges and the push refusal with the strobe one cycle earlier pass.
   * - cfg_commit_batch
     - 182
     - fail: batches 2 and 3 of the MMSE, DL and ADMM jobs take the new
       value.

On the same RTL the earlier tests pass with the changed model: cfg_commit_zf,
cfg_commit_auto, cfg_auto_count_reset, cfg_budget_push, mmse_layers,
dl_layers, dl_abort, dl_soft_reset, late_refusal, ul_abort, stall_deadline,
slot_reconfig and charge_ul_dl, as do the model self-tests
(``make test-model``), which also check the new model rules. The earlier
tests were run at full size only. The ``mtr_dlout`` unit testbench above
still expects the gains of each batch's first vector.
Settings per job
~~~~~~~~~~~~~~~~

The unit testbenches check the per-job rules of the LLR scale and the DL
gains at the ports of each unit. Expected LLRs and samples come from the
model with the value that the rule picks, which the testbench works out
from its own record of headers, op issues, commits and soft resets.

* ``mtr_demap`` (``make test-mtr_demap``): jobs of one to several batches
  of MMSE and ADMM headers with the job start flag, dropped records and
  scale changes every 50 cycles on average, with the expected scale from
  ``DemapScale``, which sees each job by a serial number that never
  repeats. A quarter of the jobs keep the job id of the tenant's previous
  job. A run has about 80 headers that keep their job's scale, half of them
  while the committed value differs, and directed phases on one tenant
  start a job with a new scale before the previous job's last op, keep a
  dropped header's scale for the rest of its job, and start a job with the
  id of the previous job. The testbench counts the job starts that arrive
  before the previous job's last op with a changed scale, and the job
  starts with a repeated id and a changed scale, and fails without either.
  Sampling at every header, only once the previous job has issued its last
  op, or at a change of job id fails (the last gives 183 mismatches at
  full size).
* ``mtr_dlout`` (``make test-mtr_dlout``): the testbench plays the tenant
  page (shadow writes, commits, the copy on ``dlo_csr_gain_take``) and
  checks every take pulse. It drives ``ap_dl_job_start`` on the first
  vector of each job, and a quarter of the jobs keep the job id of the
  tenant's previous job, some of which was aborted before its last vector.
  A directed phase sends a one-vector batch that takes a copy and a batch
  of the same tenant in the next cycle. Without the take the first samples
  of a new job differ, and a design that finds the job start from a change
  of job id misses takes and adds an aborted job's partial sum to the next
  report.
* ``mtr_csr`` (``make test-mtr_csr``): a commit leaves the committed gains
  and raises the pending flag, a take copies the shadow gains of the cycle
  before while a write lands beside it, and a commit beside a take leaves a
  copy pending.

The top-level tests cfg_llr_scale_job, cfg_dl_gain_job and cfg_strobe_edge
are not part of this change yet.

Gain copy after the bring-up commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

cfg_dl_gain_job (seed 188) and cfg_commit_batch (seed 182) failed at beat 0
of their first DL job on the per-job RTL. The commit of the bring-up marks
the gains pending, and no DL job runs before the test's first one, so that
job takes the copy at its first vector. Both tests wrote the new gains
before the job's vectors and expected the gains from before the writes.
A probe in ``mtr_dlout`` showed the take with the new shadow gains in that
cycle, which is what the registers section asks for. The RTL and
``DlGains`` were right, and the model was given the wrong shadow.

We changed the stimulus and kept the checks. The new gains are now written
once the job's first DL entry is seen, before the forced strobe, so the
job copies the old shadow, the strobe marks the new gains pending and every
later batch of the job must ignore them. Writing the new gains first and
expecting them in the whole job would pass a design that took a copy at
every batch.

.. list-table::
   :header-rows: 1

   * - test
     - full size
     - layout size
   * - cfg_dl_gain_job
     - pass
     - pass
   * - cfg_commit_batch
     - pass, strobe 182 cycles after the first vector
     - pass

Soft reset of ended jobs and job starts
---------------------------------------

A job whose packet is complete has ended, so a soft reset of its tenant
leaves it alone. The model gives the outcome per packet
(``ul_soft_reset``, ``dl_soft_reset``):

* An UL packet whose last beat is in the egress partition, or a DL packet
  whose TLAST entry is in the DL FIFO, leaves whole, and its entry keeps
  the status the packet carries.
* Any other job ends RESET. Its packet is discarded, or, when beats of it
  were presented on ``llr_m`` (written to the DL FIFO), it is cut after
  them by one all-zero TLAST beat with ST_RESET (the job's TUSER on
  ``dl_ant_m``).

A job starts at the batch that the scheduler marks as its first. The LLR
scale, the gain copy and the restart of the DL power sum follow that mark,
never a change of job id. Only a header whose prefetch the scheduler marked
as UL (``sch_ap_pf_ul``, returned as ``ap_dm_hdr_ul``) samples the scale, so
a faulted DL record, which reads as kind MMSE, leaves it alone.

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - what it covers
   * - reset_closed_ul
     - 210
     - MMSE bank of 2 PRBs, one UL job of 24 vectors with ``llr_m_tready``
       low from before the job. The first beat is held, the packet closes
       and the OK entry is posted, and 300 cycles after the first beat the
       tenant is reset and TREADY rises. The whole packet must follow, the
       entry stay OK and ``CNT_DONE`` count it. Then a job over two groups
       with the vectors of its first group only, reset in the same way,
       must give the held beat, one RESET beat and a RESET entry. Last, an
       ended job with such an open job behind it in the partition: the
       ended packet whole and OK, nothing of the open one and RESET.
   * - reset_closed_dl
     - 211
     - ZF bank of 1 PRB, one DL job of 12 vectors, ``dl_ant_m`` always
       ready. A reference run gives the TLAST cycle after the last layer
       vector, and eleven runs place the ``TEN_RST`` pready 0 to 10 cycles
       before it. Each packet must match the model for a whole or a cut
       packet and its entry say OK or RESET to match. The TLAST cycle must
       give a whole packet, 10 cycles before a cut one, with one change
       between, and every entry must leave at its cycle of the reference
       run.
   * - job_id_wrap_ul
     - 212
     - UL job A at ``CFG_LLR_SCALE`` 0x60, 0x1A0 committed at the next slot
       strobe, fifteen UL jobs that end MALFORMED at the head (their job
       ids are read from the error log), then job B with A's job id. B's
       LLRs must take 0x1A0.
   * - job_id_wrap_dl
     - 213
     - The same for DL: A with the gains of the bring-up, new gains
       committed, fifteen MALFORMED DL jobs, then B with A's job id. B
       must copy and use the new gains, and its ``DL_POWER_a`` and
       ``DL_CLIP_a`` must equal the model's.
   * - dl_power_wrap
     - 214
     - ZF bank of 8 PRBs. DL job A gets the layer vectors of its first
       batch only and ends with DEADLINE at L(t), with those vectors and
       one all-zero entry on ``dl_ant_m``, while ``DL_POWER_a`` and
       ``DL_REPORT`` stay zero. Fifteen MALFORMED DL jobs follow, then B
       with A's job id. B's ``DL_POWER_a`` must equal the model's sum over
       B's own samples, and the report that B would give with A's partial
       sum carried in must differ from it on at least one antenna.
   * - dl_fault_scale
     - 215
     - MMSE bank of 2 groups and ZF bank of 3, then the partition shrinks
       to two records a bank while the tenant is idle and disabled, so the
       third ZF record lies past the limit. UL job U runs its first batch at
       ``CFG_LLR_SCALE`` 0x60, 0x1A0 is committed at the next slot strobe,
       and DL job F on that third record runs before U's second batch. F
       must end with PARTITION and leave no packet, ``CNT_CMEM_FAULT`` must
       count one fault per record word, the first error-log entry must be
       the read fault of F's header, and every LLR of U must take 0x60.
   * - dl_fault_scale_first
     - 242
     - the same banks, with F between two UL jobs instead of inside one.
       U1 (8 PRBs, 64-QAM) runs whole at 0x60, 0x1A0 is committed, F runs,
       and U2 (two batches) follows. Every LLR of U1 must take 0x60 and
       both batches of U2 the 0x1A0 of its own first header. The test runs
       twice, with F's record past the shrunk limit (PARTITION, no packet,
       one fault per record word) and with the partition left whole (F's
       DL packet against the model, no fault). The model's LLRs at the other
       scale must differ for both UL jobs, or the test fails

Results on the RTL before these rules, one run each at both sizes
(``make top-run-<test>``, ``make top-small-run-<test>``):

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - reset_closed_ul
     - fail at both sizes: the ended job gives the held beat and one RESET
       beat (2 beats where the model has 7 at full size and 27 at 8 x 4),
       while its entry says OK, also with the open job behind it. The open
       job alone, and behind the ended one, matches the model.
   * - reset_closed_dl
     - fail at both sizes: the TLAST beat leaves 61 cycles after the last
       layer vector at full size and 42 at 8 x 4. With the pready 1, 2 or 3
       cycles before it the whole packet leaves and the entry says RESET.
       At 0 the entry says OK, and from 4 to 10 the packet is cut (11 to 6
       entries) with RESET.
   * - job_id_wrap_ul
     - fail at both sizes: B's packet equals the model's packet at the old
       scale 0x60.
   * - job_id_wrap_dl
     - fail at both sizes: B's packet equals the model's packet with the
       gains of A, and ``DL_POWER_a`` differs.

With fourteen MALFORMED jobs in place of fifteen, so that B's job id differs
from A's, both wrap tests match the model on the same RTL (the checks of
the job ids and of ``CNT_ABORT_1`` then fail, as they must). The tests are
not in the known failures list.

On the same RTL the reset tests soft_reset, dl_soft_reset, cov_reset_sweep,
reset_mid, arb_drain_reset, ul_abort and dl_abort pass with the changed
model at 8 x 4, and all but arb_drain_reset, which runs at 8 x 4 only, at
full size as well. None of them resets a tenant whose packet is complete
and not yet sent, so the rule does not change their outcome. The tests
that use the changed model interfaces (cfg_llr_scale_job, cfg_dl_gain_job,
cfg_strobe_edge, cfg_commit_batch, dl_layers) pass at both sizes, as do
``make test-model``, ``make test-mtr_demap`` and ``make test-mtr_dlout``.
The unit testbenches mark a job start where their own stimulus begins a
job.

On the current RTL dl_power_wrap passes at both sizes. On antenna 0 B
reports 155,506 at full size and 699,833 at 8 x 4, and with A's partial
sum of 48 vectors carried in it would report 226,169 and 1,247,759, and
every other antenna would differ as well.
dl_fault_scale and dl_fault_scale_first pass at both sizes. On the RTL
that took every header of kind MMSE as an UL header, dl_fault_scale failed
at both sizes: U's packet differed from beat 54 on, the first LLR of its
second batch, and took 0x1A0 from there.

Soft reset against a moved partition, busy egress and other tenants' closes
---------------------------------------------------------------------------

Two cases of the review of the changed plan are driven at the ports. The
outcome of the reset tenant's packet comes from ``ul_soft_reset``. Whether
the packet was complete at the reset is not visible at the ports, so the
tests take it from the tenant's completion entry and check that ``llr_m``
carries the model's packet for that entry: the whole packet with its own
status, or the beats presented up to the reset cycle and one RESET beat, or
nothing.

A disabled tenant whose egress still holds beats of it keeps its egress
partition in the overlap rule of the host page, with its ``EGR_BASE``,
``EGR_SIZE`` and ``RATE`` locked, until its last beat has left (registers
section, host page). ``reset_kept_partition`` and ``egress_busy_unlock``
check this rule at the ports:

* Every host write is judged by the model. A register write must be taken
  or refused as ``host_reg_locked`` has it, and a ``TEN_EN`` or
  ``SYM_CYCLES`` write as ``host_check`` has it. A refusal must give
  ``pslverr``, HOST_IRQ_STATUS bit 1 and one ``EL_CONFIG`` entry, and leave
  the register as it was.
* ``TEN_STATUS`` is compared with the model's ``ten_status`` after every
  step, and read back to back while the tenant's last beats leave. A read
  returns the bits of its setup cycle, and the host page sees the egress two
  cycles late, so a read whose first access cycle comes up to two cycles
  after the handshake of the tenant's last beat must show the tenant busy
  and a later one must not. The read after the last beat starts so that its
  first access cycle is the last that must show the tenant
  (``reset_kept_partition``) or the first that must not
  (``egress_busy_unlock``).

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - what it covers
   * - reset_kept_partition
     - 217
     - tenants 0 (A) and 1 (B), egress partitions of 300 beats at 0 and
       2,048, only A enabled. A's two UL jobs of 24 vectors (256-QAM and
       64-QAM) end OK with ``llr_m_tready`` low, so both packets wait whole
       in A's partition and A's first beat is held on ``llr_m``. A is soft
       reset, which keeps both, and disabled, so ``TEN_STATUS`` shows it
       busy and not counted. A's ``EGR_BASE`` must refuse a write and its
       RSV take one. B, not counted, takes A's range in its ``EGR_BASE``,
       and B's enable there must be refused. Then ``llr_m_tready`` rises,
       A's packets must leave as ``ul_soft_reset`` keeps them and A's busy
       bit must fall, and B is enabled on the range and runs one EST job and
       two UL jobs of the same sizes against the model
   * - egress_busy_unlock
     - 230
     - four tenants. T (tenant 2) runs one EST and two UL jobs of 24
       vectors beside U (tenant 0) with no credits on ``llr_m``, so both of
       T's packets close whole in its partition. T is disabled with its
       jobs ended. Its RSV and ``CMEM_LIMIT`` must take writes and its
       ``EGR_BASE``, ``EGR_SIZE`` and ``RATE`` refuse them, V's enable on a
       range that overlaps T's egress must be refused, a ``SYM_CYCLES``
       that holds U's reservation but not T's as well must be taken, and C,
       on partitions of its own, must be enabled with an RSV that fits
       beside U only without T's. The model must refuse the last two with T
       counted. Once T's consumer grants credits, T's packets must match
       the model and its busy bit fall, T's egress writes and V's enable
       must be taken, and V runs a job on the range that T left
   * - reset_close_contention
     - 218
     - four tenants, one MMSE bank of 2 PRBs and one UL job of 24 vectors
       each, every run from ``rst_n`` with the same stimulus. A short job
       sends 12 vectors and later a 13th with TLAST, so a term closes its
       packet with LENGTH, and a full job closes with its last vector. In the
       first phase T (tenant 3, ``+reset_tenant``) is full and the other
       three are short, in the second T is short and the others are full. In
       each phase a run with the short TLAST beats late gives the TLAST
       beats, eleven late runs with the ``TEN_RST`` pready 10 to 0 cycles
       before T's TLAST beat give the first pready p that keeps T's packet,
       the same eleven with the other tenants idle give it for T alone,
       and 13 positions of the short TLAST beats move the term closes across
       the vector close of the other side, each with the pready from p - 1 to
       p + 2 (shifted with T's short beat in the second phase). In every run
       T's entry and packet must agree as above, and the others' packets and
       entries must be the model's. Outcomes other than in the late runs at
       the same pready are printed and do not fail, because the interface
       specification decides the outcome by the cycle of T's close report,
       which no port shows

Vector closes of two tenants cannot meet in one cycle, because the demapper
delivers one vector per cycle, so the case of the review (same job sizes,
vectors in lockstep) needs a term close. We ran it first in that form, with
the reset swept against T's TLAST beat. The TLAST beats of the four tenants
left 18 to 30 cycles apart, and the last reset that kept T's packet moved
from 6 to 15 cycles before that beat, because T's beats then waited behind
the other tenants' beats on ``llr_m``.

Results on the current RTL (``make top-small-run-<test>``,
``make top-run-<test>``):

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - reset_kept_partition
     - passes at both sizes. On the host page that counted a tenant only
       while it was enabled or live, the enable of the other tenant on the
       range was accepted and every beat of the two kept packets (63 beats)
       left with the LLRs of that tenant's packets
   * - egress_busy_unlock
     - passes at both sizes
   * - reset_close_contention
     - passes at 8 x 4 in 2.2 minutes. With T full its TLAST beat leaves 210
       cycles after the start and the packet is kept from a pready 6 cycles
       before it. With T short its packet is kept from 3 cycles before its
       TLAST beat. Both are the same with the other tenants idle. In all 104
       runs with meeting closes the outcome is the one of the late runs,
       also with T as tenant 0 in both phases and as tenant 1 in the first.
       Where the closes met, another tenant's TLAST beat left up to 6 cycles
       later than one step of its short beat accounts for, and T's outcome
       did not change. The test does not run at full size, because it shows
       no other outcome at 8 x 4

The unit testbenches and bound checkers of ``mtr_io`` and ``mtr_csr`` check
the busy bit and the host rule at the unit ports:

* ``mtr_io`` (``make test-mtr_io``): the registered busy bit of every tenant
  is compared with the scoreboard in every cycle. A directed phase holds a
  closed packet of tenant 3 under TREADY low and no credits, disables and
  soft resets the tenant, and requires the bit high until the handshake of
  the packet's last beat and low from the cycle after. A packet cut on
  ``llr_m`` by a soft reset then keeps the bit high, with the partition
  empty, until its RESET beat has transferred. Another phase cuts a packet
  of tenant 1 after two beats with no credits left, and before any credit
  returns a second soft reset follows the first, or a second and a third,
  or a second pulse comes while the first lasts, or a packet opened in the
  first cycle after the reset closes before the second reset and another is
  written after it. Credits, two more than the expected beats, must then
  release exactly one RESET beat ahead of those packets, and the next
  packet must leave without one. A second egress share run disables the
  slow tenant once its packet has closed, and its waiting beats must still
  compete at its weight. The checker asserts that the bit covers a closed
  packet whose last beat has not left, a presented beat, an open packet and
  kept beats, that an idle tenant without the bit is parked at its base with
  an empty partition, that a RESET beat on ``llr_m`` closes a packet begun
  there (``a_reset_beat_cuts_packet``), and that the owed flag plus the
  RESET beats chosen and not yet transferred never exceed one per tenant
  (``a_reset_beat_owed_once``).
* ``mtr_csr`` (``make test-mtr_csr``): a tenant at RSV 5,700 with its egress
  busy is disabled beside another at 5,700. Its ``EGR_BASE``, ``EGR_SIZE``
  and ``RATE`` must refuse writes while its ``CMEM_BASE`` and RSV take
  them, a third tenant at RSV 5,700 must be enabled beside the second, and
  then refused on the busy egress range but accepted on the busy tenant's
  coefficient memory and rings. ``TEN_STATUS`` is read after every step,
  including the read whose setup cycle meets the fall of the bit, and the
  random host traffic drives the busy bits as well. The checker asserts the
  counted set, the lock of every host word of a counted tenant and of the
  three egress words of a busy one and of no other word
  (``a_counted_locks``, ``a_busy_locks``, ``a_lock_only_held``), the
  ``TEN_STATUS`` read (``a_status_read``), and the host rules with busy
  tenants in the egress overlap.

Scheduler accounting tests
--------------------------

A batch costs the array cycles it can hold, max(v, SPAN) plus its tile ops,
in admission and in the deficit. These tests check that rule and what
follows from it at the ports (``dv/top/tb_tests_sched.cpp``, the isolation
mix in ``dv/top/tb_tests_multi.cpp``). Expected packets and entries come
from the model as in every top-level test, push codes from
``validate_push`` and costs from ``job_cost`` and ``batch_cost``.

Two probes give the harness what the ports do not show. ``dv/top/tb_probe.sv``
is bound to ``mtr_sched`` in the top-level builds only and reports every
change of ``io_sch_avail`` and ``io_sch_lavail``, the ring occupancy that the
scheduler is given. The scheduler checker calls ``mtr_sched_choice`` on every
choice (tenant, class, cost and the deficit before it) in builds that define
``MTR_CHOICE_HOOK``, which the top-level builds do.

.. list-table::
   :header-rows: 1

   * - test
     - tenants
     - what it covers
   * - late_refusal
     - 1
     - an EST push that passes the group budget and is refused with
       ``VE_QFULL``, then one refused with ``VE_CQ_ROOM``; after each, a push
       of the whole budget for the same slot is admitted and one more group
       is refused with ``VE_FBUDGET``
   * - sched_flood
     - 2
     - A on 2-PRB groups with two 1-PRB jobs and three jobs that start on
       an odd PRB (a 12-vector batch, then 24-vector batches) per symbol,
       every batch costing SPAN, filling its reservation to less than one
       batch, and one more 1-PRB job refused with ``VE_ADMIT``. B runs one
       job per symbol at its reservation. B's charge in every interval, read
       from ``STATUS`` just before the strobe, must equal the model's job
       cost, and every B batch must meet its latency bound
   * - mix4
     - 4
     - 100 + 40 + 40 + 20 MHz at 256-QAM over whole carriers every symbol,
       MMSE on three and ADMM at K = 3 on the 20 MHz tenant, arrivals at
       each tenant's peak rate, 10% TREADY low. The quanta are 2, 1, 1
       and 1. ``BACKLOG_CYCLES`` is the largest W_T + TURN with the tile ops
       of the ADMM tenant, plus the backlog those tile ops add to the
       100 MHz tenant over the ADMM tenant's batches, and every ring
       partition is the host page's smallest for it. No drop, abort or
       deadline miss, every packet exact, ADMM results inside the box, and
       every tenant's peak ring occupancy within its bound
       B_T = 2 x 48 + r_T (W_T + TURN) + 48 plus that backlog
   * - isolation_mix
     - 4
     - the isolation scenarios with B as a 100 MHz carrier, A at 40 MHz, and
       steady 40 MHz MMSE and 20 MHz ADMM tenants that must stay exact; the
       latency bound of B allows the tile ops of the ADMM tenant
   * - isolation_admm_load
     - 4
     - the 100 MHz tenant (MMSE, 256-QAM, whole carrier) beside a 40 MHz
       AUTO tenant and a 40 MHz ADMM tenant on 72 PRBs and a 20 MHz AUTO
       tenant over its carrier, all at K = 8, AUTO with ADMM for three
       quarters of the groups. Reservations equal the job costs, arrivals
       at each tenant's peak rate, 10% TREADY low. ``BACKLOG_CYCLES`` is
       (2 + Q) TURN + TILE_MAX (2 n + Q), the window with the tile ops of the
       wait bound, and the fast tenant's ring is the host page's smallest
       for it (715). The enable must be accepted. No OVERFLOW or DEADLINE
       entry, counter or error-log entry for any tenant, every packet and
       entry exact, AUTO counts as modelled, and the fast tenant's ring peak
       within B_T = 2 x 48 + r_T (W_T + TURN) + 48 with
       A = TILE_MAX (2 TEN + sum of Q_u) and no growth term (669)
   * - isolation_admm_fast
     - 4
     - the same with the 20 MHz tenant on MMSE. An MMSE batch between two
       ADMM batches lets both into one round, because an ADMM prefetch
       waits for a free tile shadow set and for the first tile op of its
       own tenant's ADMM batch before it, so the fast tenant's round is
       longest here
   * - isolation_admm
     - 4
     - the isolation scenarios with B as the 100 MHz MMSE tenant and A
       (40 MHz, ADMM), C (40 MHz, AUTO) and D (20 MHz, ADMM) at K = 8,
       rings and ``BACKLOG_CYCLES`` as in ``isolation_admm_load``. At the
       layout size B's carrier is 48 PRBs (the coefficient memory of that
       build), so B's whole job fits its ring, and only the full-size
       scenarios can overflow it
   * - reserved_wait
     - 4
     - the test of the review section, now also with the class of every
       choice from the checker's hook: its cost must be
       the model's cost of the tenant's next batch, the deficit must be the
       reservation less the reserved charges since the last strobe, the
       class reserved exactly when the deficit covers the cost, every batch
       of tenants 1 to 3 reserved and tenant 0 in both classes

At 8 antennas and 4 layers a tile op carries two vectors, and the scheduler
unit test checks the charge there: its own cost rule takes the tile term
K max(v / ``TILES``, ``TILE_RT``), a 2-PRB ADMM job at K = 8 must be
refused one cycle above R_T and admitted at R_T, and after one 48-vector
ADMM batch at K = 8 alone in its interval the deficit must be R_T less 240
(48 + 192). With the old charge of K v / 4 the RTL admitted the job above
R_T and left a deficit of 396 instead of 300. At both sizes the test also
pushes a bank of 45 2-PRB groups at K = 8 against R_T = 4,000, which must
be refused (6,123 at the full size), and then one of 29 groups (3,963),
which must be admitted. With the tile term K v / ``TILES`` the full-size
RTL admitted the first push and refused the second, and the 2-PRB job
above R_T was admitted there too. The model self-test checks the layout-size costs (a full ADMM batch
at K = 8 at 240, an ADMM carrier at K = 3 at 8,288 with its drain term of
96 beside an MMSE carrier at 3,278, X of 1,632 with ADMM load).

With this charge an ADMM carrier at K = 3 beside an MMSE carrier no longer
fits a symbol at the layout size (11,566 cycles with the drain term). The carrier case of the
scheduler unit test therefore uses 264-PRB carriers there (7,920 and 3,168
cycles), and still refuses a second ADMM carrier. The requirement figure is
stated at full size, where the carriers keep 273 PRBs.

The scheduler unit test also has a case of DL receives ended by the layer
ingress with LENGTH and with OVERFLOW before a batch is complete: each job
gets its term and entry with that status, its vectors are skipped, none of
its ops issues, and the next DL job of the tenant runs in full. Writing it
showed that the testbench packed ``io_sch_lavail`` in 10-bit fields instead
of ``LING_AW`` + 1 = 12 bits, so every tenant's layer count but tenant 0's
was wrong. The fields now follow the port.

Another case commits a shorter UL deadline and a longer DL lead at a slot
strobe. Tenant 0 has an UL job bound before the strobe, one pushed in the
strobe cycle and one pushed after it, tenant 3 a DL job held at the head by
a full DL FIFO, and tenant 1 an UL job under its own deadline. None gets a
vector, and each completion must come within 25 cycles of the deadline
computed from the values its job was pushed with. The case fails on the RTL
that read both registers in every cycle.

The AUTO budget chain case drives the three jobs of the example in the
scheduling section on tenant 2. V (AUTO UL, b* 5) waits at the head for
egress room with E (AUTO EST, own budget 30) behind it, and the room is
given so that V leaves the queue two cycles after U (AUTO UL, own budget 5)
is pushed. E then claims as early as its request is allowed (nine cycles
after U's push), and U binds E's bank. The case checks these cycles, that
E shows the effective budget 30 that the revised rule gives, and, through
``a_auto_bank_covered``, that U's b* covers E's bank. On the RTL of the
earlier rule E showed 5 and the case failed on that check. With the
activation hold removed from that RTL, E claimed six cycles after U's push
with 30 and ``a_auto_bank_covered`` fired.

Where these tests run:

* ``make test`` runs ``late_refusal``, ``sched_flood``, ``mix4`` (three
  symbols), ``isolation_mix`` (one scenario) and ``isolation_admm_load`` at
  both sizes, and
  ``ISOLATION_MIX_SCENARIOS`` (10) more scenarios of the mix at the layout
  size beside the isolation scenarios.
* ``make test-mix4-slot`` runs ``mix4`` over a whole slot of 14 symbols at
  full size.
* ``make test-isolation`` runs 100 scenarios of the mix at the layout size,
  seeds 2000 to 2099, beside the 200 two-tenant scenarios.
* ``make test`` runs ``isolation_admm_load`` and ``isolation_admm_fast``
  (three symbols) and ``isolation_admm`` (one scenario) at both sizes, and
  ``ISOLATION_ADMM_SCENARIOS`` (10) scenarios from seed 3000 at the layout
  size. ``make test-isolation`` runs 100 of them (seeds 3000 to 3099), and
  ``make test-isolation-admm-slot`` runs both load tests over a whole slot
  of 14 symbols at full size.

Results on the RTL of the turn-quanta change, one process per test, on the
shared 8-core machine:

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - result
     - make target
   * - late_refusal
     - 176
     - pass at both sizes, four refusals, each followed by the admission
       of a whole budget
     - ``make test``
   * - sched_flood
     - 177
     - pass at both sizes (28 s at full size). B charged 3,303 of its 3,323
       in each of three intervals, the model's job cost (768 of 788 at the
       layout size), A's job past its reservation refused, smallest
       margin of a B batch to its latency bound 288 cycles
     - ``make test``
   * - mix4, 3 symbols
     - 178
     - known failure (23 s at full size): only the formal round-robin
       property fires. Every packet exact, no drop or miss, last LLR 10,967
       to 10,988 cycles after the first subcarrier, ring peaks 156, 81, 89
       and 51 against partitions of 405, 220, 220 and 158 and bounds of
       453, 214, 214 and 179 (``BACKLOG_CYCLES`` 790)
     - ``make test``
   * - mix4, 14 symbols
     - 178
     - known failure for the same property (84 s). Last LLR 10,958 to
       11,058 cycles after the first subcarrier, ring peak of the 100 MHz
       tenant 184 of 405 (bound 453), the others as above
     - ``make test-mix4-slot``
   * - isolation_mix
     - 179, 2000 to 2009
     - known failure for the same property at both sizes. Built without
       the formal checkers, the ten layout-size scenarios from seed 2000
       pass with B identical to B alone
     - ``make test``, ``make test-isolation``
   * - isolation_admm_load
     - 185
     - known failure at both sizes, run on the RTL with the tile-op charge
       at K v / ``TILES``. The host page
       accepts the mix. At full size the 40 MHz tenant 2 and the 20 MHz
       tenant 3 end their jobs with OVERFLOW (ring peaks 149 of 149 and 123
       of 123), at the layout size tenant 2 (149 of 149). The 100 MHz
       tenant stays exact with ring peaks of 112 and 182 of 228
       (``BACKLOG_CYCLES`` 336)
     - ``make test``
   * - reserved_wait
     - 156
     - pass at both sizes. At full size tenant 0 has 98 reserved and 46
       slack batches and tenants 1 to 3 have 18 reserved batches each,
       every cost and deficit as modelled
     - ``make test``

Results of the ADMM-load tests on the RTL before the host-page change
that counts tile ops, one process per test on the shared machine:

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - result
     - make target
   * - isolation_admm_load, 3 symbols
     - 185
     - fails at full size. The enable is accepted. Tenants 0 (AUTO) and 3
       (AUTO) end every job with OVERFLOW (ring peaks 533 of 533 and 266 of
       266), the fast tenant stays exact with a ring peak of 113 (bound
       669), no DEADLINE. It passed at the layout size (fast tenant peak
       190) before the tile-op charge at 8 x 4 became K v / 2. Since then
       the host page refuses the mix at enable at that size
     - ``make test``
   * - isolation_admm_load, 14 symbols
     - 185
     - fails, 14 OVERFLOW aborts each on tenants 0 and 3, fast tenant peak
       113, no DEADLINE
     - ``make test-isolation-admm-slot``
   * - isolation_admm_fast, 3 symbols
     - 187
     - fails at full size. The fast tenant ends every job with OVERFLOW,
       its ring peak reaches the partition of 715 (bound 669), no
       DEADLINE, the other tenants exact (tenant 0 peak 436 of 533).
       At the layout size it passed (fast tenant peak 288) before the
       tile-op charge change and is refused at enable since
     - ``make test``
   * - isolation_admm_fast, 14 symbols
     - 187
     - fails, 14 OVERFLOW aborts of the fast tenant, ring peak 715 of 715
       (bound 669), no DEADLINE, the other tenants exact. Both slot runs
       took 9.0 minutes of wall time together
     - ``make test-isolation-admm-slot``
   * - isolation_admm
     - 186, 3000 to 3099
     - pass at full size (seed 186, 102 s) and in all 100 seeds at the
       layout size (93 to 161 s per ten), B identical to B alone, no
       deadline miss, smallest margin to the latency bound 1,122 cycles.
       These scenarios do not overflow B's ring on this RTL, because the
       20 MHz tenant runs ADMM (see below). Since the tile-op charge at
       8 x 4 became K v / 2, the layout-size scenarios are refused at
       enable and are known failures
     - ``make test``, ``make test-isolation``

With the 20 MHz tenant on ADMM as well (a first version of
``isolation_admm_load``, run with one tile shadow set) the fast tenant's
ring peak was 97, because an ADMM prefetch then waited for the first tile
op of the ADMM batch before it, so at most one ADMM batch of the slower
tenants fitted between two turns of the fast tenant. An MMSE batch between two ADMM batches removes that wait,
which is why ``isolation_admm_fast`` is the worst case for the fast tenant
that we found. The OVERFLOW aborts of ``isolation_admm_load`` are on the
AUTO tenants themselves. Their round condition does not hold with their
own and the other tenants' tile ops either.

A first version of ``sched_flood`` sent A's jobs back to back and lost the
vectors of a job that was not yet bound, because a tenant has at most two
UL jobs active. The harness now starts a job's vectors once the packet of
the job two places ahead has arrived. On the RTL before the cost change the
test fails as it should: the job past A's reservation is admitted.

The isolation scenarios and ``dl_stall_ul`` now check the 25-cycle result
latency instead of the earlier 64-cycle allowance. All 200 layout-size
scenarios of ``make test-isolation`` (seeds 1000 to 1199) pass with a
smallest margin of 123 cycles, run on the RTL before the last host-page
change, which does not touch the scheduler. The tests ``charge_ul_dl`` and
``admm_bundle2_k8`` had plans that only the old batch cost met (a 2-PRB job
in the last 32 cycles of a reservation, 130 ADMM batches of 2 PRBs over a
symbol). Their plans now follow the new cost, and both pass at both
sizes.

Strobe during admission
-----------------------

A push is checked against the charge of the interval of its
``csr_sch_push_valid`` cycle, and that charge must hold every job admitted
to the interval before it. The scheduler reads the charge in the third
stage of admission, three cycles after the push cycle, and writes the new
sum in the ``push_done`` cycle. A ``sym_stb`` can end the push's interval
in between, and a DL job of the next symbol at a lead of a whole symbol is
charged to the interval that the last strobe ended.

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - what it covers
   * - ``strobe_charge`` case of the scheduler unit test
     - 23 (full size), 24 (8 x 4)
     - 40 trials, each with ``sym_stb`` 2 cycles before to 7 cycles after
       the push cycle, for four jobs: UL of the push symbol, DL of the next
       symbol at a lead of 200 cycles, DL of the next symbol at a lead of a
       whole symbol, and UL of the next symbol. Each trial fills the job's
       interval from the interval before the push and sets R_T one cycle
       below the filled charge plus the job's cost. The verdict must match
       ``validate_push``, and after the strobe, wherever a push can still
       reach the interval, a probe must be refused at R_T equal to the
       charge plus its cost less one and admitted at R_T equal to that sum.
       Costs are checked against the testbench's own cost rule
   * - admit_strobe_charge
     - 219
     - the same from the ports at R_T 400, 20 trials of a 1-PRB UL job of
       the push symbol and a 1-PRB DL job at a lead of a whole symbol, each
       over a full interval and refused by ``validate_push``. The strobe
       must fall in the cycle intended (the ``DESC2`` write takes nine
       access cycles), and a 1-PRB probe after the strobe, every
       ``EL_PUSH`` entry and the completions of the admitted fills are
       checked as well

Both fail at both sizes on the RTL that cleared the entry of the ending
interval at every strobe. The UL job of the push symbol and the DL job at
the short lead are admitted over their full interval when the strobe comes
0, 1 or 2 cycles after the push cycle. The DL job at a lead of a whole
symbol is admitted at every offset, because its interval's entry was
cleared by the strobe that ended it, and so is every probe that reaches
the interval before the current one. The unit case found 16 of 40 verdicts
and 18 of 64 probes wrong at each size, and ``admit_strobe_charge`` showed
the same until it stopped at 20 failures in its 17th trial. A strobe now
clears the entry of the interval that enters the admission window, and both
pass at both sizes.

On that RTL every case of the scheduler unit test passes at both sizes, as
do ``charge_ul_dl``, ``late_refusal``, ``cfg_strobe_edge``,
``cov_push_window``, ``desc_errors``, ``sched_flood``,
``admm_short_batch_cost``, ``auto_budget_lowered``, ``hold_order`` and the
``arb_*`` tests, each at the sizes it runs at in ``make test``, and the
five ``mtr_sched`` tasks of ``make formal``, whose tables grow from 4 to 8
entries per tenant at ``SYMS=1``.

Turn-credit arbiter tests
-------------------------

These tests check the arbiter that counts turns in array cycles and the
host page that goes with it (``dv/top/tb_tests_arb.cpp``). Configurations
come from the model's host check (``host_check``, ``ring_need``), bounds
from ``arb_wait_bound``, and packets and entries from the model as in every
top-level test. Besides the choice hook, a probe bound to ``mtr_top`` logs
every cycle with a full op (``sch_ap_op_valid``, with tenant and path from
``sch_ap_op_meta``), a tile op (``adm_ap_tile_valid``), a prefetch
(``sch_ap_pf_valid``) or a prefetch report (``ap_sch_pf_done`` with
``ap_sch_pf_kind``). The probe gives the idle array cycles and, for an
AUTO batch, whether its late tile-op charge is due.

The turn credit itself is not seen, so the tests check what the credit
rules allow. A tenant T chosen with a credit of at most Q_T and charged c
needs D round ends, D Q_T > c - Q_T, before it is eligible again. Each
round end needs a backlogged neighbour B to be ineligible and raises B by
Q_B, because B's debt is below Q_B. So B is charged at least
(D - 1) Q_B - (C_B - 1) between two choices of T. B's class is replayed
from its choices and the strobes, and a pair whose second choice is
reserved while B asks in the slack class is skipped, because T then
requests alone. On the batch arbiter T comes back after one turn of B, so
every debt check fails there.

One antenna port brings at most one vector per cycle, the rate at which the
array takes them, so a ring never fills while its tenant is served. The
backlogged neighbour's ring is filled first behind held ``llr_m`` credits
and a small egress partition (or held ``dl_ant_m`` TREADY for a DL
neighbour), and the credits are released before the small tenant starts.
The idle check allows what the specification allows: SPAN - v after a
batch of v < SPAN vectors and two cycles per strobe.

.. list-table::
   :header-rows: 1

   * - test
     - tenants
     - what it covers
   * - arb_rsv20
     - 1, then 3
     - A tenant at RSV 20 (39 at the full size, the least that admits a
       1-PRB job there), quantum one, alone with its rings at the model's
       smallest size and its jobs one per symbol, then with all its jobs
       at once beside two backlogged tenants. Every job exact, every batch
       chosen within ``arb_wait_bound``, the debt of SPAN - 1 after each
       batch, no idle array cycle beyond the allowance while the others
       are fed, and ``BACKLOG_CYCLES`` reads zero.
   * - arb_quantum_one
     - 2
     - RSV 48 (quantum one) with four one-batch 4-PRB jobs beside a
       backlogged MMSE tenant: no idle cycle beyond the allowance, the debt
       of 47 after each batch (47 round ends of B), waits within
       ``arb_wait_bound``.
   * - arb_debt
     - 2
     - ADMM at K = 8 (C_MAX per batch) at a quantum of 18 (30 at 8 x 4):
       the charge at the choice, the debt of about 8 round ends of B, box
       and LLRs, waits within ``arb_wait_bound`` from the lowest credit
       after the previous charge.
   * - arb_disable_live
     - 2
     - A 100 MHz tenant F at 256-QAM and 10% TREADY low, then the same
       beside D, which is disabled once its last vectors are in its ring.
       Writes of D's RSV and RATE are tried all the while and must be taken
       or refused as the model's lock has it (``pslverr``, HOST_IRQ_STATUS
       bit 1, ``EL_CONFIG`` with D in the tag): RSV opens with D's last
       completion entry, RATE only once D's last beat has also left on
       ``llr_m``. Each must be refused at least once and taken once. D's
       jobs end exactly, and F's packets equal F alone with no OVERFLOW.
   * - arb_enable_refused
     - 2
     - Enables that the model refuses for the sake of a tenant enabled
       earlier: B's quantum leaves A's rate without its share, and A's ring
       holds the bound for one tenant only. Also SYM_CYCLES below the
       reservations. Each is refused with ``pslverr``, HOST_IRQ_STATUS
       bit 1 and one ``EL_CONFIG`` entry (the written mask, or 0xFF), and
       every host register reads back unchanged. With A's ring for two
       tenants the same enable is accepted.
   * - arb_zf_boundary
     - 2
     - A ZF tenant with one-batch UL jobs of symbols 12 and 13 on its MMSE
       bank and DL jobs of symbols 0 and 1 of the next slot on its ZF bank,
       all ready at the strobe of symbol 13, beside a backlogged tenant.
       UL and DL batches alternate (paths of the probe's ops), both
       outputs exact, and one credit: at a quantum of 3 every batch, UL or
       DL, leaves 15 round ends of debt.
   * - arb_auto_late
     - 2
     - AUTO at K = 8 with every group ADMM at a quantum of 18 (30) beside a
       backlogged DL tenant, whose ops leave the demapper to the AUTO
       drain. Each batch is charged max(v, SPAN) at its choice, which
       already passes the turn on, and its tile ops at the ADMM report.
       The debt follows both charges.
   * - arb_strobe_choice
     - 2
     - The cycle of a reserved choice is learnt in a first run, and a
       strobe is placed on it in a second run with the same stimulus. The
       next choice of the tenant sees its whole reservation (the strobe
       dropped the deficit charge), the debt of its credit stands, and
       its LLRs are the same in both runs.
   * - arb_shift_ring
     - 4
     - Full 50 + 40 + 30 + 20 MHz MMSE carriers at RSV 1,632, 1,312, 992
       and 736 (quanta 51, 41, 31 and 23, the last one short), in
       ``dv/top/tb_tests_ring.cpp``. The host page must refuse the short
       quantum at RATE 21 (only the single share check passes) and a ring
       one entry short, and then accept the mix with every ring at
       ``ring_need``, read back. Each tenant pushes one whole symbol of its
       carrier (133, 106, 78 or 51 PRBs at 256-QAM) every symbol, and every
       push must be admitted. At 8 x 4, where cmem holds a bank of 32 PRBs
       or fewer per tenant, a symbol is 5, 4, 4 and 4 jobs on one bank, so
       the descriptor queue of 16 holds no more than 3 symbols there. The
       test runs 3 symbols at both sizes. Arrivals come at the tenant's RATE in bursts of
       up to 48 vectors, with 10% TREADY low. No OVERFLOW or DEADLINE,
       every LLR exact, every antenna ring peak within
       ``ring_peak_bound``.

Results on main with the scheduler of the turn credits, against the
RTL before it (batch arbiter and old host page) in the last column:

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - full size
     - 8 x 4
     - batch arbiter, both sizes
   * - arb_rsv20
     - 190
     - pass, 42 idle of 56 allowed, one debt pair, longest wait 10,353
       beside B and C
     - pass, 6 idle of 8 allowed, two debt pairs, longest wait 1,406
     - fail: the ring of 200 entries refused at enable, 0x028 reads back
   * - arb_quantum_one
     - 191
     - pass, smallest debt margin 154 cycles of B, wait margin 378
     - pass, margin 109, wait margin 438
     - fail: S chosen again after 48 to 3,399 cycles of B (5,828 and
       2,867 needed)
   * - arb_debt
     - 192
     - pass, margin 132, wait margin 762
     - pass, margin 93, wait margin 1,206
     - fail: S chosen again after one or two batches of B (828 and 387
       needed)
   * - arb_disable_live
     - 193
     - pass (current RTL), D's RSV refused twice while D is live, 101
       tries between its last entry and its last beat take RSV and refuse
       RATE, RATE taken after the last beat, F identical to F alone
     - pass (current RTL), RSV refused twice, 5 tries take RSV and refuse
       RATE
     - fail: D's RSV written while D had a job running
   * - arb_enable_refused
     - 194
     - pass
     - pass
     - fail: both enables accepted, 0x028 reads back
   * - arb_zf_boundary
     - 195
     - pass, UL and DL alternate, 3 pairs
     - pass, 3 pairs
     - fail: Z chosen again after one batch of B (1,828 and 883 needed)
   * - arb_auto_late
     - 196
     - pass, margin 180
     - pass, margin 93
     - fail: S chosen again after two batches of B (828 and 387 needed)
   * - arb_strobe_choice
     - 197
     - pass, margin 140
     - pass, margin 125
     - fail: S chosen again after one batch of B (1,828 and 883 needed)
   * - arb_shift_ring
     - 198
     - known failure: RATE 21 at the short quantum accepted. The rest
       passes: 12 packets and 1,695,744 LLRs exact, ring peaks 96, 96, 96
       and 61 against 445, 397, 348 and 298. Pass with the host page's
       doubled share check, which is not on this tree.
     - known failure as at full size. The rest passes: 51 packets and
       423,936 LLRs, ring peaks 95, 96, 96 and 50 against 613, 532, 450
       and 365. Pass with the doubled share check.
     - not run

``arb_disable_live`` first failed at both sizes. After ``TEN_EN`` cleared
D's bit, D finished the batch it was issuing and was never chosen again,
because ``mtr_io`` held a disabled tenant's rings and egress empty as in a
soft reset, so D's remaining vectors and its open packet were gone. Its
last job got no packet and no entry, not even DEADLINE, and D stayed
counted and locked. ``mtr_io`` now holds a tenant only while it is neither
enabled nor live, and three assertions of its checker (ring entries and
open packets of a counted tenant leave only by pops, skips and closes) fire
on the old hold in the ``mtr_io`` unit test and in
``top_small/arb_disable_live``.

Drain-turn tests
----------------

These tests check the drain turns of the scheduling specification
(``dv/top/tb_tests_drain.cpp``, and ``arb_auto_late_mmse`` beside
``arb_auto_late``). A probe bound to ``mtr_admm`` logs every batch start
(``sch_adm_start_*``), tile op (``adm_ap_tile_valid`` with its first flag),
iteration pulse (``adm_csr_cnt_iter``), final vector (``adm_dm_valid`` with
``adm_dm_meta``) and ``csr_ten_rst``, and one bound to ``mtr_demap`` every
demapped ADMM vector on ``dm_io_valid``. Batches iterate one at a time in
start order, so a tile op with the first flag begins the next started
batch, and a tenant's batches drain in its own start order. A batch whose
tile ops, iteration pulses or final vectors do not add up fails the test.

* The drain wait of a batch runs from its last tile op to its last vector
  on ``dm_io_valid``, against the model's ``drain_wait_bound`` with the
  counted quanta. The end of an ADMM job runs from its last tile op to its
  last vector on ``dm_io_valid``, against ``job_end_drain_bound``.
* A drain turn is a choice that the choice hook marks as one, and it
  counts against the job of the tenant's oldest batch that has finished
  iterating and not yet drained.
* Ring peaks of ADMM and AUTO tenants are checked against the bound of the
  model's ``drain_ring_load``.

The MMSE tenant B of the backlog tests runs jobs that its reservation
admits in every interval (the model's admission charge of each interval is
printed), at the RATE that the share check allows beside the others. Its
antenna ring fills behind held ``llr_m`` credits, then its vectors arrive at
that rate. Each test prints how long B keeps two batches in its ring and
fails when that is not longer than the bound it checks, because the case
then shows nothing.

.. list-table::
   :header-rows: 1

   * - test
     - size
     - what it covers
   * - arb_auto_drain
     - both
     - AUTO A at K = 8 with every group ADMM, three one-batch jobs after
       the release of B's credits (symbol of 11,400 cycles, B seven jobs of
       112 PRBs per symbol at 8 x 4, three of 263 at full size). Every drain
       wait of A within the bound, A's and B's LLRs exact, no abort, A's
       ring peak within its bound
   * - arb_auto_late_mmse
     - 8 x 4
     - arb_auto_late with B running MMSE jobs from its backlog: the debt
       pairs of the late AUTO charge, and S's drain waits within the bound
   * - arb_drain_job_end
     - full
     - ADMM A at K = 1 on 5-PRB jobs (batches of 48 and 12), so both slots
       drain when the job's last tile op issues. The job's last vector
       within ``job_end_drain_bound``. At 8 x 4 two drain turns allow more
       than B's backlog can last in 2,048 ring entries and 16 queued jobs
   * - arb_drain_reset
     - 8 x 4
     - A as in arb_auto_drain. A learning run finds A's first drain turn,
       a run with an early reset measures the cycles from the
       ``HOST_TEN_RST`` write to ``csr_ten_rst``, and two runs place the
       pulse on the middle final vector of that turn and on its choice. No
       final vector of A after the cycle that follows the pulse, then a new
       bank and a new AUTO job of A in the next slot beside B's backlog,
       which must take a drain turn and match the model. B's packets equal
       B alone in every run
   * - arb_drain_egress
     - 8 x 4
     - ADMM T at K = 2 on eight one-batch 256-QAM jobs beside B at 256-QAM
       loading ``llr_m``, 10% TREADY low. A turn counts as an egress turn
       when T held fewer than two ADMM slots and its next batch's vectors
       were in its ring. At a 152-beat partition no egress turn, at 100
       beats at least one, and every job drains exactly
   * - arb_admm_cover
     - 8 x 4
     - ADMM T at K = 3 beside ADMM U at K = 8 (the layout size's 40 MHz
       tenant) and MMSE M with a full ring. At most two drain turns per job
       of T, no abort, T's packets the same as T alone
   * - isolation_drain
     - 8 x 4
     - seeded scenarios of AUTO A and ADMM C (K, PRBs and job spacing
       drawn, vectors at the RATE the share check allows) beside B's
       backlog of drawn size, run with and without B. A's
       and C's packets the same in both, no abort, drain waits and ring
       peaks within the model's bounds. ``make test-isolation`` runs 40
       scenarios from seed 4000, ``make test`` 4

Existing tests with ADMM or AUTO tenants now check their ring peaks
against ``drain_ring_load``: ``mix4``, ``isolation_admm_load`` and
``isolation_admm_fast`` (every tenant), ``four_tenants_admm`` and
``admm_mmse_mix`` (the ADMM tenant, the others printed) and
``isolation_admm`` (the steady ADMM and AUTO tenants, with the smallest
margin over the scenarios printed).

Results at the design before the drain turns, and with the drain-turn
scheduler merged. Bounds come from the model, in the first two columns from
its state before the drain term of admission was final, which put the
bounds up to 90 cycles higher.

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - before, 8 x 4
     - before, full size
     - with drain turns
   * - arb_auto_drain
     - 198
     - fails: drain wait 8,120 cycles, bound 4,203
     - fails: 8,900, bound 2,365
     - pass: 1,256 of 4,158 at 8 x 4, 632 of 2,320 at full size, ring peak
       48 of 268 and 245
   * - arb_auto_late_mmse
     - 199
     - fails: drain wait 7,160, bound 3,702, no debt pair
     - not run
     - pass: 584 of 3,657, four debt pairs
   * - arb_drain_job_end
     - 203
     - not run
     - fails: job end 8,189 cycles, bound 4,680
     - pass: 341 of 4,590, all three jobs end with both slots draining
   * - arb_drain_reset
     - 202
     - fails: no drain turn of A to place the reset in
     - not run
     - pass: pulses at the turn's middle vector and at its choice, two
       drain turns of A in the next slot each time
   * - arb_drain_egress
     - 201
     - fails at 100 beats: no drain turn
     - not run
     - pass: 152 beats 7 turns and none for egress, 100 beats 8 turns and
       one for egress
   * - arb_admm_cover
     - 200
     - pass: no drain turn
     - not run
     - pass: one drain turn of T beside U and M, at most one per job
   * - isolation_drain
     - 4000
     - not run in this form
     - not run
     - pass, 40 scenarios, smallest drain margin 4,378 cycles, smallest
       ring margin 179 entries

With the drain turns merged we ran the whole top-level list at both sizes.
Besides ``arb_shift_ring`` (a known failure of the host page at 8 x 4,
which fails at full size too), three existing tests fail there:

* ``cfg_commit_auto`` (both sizes): ``a_drain_counted`` fired. The AUTO
  bank is built at an ADMM budget of 3, and the UL jobs are pushed after a
  commit that lowers it to 1, so their drain term counted one ADMM group of
  48 vectors while each job drains three. It passes since AUTO jobs are
  costed with the budget of the banks they may bind (tile term and AUTO
  budget tests).
* ``four_tenants_admm`` at full size and ``isolation_admm_load`` at 8 x 4:
  the drain term and the share check at twice the rate of a short quantum
  raise the reservations above ``SYM_CYCLES``, so the model's host page
  refuses the settings.

Isolation tests on the turn credits
-----------------------------------

With turns counted in array cycles the host page has no ``BACKLOG_CYCLES``
window, and the isolation and mix tests take their settings from the
model's host page. Every bring-up of the top-level bench checks its
settings with ``host_check`` and fails when the model refuses them or when
``TEN_EN`` does not follow the model's verdict. RSV is raised to the least
value that ``share_rsv_min`` accepts, the tenant under test gets the
smallest rings that ``ring_need`` gives, and its ring peak is printed
against ``ring_peak_bound``.

* The other tenants of a mix get at least their smallest rings and share
  the rest of the 2,048 entries by rate. In the ADMM-load tests and the
  ADMM scenarios a tenant at ADMM or AUTO gets a ring that holds one of its
  jobs, because its own batches cost up to three array cycles per vector.
  To make that fit, the ADMM-load tests run the 40 + 40 + 20 MHz tenants on
  36, 36 and 32 PRBs.
* At 8 antennas and 4 layers four tenants at 100 + 40 + 40 + 20 MHz ask for
  more than 2,048 entries, so the layout-size forms of ``mix4``,
  ``isolation_mix``, ``isolation_admm`` and the ADMM-load tests run half the
  carriers at half the rates.
* The peaks of ADMM and AUTO tenants are checked against the model's
  bound with their own load, the drain term and the other tenants' tile
  ops (``drain_ring_load``, see the drain-turn tests), and those of MMSE
  tenants where they were checked before.
* Latency allowances come from ``arb_first_op_bound`` with the quanta of the
  enabled tenants.

Two tests were added:

.. list-table::
   :header-rows: 1

   * - test
     - tenants
     - what it covers
   * - dl_zf_beside_mmse
     - 2
     - B is a 100 MHz DL-only ZF carrier at RSV 4,600 with one DL job over
       the carrier per symbol, its layer vectors at its peak rate. A is a
       100 MHz MMSE carrier at the rest of the symbol whose credits are held
       until 1,000 of its vectors wait in its ring. A's backlog then drains
       while B streams. llr_m and dl_ant_m TREADY are low on 10% of cycles.
       B's DL packets must equal the model and B alone, with no drop or
       abort and its layer-ring peak within its bound, and every job of A
       must end
   * - egress_share
     - 2
     - two 100 MHz MMSE carriers at 16 layers and 256-QAM at their peak
       rate, egress partitions from the egress rule (1,754 beats each). A's
       consumer returns a credit at most every 8 cycles, so A's jobs end
       with OVERFLOW. B's packets and entries must equal the model and B
       alone, with no drop or abort

``make test`` runs both at full size only, and ``isolation_admm`` with two
scenarios. ``make test-isolation`` adds 20 full-size scenarios of the ADMM
mix (seeds 3500 to 3519, two per run).

Results on the RTL of the turn-credit arbiter and the new host page, one
process per test, at most two at a time on the shared machine:

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - result
     - make target
   * - isolation_admm_load, 3 and 14 symbols
     - 185
     - pass at both sizes. No OVERFLOW or DEADLINE on any tenant. Fast
       tenant ring peak 119 of 704 (bound 704) at full size, 112 of 600 at
       the layout size
     - ``make test``, ``make test-isolation-admm-slot``
   * - isolation_admm_fast, 3 and 14 symbols
     - 187
     - pass at both sizes. Fast tenant ring peak 179 of 692 (bound 692), 112
       of 595 at the layout size. On the earlier arbiter with the new host
       page the fast tenant overflowed its ring (692 of 692)
     - ``make test``, ``make test-isolation-admm-slot``
   * - isolation_admm
     - 186, 3000 to 3099, 3500 to 3519
     - pass in every scenario at both sizes, B identical to B alone, no
       deadline miss. Smallest margin to the latency bound 2,434 cycles at
       full size
     - ``make test``, ``make test-isolation``
   * - isolation, isolation_mix
     - 140, 179, 1000 to 1199, 2000 to 2099
     - pass in every scenario, smallest margins 2,739 and 8,328 cycles at
       the layout size
     - ``make test``, ``make test-isolation``
   * - mix4, 3 symbols
     - 178
     - pass at both sizes. Ring peaks 131, 81, 89 and 51 against bounds of
       778, 447, 447 and 324 at full size, last LLR 10,900 to 10,964 cycles
       after the first subcarrier
     - ``make test``
   * - dl_zf_beside_mmse
     - 142
     - pass. A's credits were released after 3,066 cycles with 1,000
       vectors in its ring, and all three jobs of A ended OK. B's layer-ring
       peak 79 of 526 (bound 526), 61 alone
     - ``make test``
   * - egress_share
     - 143
     - pass. A ended three jobs with OVERFLOW. B's last LLR 8,529 to 8,536
       cycles after the first subcarrier, 8,511 to 8,515 alone
     - ``make test``

A first full-size run of the 20 ADMM scenarios failed in 8 of 10 runs. The
EST job of B's slot 2 waits in B's queue behind B's UL jobs of slot 1, and
the harness waited for it to become active for only about 4,000 cycles.
It now sends the job's rows from the scenario's main loop once the job is
active.

Tile term and AUTO budget tests
-------------------------------

The model charges an ADMM batch of v vectors at K iterations its tile term
t(v) = K max(v / TILES, TILE_RT), the array time it holds while
``mtr_admm`` iterates it, in the batch cost, the job cost, the arbiter's
charges and class test and the ring load. An AUTO job is costed with b*,
the largest of its own budget, the budgets of the tenant's AUTO banks that
are built or held and the effective budgets of its queued AUTO EST jobs
(``AutoBudgets``). An AUTO EST job builds at most its effective budget of
ADMM groups, its own budget capped by the b* of every AUTO data job of the
tenant admitted after it that has not bound a bank, taken when the job
claims its bank. A data job ahead of the EST job does not count, because
it binds an earlier bank. At full size the
ADMM K = 3 carrier of the requirement now costs 5,883, because its 1-PRB
batch holds 36 cycles of tile ops and not 9.

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - what it covers
   * - admm_short_batch_cost
     - 204
     - full size: SYM_CYCLES 4,000, RSV 4,000, an ADMM bank of 45 2-PRB
       groups and the UL deadline at the next strobe. The job over the 90
       PRBs at K = 8 (45 x 135 + 48 = 6,123) must be refused as the model
       refuses it, and the largest job the model admits (58 PRBs, 3,963)
       must end OK with its last LLR inside its interval, its vectors at one
       per cycle from the target strobe. At 8 x 4 sixteen 1-PRB jobs at K = 8
       of one symbol at RSV 1,500, of which the model admits 12 (122 cycles
       each), and each job's vectors at one per cycle once it can be bound
   * - auto_budget_lowered
     - 205
     - an AUTO bank of four ADMM groups built at budget 4, budget 0
       committed, and an AUTO UL job over the bank's 16 PRBs costed with
       b* 4 at RSV equal to that cost, so a 1-PRB AUTO job of the same
       symbol is refused. Then the reverse order: an UL job pushed at budget
       1, budget 4 committed, and an EST job pushed behind it, whose bank
       must hold four ADMM groups. Budget 1 is committed and an UL job
       pushed at budget 1 takes b* 4 and binds that bank
       (``CNT_AUTO_ADMM``, and its LLRs, which a bank of one ADMM group
       would change). Last the chain: V (AUTO UL, b* 1) waits at the head
       behind two bound UL jobs without vectors, E (AUTO EST, budget 4) is
       queued behind it, and U (AUTO UL, budget 1) is pushed. U must take
       b* 4, so that a 1-PRB probe is refused at RSV of U and the probe at
       b* 4 less one, and E must build four ADMM groups. The chain runs
       once with U pushed before V can bind, which also measures when E
       starts, and then five times with U's push 6 to 10 cycles before
       that start, so that U is in admission while V binds and E claims.
       LLRs exact and no checker firing in every part
   * - hold_order, hold_order_s8
     - 5, 8
     - four tenants, ADMM (0 and 2) and AUTO (1 and 3) at K of 1 to 8 on
       2-PRB groups, UL jobs of one to three PRBs filling each reservation in
       four symbols, ``llr_m`` TREADY low on up to 30% of cycles, every LLR
       and completion entry against the model. The AUTO budget is one or two
       groups per four groups of the carrier (1 or 2 at 8 x 4, 2 or 4 at full
       size). A slot in which no drain turn is chosen within L + BATCH_HOLD
       cycles of another tenant's turn of length L is followed by a slot of
       new jobs, and the test fails when five slots show no such turn,
       because the case then shows nothing
   * - admm_two_carriers
     - 216
     - two tenants with an ADMM carrier each over the whole band, K = 2 on
       273 PRBs in 8-PRB groups at full size (two banks of 4-PRB ADMM
       groups do not fit half of a tenant's coefficient memory, and the
       batches are the same), K = 1 on 160 PRBs in 16-PRB groups at 8 x 4,
       the most that half of a tenant's memory holds there. RSV is the
       model's job cost (5,055 and 2,976), SYM_CYCLES is 11,400 at full size
       and both reservations plus the uncharged time X of the reserved-share
       bound at 8 x 4 (8,352), and RATE is the largest that passes the share
       check with a ring peak bound with drain turns inside half of the
       ingress ring (99 and 106, ``+rate`` overrides it). A job of each
       tenant on every symbol of a slot, its vectors at RATE from the
       strobe, ``llr_m`` always ready, the UL deadline at the next strobe. Every job must end OK with the model's
       LLRs and its last LLR inside its interval, the entries in order and
       the ring peaks within the bound

The seed of hold_order is one of the 61 of seeds 1 to 300 at which
``a_hold_order`` fired at 8 x 4 on the checker that took the lowest live
entry of its queue as the oldest hold. In every one of them the assertion
was the only failure, every LLR and completion entry matching the model.
At full size none of those seeds fired it.

We ran hold_order over seeds 1 to 20 at 8 x 4 and at full size. At 8 x 4
every seed passed in its first slot, with 1 to 11 turns chosen while
another tenant's turn may be pending. At full size seeds 8, 9, 10, 12, 15
and 19 failed on the last check alone, with every LLR and completion entry
matching the model and no checker firing. The AUTO budgets were then 1 or
2 of the eight groups, so the AUTO tenants had few drain turns, and the
test ran one slot. With the budgets scaled and further slots, seeds 1 to
60 pass at 8 x 4, all in the first slot, and seeds 1 to 200 at full size,
182 in the first slot, 15 in the second and 3 in the third. The margin at
full size is thin: 59 of the 200 seeds show one such turn and 64 two.
``hold_order_s8`` keeps seed 8, which failed at full size before the
change.

The other tests of this section, ``admm_bundle2_k8``, ``cfg_commit_auto``,
the tests of the soft reset of ended jobs and of job starts, and the
turn-credit and drain-turn tests passed at seeds 1 to 20 at 8 x 4 and 1 to
5 at full size, where they run. ``arb_disable_live``, ``arb_drain_egress``
and ``arb_shift_ring`` passed at seeds 1 to 100 at 8 x 4, the first and
last also at seeds 1 to 20 at full size, and ``isolation_drain`` passed one
scenario at each of seeds 1 to 100. Apart from ``arb_disable_live``,
``arb_drain_egress``, ``arb_shift_ring`` and ``isolation_drain``, these
tests take the same schedule at every seed, because the seed draws only
their data, so the sweep adds no new interleaving for them.

admm_two_carriers passes at both sizes. At full size all 28 jobs end OK
with their last LLR 10,083 to 10,119 cycles after their strobe, the start
of an ADMM batch follows a 48-vector batch by 48 to 76 cycles (median 72,
1,932 batches) against its charge of 72, and the ring peaks are 497 and 524 against a
bound of 1,005. At 8 x 4 the median spacing is also 72, all 28 jobs end OK
with their last LLR 5,942 to 6,014 cycles after the strobe of an
8,352-cycle interval, and the ring peaks are 408 and 432 against a bound of
1,011. On the RTL with one tile shadow set the test fails at full size. The
next ADMM record waits there for the previous batch's first tile op, so a
batch starts 97 to 105 cycles after a 48-vector batch, and in each of the
14 symbols one tenant's ring reaches its 1,024 entries and that job ends
OVERFLOW.

We ran the new tests and ``admm_bundle2_k8`` on the RTL before the tile
term, the AUTO budgets and the hold-order checker were changed in it:

.. list-table::
   :header-rows: 1

   * - test
     - 8 x 4
     - full size
   * - admm_short_batch_cost
     - fails: jobs 12 to 15 admitted against the model's ``VE_ADMIT``, the
       last two with their last LLR 1,540 and 1,630 cycles after the strobe
       of a 1,500-cycle interval
     - fails: the 90-PRB job admitted against the model's ``VE_ADMIT``, and
       it ends DEADLINE with its last LLR 4,010 cycles after its strobe. The
       58-PRB job ends OK after 3,247 cycles
   * - auto_budget_lowered
     - fails: the 1-PRB job admitted against ``VE_ADMIT``,
       ``a_drain_counted`` fires, and the reverse order builds 5 ADMM groups
       where the model builds 2, with other LLRs of the UL job on that bank
     - fails the same way
   * - hold_order
     - fails: ``a_hold_order`` fires twice, nothing else
     - pass
   * - admm_bundle2_k8
     - pass, last LLR 2,745 cycles after the strobe
     - fails: one batch more than the model admits (85 batches, 11,523)
       admitted

``cfg_commit_auto`` takes its expected bank from the budget at the EST
job's start, so it holds under the AUTO budget rule, and it still fails on
that RTL at both sizes on ``a_drain_counted``.

The chain of auto_budget_lowered was run on the RTL whose EST job took its
effective budget from every queued AUTO UL job, also those ahead of it. It
fails at both sizes wherever U is pushed while V is still queued. U then
takes b* 1 from E capped by V, the probe is admitted against the model's
``VE_ADMIT``, E waits for U's admission to end and builds one ADMM group
where the model builds four, and U's LLRs differ from the model. With U's
push 6 cycles before the start of E, V has bound already and the run
matches the model. No run built a bank with more ADMM groups than the b* of
the UL job that bound it, so the checker of that rule did not fire.

With the model's new costs the other ADMM and AUTO tests (admm_*, arb_*,
isolation_admm, isolation_admm_load, isolation_admm_fast, mix4,
four_tenants_admm, sched_flood, reserved_wait) pass on that RTL at 8 x 4,
and those of them that run at full size pass there too, except the known
failures. ``four_tenants_admm`` at full size now asks for reservations of
11,703 cycles, because the 1-PRB batch of its 133-PRB ADMM job at K = 8
holds 96 cycles of tile ops. ``admm_mmse_mix`` takes the ADMM carrier's
reservation from the model (5,883) and gives the same figures as before.

Tile shadow sets and UL headers
-------------------------------

``mtr_apply`` keeps two tile shadow sets. An ADMM prefetch fills a free
set, a tile op with the first flag takes the oldest loaded set, and a drop
of an ADMM record frees the newer one. A batch of an ADMM or AUTO bank of
tenant T is offered only while no started ADMM batch of T waits for its
first tile op (``adm_sch_tile_wait``), so at most two batches wait, one per
tenant, and the batches of two ADMM tenants alternate on the two sets. The
scheduler also marks every prefetch as UL or DL (``sch_ap_pf_ul``), and only
UL headers sample the LLR scale or load a parameter set in the demapper
(``dl_fault_scale_first`` above covers the scale at the ports).

The array probe of the turn-credit tests also logs every first op, first
tile op and ``sch_ap_pf_drop``, and the harness replays the tile shadow
sets from that log. The drain probe of the drain-turn tests gives each ADMM
batch's start, tile ops and final vectors.

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - size
     - what it covers
   * - admm_tile_order
     - 240
     - both
     - two ADMM tenants on their own channels at K = 1 and K = 8, 16-PRB
       carriers on 4-PRB groups, RSV half of ``SYM_CYCLES``, jobs of 1 to
       16 PRBs, so that batches of 12, 24 and 48 vectors of both tenants
       interleave, each job's vectors at one per cycle. The log must show
       both sets full at once with the records of both tenants in both
       orders, no ADMM record loaded with both sets full and no first tile
       op without a loaded set, and every LLR must match the model and lie
       inside the box. Three more runs soft reset a tenant while both sets
       are full: tenant 0 and then tenant 1 with its record the older one,
       whose started batch is cancelled before its first tile op and whose
       dummy first tile op must free its set, and tenant 0 with its record
       the newer one, whose drop must find both sets full. The other
       tenant's LLRs must match the model and it must start ADMM batches
       after the reset
   * - admm_k1_gap
     - 241
     - full
     - one tenant with a 273-PRB ADMM carrier at 16 layers on 8-PRB groups,
       a job at K = 2 and one at K = 1 in the next symbol, RSV the larger
       job cost, its ring kept near two and a half batches. The first op of
       batch b + 1 must come by the latest of batch b's first op plus
       max(v, SPAN), the last final vector of the batch that held b + 1's
       ADMM slot before plus P_A + 7, and batch b's first tile op plus
       P_A + 6 (the first tile op wait), each plus the drain turns and two
       cycles per strobe up to that op and the tile ops that can fall after
       its earliest cycle. The time from each job's first
       vector to its last LLR is printed against its cost, not bounded,
       because an ADMM job has no latency bound
   * - interval_admm_lone
     - 260
     - full
     - one tenant alone with a 273-PRB ADMM carrier on 4-PRB groups, one
       job at K = 8 (cost 10,023), ``SYM_CYCLES``, RSV and strobe spacing
       11,400, UL deadline 11,399, vectors at RATE 255 from the strobe
       (held back only while the ring is full), ``llr_m`` always ready.
       The block and the model must admit the job, it must end OK with the
       model's packet, every ADMM batch must be seen, and its last LLR must
       leave before the next strobe
   * - interval_auto_lone
     - 261
     - full
     - the same with an AUTO carrier at K = 2, ADMM budget 255 and an AUTO
       threshold that makes every group ADMM (cost 8,235). The model's bank
       and ``CNT_AUTO_ADMM`` must show 69 ADMM groups, and every batch the
       tenant starts must be an ADMM batch, or the case did not occur.
       Asserts as above
   * - interval_admm_mmse
     - 262
     - full
     - a 264-PRB ADMM carrier on 4-PRB groups at K = 6 with RSV 8,016 (its
       cost), first alone and then beside a 273-PRB MMSE carrier with RSV
       3,384, each run from reset with the same strobe timing, 256-QAM at
       16 layers, RATE 180 and 75 (the highest that pass the share check),
       vectors at 255/256 per cycle from the strobe. Every job must end OK
       with the model's packet and its last LLR before the next strobe, and
       the ADMM packet beside the MMSE carrier must equal the one alone
   * - review_pf_drop_sweep
     - 250
     - both
     - three ADMM tenants. S iterates a 12-vector batch at K = 8, W's batch
       starts during those iterations and waits for its first tile op, and
       L's ADMM record is prefetched while W's set is loaded. L is soft
       reset with its ``csr_ten_rst`` in every cycle from its prefetch
       accept to two cycles after its ``ap_sch_pf_done``, one run each from
       ``rst_n``. S's and W's LLRs must match the model and L's job must end
       RESET with no packet. Then S, W and L run one more job each, two of
       them 16 PRBs at K = 2 sent together, whose batch starts must follow a
       48-vector batch by no more than the batch charge at the median
   * - review_dummy_order
     - 251
     - both
     - the same tenants, with T (W) soft reset once U's (L's) younger batch
       has started, at 24 cycles spread up to T's first tile op in a
       reference run. T's dummy first tile op must take T's set, so U's and
       S's LLRs match the model, T's job ends RESET with no packet, and the
       later jobs end OK with the same spacing check
   * - review_dl_drop
     - 252
     - both
     - X's 12-vector MMSE batch is chosen first, and Y's 12-vector DL batch
       behind X's first op while X's demapper parameters wait for that op.
       Y's prefetch accept is moved over every cycle up to the last before
       X's first op reaches the demapper, and for each Y is soft reset 0 to
       10 cycles after its accept. X's LLRs must match the model in every
       run and Y's job must end RESET with no DL entry

The review tests start every run from ``rst_n`` with the same stimulus and
send later vectors from prefetch accepts seen by the array probe, so a
reference run fixes the cycles on which the sweep places the ``TEN_RST``
pready.

The unit testbenches and bound checkers cover the rest:

* ``mtr_apply`` (``make test-mtr_apply``): a run with two ADMM records
  loaded before the older batch's first tile op, tile ops that take the
  sets in load order, a drop of the newer record while the older set waits
  for its tile op, and a batch cancelled before its first tile op, whose
  dummy first tile op frees its set. The checker keeps a reference queue of
  the loaded sets and asserts the count, ``ap_sch_pf_tready`` (no prefetch
  running and a set free), that side words fill only a free set, that a
  first tile op takes the oldest set and that set's batch has started, and
  that a drop frees only a set whose batch has not started
  (``a_drop_unstarted``). ``a_header_ul`` checks that a header carries the
  direction of its prefetch.
* ``mtr_admm`` (``make test-mtr_admm``): the wait level is checked in every
  cycle. A run with two tile sets has batches of tenants 0 and 1 mostly
  alternating, so two batches wait at once, a tenant's next batch waits for
  its own, and a soft reset of tenant 1 cancels one of its batches before
  its first tile op. DL headers of kind ADMM for slots in use must leave
  beta alone. The checker asserts the level against the slot flags
  (``a_wait_level``), the level after every start, at most one waiting batch
  per tenant and two in all.
* ``mtr_sched`` (``make test-mtr_sched``): the testbench models the level
  and two tile sets, checks every ADMM and AUTO choice against the wait and
  ``sch_ap_pf_ul`` against the bank of every prefetch. The ``tile_wait``
  case (seeds 23 at full size and 24 at 8 x 4) holds a lone tenant with a
  set free, lets two tenants use both sets, and runs one-PRB batches whose
  next choice can follow a start at once, before ``mtr_admm`` shows the
  level. The checker asserts the level in the cycle after every start, that
  no ADMM or AUTO batch of a waiting tenant is chosen
  (``a_no_choice_while_waiting``), and that the first op of a batch has
  the DL path exactly when its prefetch was not UL
  (``a_first_op_direction``).
* ``mtr_demap`` (``make test-mtr_demap``): faulted and plain DL headers
  come between the batches of UL jobs, and the testbench fails unless some
  UL header after a DL header keeps its job's scale against a changed
  committed one. A directed phase puts a faulted DL header of the same
  tenant, with a new scale committed at it, between two batches of an UL
  job, and a plain one between the batches of the next job. Both jobs keep
  their scales. The checker asserts that a DL header keeps the held scales and
  the ADMM parameter sets and loads no MMSE or ADMM set
  (``a_dl_header_keeps_scale``, ``a_dl_header_keeps_admm_sets``,
  ``a_dl_header_no_mmse_set``, ``a_dl_header_no_admm_set``).

Results on the current RTL, one run each (``make top-run-<test>``,
``make top-small-run-<test>``):

.. list-table::
   :header-rows: 1

   * - test
     - full size
     - 8 x 4
   * - admm_tile_order
     - pass, 38 ADMM batches, both sets full with 14 loads of tenant 1
       behind tenant 0's set and 8 the other way. Each reset run found both
       sets full as wanted, the two runs with the older record each ended
       one batch with its dummy tile op, and the other tenant started 13, 13
       and 17 batches after the reset
     - pass, 38 ADMM batches, 12 loads each way, reset runs as at full size
       with 14, 23 and 11 batches of the other tenant after the reset
   * - admm_k1_gap
     - pass, 69 batches per job, every first op 96 cycles after the one
       before at both K (charges 72 and 60). At K = 1 every gap and at K = 2
       the first one is set by the first tile op wait with no margin, the
       other K = 2 gaps by the slot term with 11 cycles to spare. Each job
       takes about 6,690 cycles from its first vector to its last LLR,
       against costs of 5,055 and 4,227
     - runs at full size only
   * - interval_admm_lone
     - pass, last LLR 10,710 cycles after the strobe, 155.2 cycles a batch
       against 145.3 charged over 69 batches
     - runs at full size only
   * - interval_auto_lone
     - known failure, the job ends with DEADLINE after 63 of 69 batches
       (3,024 vectors), 180.0 cycles a batch against 119.3 charged, because
       an AUTO batch waits for both slots of its tenant to be idle
     - runs at full size only
   * - interval_admm_mmse
     - known failure: alone the ADMM job ends OK at 8,769 cycles after its
       strobe (batch starts 130 apart against a charge of 120), beside the
       MMSE carrier with DEADLINE at 11,410 (starts 175 apart on average,
       at most 264), the MMSE job OK at 7,540
     - runs at full size only

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL and the cover
points of the test plan with Verilator. Line coverage counts every block,
and branch coverage every arm of an ``if``, ``case`` or ``?:``
(``--coverage-line``). The cover points are SVA cover properties
(``--coverage-user``). We measure on ``mtr_top`` at the layout size
(8 antennas, 4 layers, 4 tenants) and on a few unit testbenches that add
what the top does not reach at that size.

Coverage needs no builds or runs of its own. The layout-size top of
``make test`` (``build/top_small``) and every unit testbench are built with
the coverage flags of ``dv/cov/coverage.mk``, and every run writes its data
to ``build/cov/data/<run>_<seed>.dat``. In ``make ci`` the coverage stage
reads the runs of the test stage (``COV_REUSE=1``). Alone, ``make coverage``
first makes the test targets that hold its runs.

Data counts only from a run whose PASS line is in the results. A run that
fails and is listed in ``dv/known_failures.txt`` (XFAIL) is left out of the
merge and printed, and does not fail the target. ``verilator_coverage``
merges the rest, and ``dv/cov/report.py`` counts each point once per source
location, summed over instances and builds, so a point is covered when any
run reaches it. It prints lines and branches per unit (the folder under
``rtl/``) and in total, and the hit count of every cover point.
``build/cov/missed.txt`` lists the points no run reached, and
``build/cov/annotated`` holds the annotated sources. The target prints a FAIL
line and exits non-zero when total line or branch coverage is below 90%
(``COV_MIN``), when a cover point is missed, when an exclusion no longer
matches its source text, or when a run fails without being listed, is
missing, or leaves no data.

The top-level harness calls ``final()``, which runs a final block of
``dv/cov/mtr_cov_dump.sv`` that writes the data through DPI. Unit
testbenches that never call ``final()`` write it from the deleter of their
model, which ``dv/cov/cov_hook.h`` declares through a forced include. A run
that stops on ``std::exit`` (the cycle watchdog) writes nothing and is
reported as a failure.

What counts:

* ``make coverage``: every top-level test that runs at the layout size (all
  but the four throughput and mixed-carrier tests of ``TOP_SMALL_SKIP``),
  with ``isolation`` at seed 140 (2 scenarios) and at seed 1000
  (50 scenarios). Unit testbenches: ``mtr_recip`` and ``mtr_rsqrt`` (every
  table entry), ``mtr_apply`` at the layout size (random shifts including
  zero), ``mtr_demap`` at full size (16 layers) and ``mtr_csr`` at the
  layout size.
* ``make coverage-full``: the same, plus every other unit testbench at the
  layout size.

The four tests left out measure the two-carrier latency target, whose
273-PRB carriers do not fit the layout-size coefficient memory. At the
layout size some tests run fewer layers or PRBs than at full size, so they
check less there.

Points exist only for code that the build elaborates. Code that only the
full size generates (for example the 32 cmem sub-banks) is not measured,
except in ``mtr_demap``.

Exclusions
~~~~~~~~~~

``dv/cov/exclusions.vlt`` turns coverage off for code that cannot be reached
by construction, each entry with its reason. Verilator names excluded code
by line number, so every entry that names lines also carries the source text
of its first and last line in a ``// line N: text`` comment.
``dv/cov/report.py`` compares each text with the source and fails when a
line moved or changed, so an edit never shifts an exclusion onto other code.

.. list-table::
   :header-rows: 1

   * - code
     - reason
   * - ``rtl/checkers``
     - bound assertions are verification code, not design
   * - default arm of ``mtr_recip_table`` and ``mtr_rsqrt_table``
     - the 8-bit index has an arm for each of its 256 values
   * - ``stage_block`` and ``stage_dist`` in ``mtr_gram_rank``
     - constant functions, evaluated only while parameters are resolved
   * - default arm of the APB state register in ``mtr_csr``
     - the 2-bit register has an arm for each of its four values

Cover points
~~~~~~~~~~~~

The cover properties sit in ``dv/cov/mtr_cov_points.sv``, in small checkers
bound to the unit that sees each event, so the unit testbenches count them
too. Each property has its own label and line.

.. list-table::
   :header-rows: 1

   * - test plan point
     - properties
     - bound to
   * - every push code
     - ``c_push_*``
     - ``mtr_sched``
   * - both sides of every window edge: UL at d = 0 at the current symbol
       (passes) and one symbol earlier (refused), UL at d = 2 (passes) and
       d = 3 (refused), EST at d = 1 and 2 (pass) and d = 0 and 3 (refused)
     - ``c_window_*``
     - ``mtr_sched_admit``
   * - every job status in the completion queue
     - ``c_entry_*``
     - ``mtr_sched``
   * - every job status on ``llr_m`` TUSER
     - ``c_llr_*``
     - ``mtr_io``
   * - a floored and an unfloored group
     - ``c_group_floored``, ``c_group_unfloored``
     - ``mtr_ldl``
   * - every modulation at 1, 4 and 16 layers
     - ``c_<modulation>_<layers>``
     - ``mtr_demap``
   * - every antenna mask with one bit set
     - ``c_mask_0`` to ``c_mask_3``
     - ``mtr_sched``
   * - OK and terminated packets that end on a beat boundary
     - ``c_ok_aligned``, ``c_term_aligned``
     - ``mtr_io``
   * - bundles of 2, 4, 8 and 16 PRBs, a job inside one group
     - ``c_bundle_*``, ``c_job_inside_group``
     - ``mtr_sched``
   * - a sample that saturates in the array
     - ``c_ant_rail``
     - ``mtr_apply``
   * - a record that crosses a sub-bank, a shift of zero
     - ``c_record_straddle``, ``c_shift_zero``
     - ``mtr_apply``
   * - a reserved UL batch with fewer vectors than the array time it holds
       (12 v below the batch span, the larger of REC_WORDS + TREC_WORDS + 8
       and LAY / 2 + 12)
     - ``c_short_batch``
     - ``mtr_sched_ten``
   * - an UL job of a carrier more than twice as wide as each of three other
       enabled tenants (a 100 MHz tenant beside three, at the layout size
       56 PRBs beside 24, 24 and 12)
     - ``c_wide_of_four``
     - ``mtr_sched``
   * - a tenant's configuration committed at a slot strobe while its EST job
       is past its first cycle
     - ``c_commit_mid_build``
     - ``mtr_top``

Some points of the plan cannot occur, and have no property. ``VE_MOD`` and
``VE_BUNDLE`` are never given in this build. MALFORMED and NOT_READY jobs end
at the head of their queue and open no packet, so these two statuses never
reach ``llr_m``. The terminated aligned packet must hold LLRs before its
extra beat.

Three points are sampled where the rule acts, not where its outcome shows:

* The window points are sampled in the first admission stage, with the
  slot and symbol that the window rule compares against, and ask that the
  descriptor passes every field rule (or that the window is the first rule
  it fails). Sampling at push completion, as before, used the time of a
  later cycle.
* ``c_record_straddle`` counts a completed prefetch whose record runs past
  the last sub-bank into the next row, so its reads use two rows of the
  sub-bank macros. Any record read counted before, because every record has
  a coefficient across two words.
* ``c_ant_rail`` counts an UL op in which the narrow output of an active
  layer is clipped by the saturation of ``mtr_apply_out``. It read the
  over and under flags of that stage, and before counted any accepted
  antenna vector with a sample at a rail.

New tests
~~~~~~~~~

These top-level tests are written from the interface specification and run
at both sizes (``dv/top/tb_tests_cov.cpp``). Expected values come from the
model: push codes from ``validate_push``, packets and entries from
``ul_job``, ``est_job`` and ``completion_entry``.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - cov_push_window
     - every push code in rule order and every window edge against
       ``validate_push``, with the ``EL_PUSH`` entry of each refusal; 16
       admitted jobs held behind an EST job end with RESET in push order at a
       soft reset; a full queue; a push during a soft reset
   * - cov_bundles_floor
     - 8- and 16-PRB bundles with partial first and last groups, jobs that
       start and end inside one group, two identical users in every other
       group of a floored bank
   * - cov_overflow
     - an egress partition of two beats, so no batch is ever ready and the
       job overflows a ring of the smallest allowed size; one all-zero
       OVERFLOW beat, the entry and ``CNT_ABORT_3``
   * - cov_partition
     - a partition shrunk while its tenant is disabled: an UL job reads a
       bank record past the new limit and ends with PARTITION, and an EST job
       that claimed its bank before the shrink writes past it and ends with
       PARTITION; ``EL_CMEM`` read and write entries, ``CNT_CMEM_FAULT``
   * - cov_registers
     - ``HOST_PARAMS`` of the build, tenant interrupts and W1C, a full error
       log with the lost bit, unlisted host offsets, a refused ``TEN_EN``
       write and a locked host write, with partitions sized from the build
   * - cov_reset_sweep
     - soft resets 0 to 330 cycles after the last row of an EST job (RESET
       or OK with the model's floor count), 0 to 10 cycles after an EST push
       and 0 to 70 cycles after an UL push (RESET, and no packet because no
       beat had reached ``llr_m``), then a clean EST and UL round

All six pass on the current RTL at both sizes. A first version of
``cov_reset_sweep`` pushed every UL job against one bank and got NOT_READY
after the first reset. The cmem section states that a soft reset empties
both banks of the tenant, so the test was wrong and now builds a bank for
each job.

Results
~~~~~~~

``make coverage COV_REUSE=1`` in a fresh-clone ``.ci/run`` on ``a416d94``, on the runs of
``make test``, 109 runs (the top-level tests at the layout size, the
isolation scenarios counting once per run of ten, and five unit
testbenches), all passing or known failures:

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - admm
     - 59 of 59, 100.0%
     - 134 of 138, 97.1%
   * - apply
     - 40 of 40, 100.0%
     - 94 of 94, 100.0%
   * - cmem
     - 23 of 25, 92.0%
     - 61 of 64, 95.3%
   * - common
     - 558 of 558, 100.0%
     - 66 of 66, 100.0%
   * - csr
     - 155 of 155, 100.0%
     - 115 of 116, 99.1%
   * - demap
     - 48 of 48, 100.0%
     - 86 of 86, 100.0%
   * - dlout
     - 28 of 28, 100.0%
     - 42 of 42, 100.0%
   * - filt
     - 223 of 225, 99.1%
     - 344 of 350, 98.3%
   * - gram
     - 72 of 72, 100.0%
     - 119 of 122, 97.5%
   * - io
     - 135 of 138, 97.8%
     - 234 of 236, 99.2%
   * - ldl
     - 61 of 63, 96.8%
     - 73 of 74, 98.6%
   * - sched
     - 213 of 214, 99.5%
     - 459 of 462, 99.4%
   * - total
     - 1,615 of 1,625, 99.4%
     - 1,827 of 1,850, 98.8%

All 66 cover points were hit (``build/cov/missed.txt`` lists the lines and branches left).

``make coverage-full NUM=2`` ran 40 testbenches in 19 minutes before the
builds were shared and reached 99.5% of lines and 98.5% of branches. It was
not run again.

We checked the failing side of the target as well. With ``COV_MIN=99.9`` the
report prints a FAIL line for lines and for branches and the target exits
non-zero. An exclusion whose recorded text differs from its line fails the
report with the expected and the found text.

Port-to-port paths and unit copies
----------------------------------

Where a unit keeps its own copy of another unit's state or evaluates the
same rule, a checker bound to ``mtr_top`` (``mtr_top_chk``) asserts in every
top-level test that the copies agree: the soft reset copies of ``mtr_io``,
``mtr_io_out``, ``mtr_filt`` and ``mtr_filt_out`` equal ``csr_ten_rst`` or
``csr_ten_in_rst`` of ``mtr_csr``, and the write accept of ``mtr_filt``
equals ``wr_take`` of ``mtr_cmem``. ``mtr_csr_chk`` asserts that
``csr_ten_rst_next`` and ``csr_ten_in_rst_next`` lead the two outputs by one
cycle, and the unit test of ``mtr_csr`` checks them against its own model of
``TEN_RST``, with writes during a reset and in the cycles around its end. The
unit tests of ``mtr_io`` and ``mtr_filt`` drive the soft reset a cycle ahead.
The first-cycle partition load of ``mtr_io`` (the reset value of its copy)
cannot be seen at the unit's ports, because the idle-tenant hold loads the
same bases. ``make elab`` checks that no unit and no top of a layout run has
a path from an input port to an output port outside the budget table of the
SDC, and lists the two known ones (``mtr_cmem``, ``mtr_sched``).

Not yet covered
---------------

* The front-end arrival envelope of the first review (bursts up to one
  vector per cycle, the FFT rate on average) is not stated in the interface
  specification. ``arrival_profiles`` spreads each symbol over about 8,500
  cycles, as the other throughput tests do.
* The model does not time anything beyond the latency bound: arbitration
  order and deadline aborts are checked by the harness from cycle counts.
  ``wait_bound`` still gives the round-robin bound of the earlier
  scheduling rules, which the model self-test checks.
* ``AdmitState`` only counts what a push can see. The caller lowers its
  queue and completion counts when jobs activate and entries are popped.

Formal
------

SymbiYosys proves the properties that simulation reaches least easily:
the completion order of the scheduler, the turn-credit rules of its
arbiter and the steps of its wait bound, the exclusive
ownership of banks and ADMM slots, the partition check of ``mtr_cmem`` and
the FIFO. Every proof runs at two tenants and small sizes. Yosys reads the
RTL through ``rtl/mtr.f`` with ``read_slang``, and ``make formal`` runs each
proof as one sby task, two at a time. A task that ends in any state other
than proved or covered, or runs past ``FORMAL_TIMEOUT`` (1,200 s), fails.

The Yosys formal flow takes a clocked ``assert property`` of one
expression only, so every property in ``dv/formal`` is written that way,
over history registers of its own. Where the natural form is an
implication, the checker also states it with ``|->`` or ``|=>`` outside
``FORMAL``, for Verilator. The checkers are bind files like those in
``rtl/checkers`` and are listed in ``dv/formal/checkers.f``, which every
simulation build and the slang lint read beside ``rtl/checkers.f``, so
the unit tests and the top-level tests run them at both sizes.

Proof sizes
~~~~~~~~~~~

The scheduler proofs use ``ANT=8 LAY=4 TEN=2`` and three parameters of
``mtr_sched`` that only the proof build sets. Their defaults are the sizes
of the specification.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - ``mtr_sched/bmc``
     - deep runs and covers
     - meaning
   * - ``QUEUE_DEPTH``
     - 16
     - 4
     - 2
     - descriptor queue entries per tenant (VE_QFULL at this count)
   * - ``CQ_DEPTH``
     - 16
     - 4
     - 2
     - completion queue entries per tenant (VE_CQ_ROOM at this count),
       job ids 0 to ``CQ_DEPTH`` - 1
   * - ``SYMS``
     - 14
     - 2
     - 1 in the ops flow, 2 in the EST flow
     - symbol strobes per slot, which sets the admission window and the
       charge table (3 ``SYMS`` + 2 intervals, rounded up to a power of two)

At ``SYMS=1`` an EST job of the next slot is already past its bind point
when it is admitted (the DL lead is a whole symbol), so the EST flow keeps
two symbols per slot.

The symbol interval is set by the environment: symbol strobes at least
``SYM_GAP`` (2) cycles apart, a slot strobe with every ``SYMS``-th one.
Batches are one to four PRBs as in the RTL.

Environment
~~~~~~~~~~~

The assumptions sit in formal-only modules (``*_env.sv``, ``*_fv.sv``,
``*_script.sv``), never in the checkers. Reset is
asserted in the first cycle and is free afterwards. The rest are the
contracts of the neighbouring units:

* ``mtr_cmem``: the scheduler holds at most four bank references per
  tenant (two UL and two DL jobs). The host changes a tenant's base or
  limit only while the tenant is disabled, and no claim or bind of that
  tenant is made in the cycle of the change or in the first cycle after
  reset (see the partition note below).
* ``mtr_sched_cq`` alone: its drivers post only to open entries, never
  twice to one entry in a cycle, reserve only with room and never in a
  soft reset. These are assertions of the same checker, turned into
  assumptions with ``chformal`` for this proof only, and the scheduler
  proofs and simulations assert them.
* ``mtr_sched_issue`` alone: ``ap_sch_pf_done`` once per prefetch, at
  most P_A cycles after the accept, batches of one to four PRBs at one to
  eight iterations, offers whose charge and tile term follow the cost rule
  (max(v, SPAN), plus K max(v / ``TILES``, ``TILE_RT``) for an ADMM bank,
  and that tile term on every offer), and ``csr_host_rsv`` held after
  reset.
  Drain offers are free within the offer rules of the specification: a
  length L of 1 to ``BATCH_MAX`` (48) as the charge, no tile ops, no drain
  offer while the tenant had a pending hold in the cycle before or an item
  in the issue stage in either of the two cycles before, and no offer of
  any kind in the cycle after the tenant is chosen.
  The ``arb`` and ``gap`` tasks leave the reservations free. The
  ``credit``, ``wait`` and ``cover`` tasks fix them at 32 and 512 cycles,
  so the quanta are 1 and 16. That keeps the round-end thresholds constant
  for the solver, and tenant 0 then has a quantum below the charge of any
  batch, which is the case that builds debt. These three tasks also keep
  ``rst_n`` high after the first cycle, because a later reset only repeats
  a shorter trace. The ``gap`` task replaces the turn arbiter
  (``mtr_sched_turn``) by free outputs and assumes the one-hot, ready and
  no-idle choice that ``arb`` proves, so any ready tenant may be chosen.
* ``mtr_sched``: one push in flight, the soft reset as ``mtr_csr``
  drives it (pulse and ``csr_ten_in_rst`` together, 16 cycles, no pulse
  during it), host and tenant settings held after reset except the ADMM
  budget, which may change in any cycle, the strobes
  above, bank answers only to requests, the prefetch timing above, an
  ADMM slot busy only from the cycle after its start and tile ops only
  while a slot is busy, a drain count (``adm_sch_drain_cnt``) that is zero
  after reset and after a soft reset cycle, except that it is free up to
  ``BATCH_MAX`` in the cycle after a pulse, may load any value up to
  ``BATCH_MAX`` with a new ``adm_sch_drain_aslot`` only in the cycle after
  the slot that it shows goes idle, and otherwise only counts down or
  clears, a first tile op wait (``adm_sch_tile_wait``) that is zero after
  reset, is high for a tenant in the cycle after each of its batch starts,
  rises at no other time and may fall in any cycle, ``flt_sch_est_done`` only for the active EST job
  of its tenant, and ``io_sch_closed`` (``io_sch_dclosed``) only for a
  packet whose last op has issued or whose term was sent.

The deep scheduler runs and their covers drive ``mtr_sched`` from a
harness, ``mtr_sched_fv``, with the environment above still bound. The
harness ties to constants the inputs that a scenario module used to fix by
assumption, so Yosys folds them before the solver sees the model. That is
what lets these runs reach the array:

* settings held from reset (wide partitions and filter budgets,
  reservations of 1,000 cycles and so quanta of 31, a DL lead of a whole
  symbol), both tenants enabled, no soft reset, and an ADMM budget free
  between 0 and 3 in every cycle;
* only tenant 0 pushes, one-PRB jobs for slot 1, symbol 0, on the first
  antenna group with one layer and one iteration (type, kind, modulation
  and tag free);
* every claim and bind granted with the job's mask and PRB range (the
  bank kind free), an EST job ended in its first active cycle;
* rings full, egress partitions of 256 beats and empty, the DL FIFO
  empty, no receive report and no demapper output;
* every prefetch accepted and done in the cycle after its accept (the
  record kind free), and the ADMM slot flags, tile ops, drain counts and
  packet closes free within the contracts above.

``mtr_sched_script`` then picks one of two flows. Tenant 0 pushes in the
first cycle after reset and may push any job seven cycles later.

* EST flow: the first job is free too, software pops EST entries as they
  appear, and strobes and reset are free.
* Ops flow: the first job is an ADMM UL job or a DL job. No symbol strobe
  comes and reset stays off after the first cycle, so the job runs to its
  last op without a deadline abort.

For the covers of the ops flow the script also pins the job (``PIN``): no
second push, a bank of the job's kind, no pop, and every packet closed with
``ST_OK``. A pinned run is a trace of the deep run of its flow, and every
trace of the harness also satisfies the environment of ``mtr_sched/bmc``,
at the smaller sizes of the table above.

Proofs
~~~~~~

Run times are wall-clock seconds of one ``make formal`` with
``FORMAL_JOBS=2``, taken from its PASS lines. The 8-core machine ran other
builds beside it (load average 9 to 16), and the times vary with that
load. The run on the drain-turn RTL (``make formal NUM=2 FORMAL_JOBS=2``)
took 10.5 minutes of wall time and its tasks 16.3 minutes in all. An
earlier run without the invariants of ``mtr_sched_item_chk`` left
``mtr_sched_issue/gap`` undecided at 600 s. The rows of ``mtr_sched/bmc``,
``deep_est``, ``deep_ops`` and ``cover_est`` show a later run of those
tasks alone, two at a time, with ``mtr_sched_budget_chk`` bound.

.. list-table::
   :header-rows: 1

   * - proof
     - size
     - engine and depth
     - properties
     - time
     - twin in simulation
   * - ``mtr_fifo/d4w8``, ``d2w8``
     - ``DEPTH`` 4 and 2, ``WIDTH`` 8
     - abc pdr, unbounded
     - against a reference queue: no overflow or underflow, count and
       flags, head data in order
     - 2
     - ``mtr_fifo_order_chk``, ``mtr_fifo_chk``
   * - ``mtr_cmem/partition``
     - ``TEN=2``, ``ANT=8 LAY=4``, free partitions
     - k-induction, 4 (unbounded)
     - a read outside the partition answers with the fault and zero data,
       a write outside is dropped with ``cm_flt_fault`` for its tenant, no
       sub-bank is enabled outside the partition, counter pulses for the
       own tenant only, a write taken (``wr_take``) unless a read of the
       same sub-bank is presented, every read answered two cycles later
     - 2
     - ``mtr_cmem_part_chk``, ``mtr_cmem_chk``
   * - ``mtr_cmem/banks``
     - ``TEN=2``, ``ANT=8 LAY=4``, host changes while disabled
     - abc pdr, unbounded
     - claim and bind against a model of the bank rules (grant, bank
       choice, newer bank, ready and cancel), a claim only of a bank that
       is neither building nor referenced, a bind only of a ready bank,
       never the same bank to a claim and a bind
     - 2
     - ``mtr_cmem_bank_chk``
   * - ``mtr_cmem/bases``
     - as above
     - k-induction, 3 (unbounded)
     - the start returned with a granted claim or bind is the bank start of
       the tenant's current partition
     - 1
     - ``mtr_cmem_bank_chk``
   * - ``mtr_cmem/data``
     - ``TEN=2``, ``ANT=4 LAY=2``
     - BMC, 8
     - a read of the word of the latest write returns its data
     - 12
     - ``mtr_cmem_data_chk``
   * - ``mtr_cmem/cover``
     - ``TEN=2``, ``ANT=8 LAY=4``
     - cover, 12
     - a read fault, a claim and a bind granted together, and a claim and a
       bind granted after the host moved tenant 0's partition
     - 1
     - ``mtr_cmem_part_chk``, ``mtr_cmem_bank_chk``
   * - ``mtr_sched_cq``
     - one queue of 16 entries
     - k-induction, 4 (unbounded)
     - against a model: ids, counts, head word, event and retire pulses;
       every reserved entry retires exactly once, in reservation order,
       with the status of its post or RESET
     - 9
     - ``mtr_sched_cq_order_chk``, ``mtr_sched_cq_chk``
   * - ``mtr_sched_issue/arb``
     - ``TEN=2``, ``ANT=8 LAY=4``, any held reservations
     - abc pdr, unbounded
     - one-hot choice of a ready tenant, reserved class first, class flag,
       choices at least two cycles apart (``a_choice_spacing``), a choice in
       every cycle in which the issue stage can take an item and a tenant
       offers a batch or a drain turn (``a_no_idle``), and the round end
       flagged exactly in
       the choice cycle in which every requester of the class has a credit
       of zero or less (``a_round_in_choice``)
     - 4
     - ``mtr_sched_arb_order_chk``, ``mtr_sched_chk`` (``a_no_idle_slot``,
       ``a_round_with_choice``)
   * - ``mtr_sched_issue/gap``
     - as above
     - abc pdr, unbounded, over the one-hot and ready choice and
       ``a_no_idle``, turn arbiter cut
     - while any tenant offers a batch or a drain turn, the next choice
       within 48 counted cycles of the previous one (max(48, P_A + 8),
       ``a_choice_gap``), with the invariants of the issue stage that pdr
       needs for it: the slots ahead of the next choice are those of the
       current item and the hold behind it, a current or following hold
       has 1 to ``BATCH_MAX`` slots left, and a committed item waits with
       at most PF_LEAD slots ahead (``a_item_*``)
     - 99
     - ``mtr_sched_arb_order_chk``, ``mtr_sched_item_chk``
   * - ``mtr_sched_issue/credit``
     - as above, quanta 1 and 16
     - BMC, 36 (bitwuzla)
     - every credit equal to a reference of the turn credit table, in
       which a drain turn is charged its length L (``a_credit_ref``), every
       charge and raise in the credit before the next choice
       (``a_credit_landed``), every credit within [-(C_MAX - 1), Q_T] (-239
       to 1 and to 16),
       each tenant charged at most Q_u + C_MAX - 1 from one round end to
       the next (``a_round_charge``, with the late tile ops of an AUTO batch
       in the round of its choice), the choice against a reference of the
       turn rule (holder kept while eligible, else the next eligible tenant,
       eligibility after the raise by the smallest shift), and a shift
       found at every round end
     - 197
     - ``mtr_sched_arb_order_chk``, ``mtr_sched_chk`` (``a_credit_low``,
       ``a_credit_high``, ``a_round_charge``)
   * - ``mtr_sched_issue/wait``
     - as above, quanta 1 and 16
     - BMC, 28 (bitwuzla)
     - the three steps of the wait bound of the specification, for a
       tenant offering a batch or a drain turn in the class being chosen
       from c0: a round end in
       the wait only while k0 plus Q_T for each earlier round end is not
       positive, so at most D of them (``a_wait_round``), the other tenants
       charged in the wait at most (r + 1) Q_u + E (C_MAX - 1) after r round
       ends, with E = 1, or r + 1 when k0 <= -Q_T (``a_wait_charge``), and
       the counted wait at most
       2 ``BATCH_HOLD`` plus those charges (``a_wait_time``)
     - 385
     - ``mtr_sched_arb_order_chk`` (``a_wait_bound``), ``mtr_sched_chk``
       (``a_wait_bound``)
   * - ``mtr_sched_issue/cover``
     - as above, quanta 1 and 16
     - cover, 56
     - a round end in its choice cycle, with both tenants requesting
       (step 2), a drain turn offered and chosen (``c_drain_chosen``, step
       2), its hold item taking an array slot (``c_drain_held``, step 3), a
       batch chosen behind a hold item (``c_batch_behind_hold``, step 4),
       debt on either tenant, a round end with a shift above zero, a turn
       kept by a holder that was chosen before while the other tenant
       requests, and a checked wait with a round end in it (step 4), a
       round end that leaves a requester in debt (step 5), UL and DL ops
       (step 14), a tile op taking a cycle from a running batch after an
       ADMM start (step 15), and 47 counted cycles without a choice (step
       50)
     - 21
     - ``mtr_sched_chk`` (op, prefetch and tile rules)
   * - ``mtr_sched/bmc``
     - ``TEN=2``, ``ANT=8 LAY=4``, queues of 4, ``SYMS=2``
     - BMC, 16
     - the completion-queue contract on both queues (so every admitted job
       gets exactly one entry, in order), the issue checker, an ADMM batch
       never started on a busy slot, no drain offer from a count read in
       the cycle after a soft reset cycle, bank references released only by
       their holder and at most four per tenant, every AUTO bank that an
       AUTO UL job binds built with at most the job's b*, and every AUTO EST
       job's effective budget within its own budget
     - 68
     - ``mtr_sched_cq_order_chk``, ``mtr_sched_arb_order_chk``,
       ``mtr_sched_own_chk``, ``mtr_sched_budget_chk``, ``mtr_sched_chk``
   * - ``mtr_sched/deep_est``
     - harness, EST flow, queues of 2, ``SYMS=2``
     - BMC, 24
     - the same properties as ``mtr_sched/bmc`` on the traces of the EST
       flow
     - 29
     - as above
   * - ``mtr_sched/deep_ops``
     - harness, ops flow, queues of 2, ``SYMS=1``
     - BMC, 48
     - the same properties through the first job's ops and its completion,
       with a second job pushed beside it
     - 90
     - as above
   * - ``mtr_sched/cover_est``
     - as ``deep_est``
     - cover, 32
     - an admission (step 9), an aborted completion (step 14), UL and DL
       binds with their packets opened (step 16), an OK completion of an
       EST job at the head of the queue (step 19) and an AUTO UL job binding
       an AUTO bank built with a budget above zero (step 26)
     - 20
     - ``mtr_sched_chk`` (completion accounting), ``mtr_sched_budget_chk``
   * - ``mtr_sched/cover_ops``
     - as ``deep_ops``, pinned job
     - cover, 48 (checked from step 30)
     - a UL op and a DL op (step 32), a tile op taking a cycle from a
       running ADMM batch (step 33), and UL and DL OK completions at the head
       of the queue after the job's last op (step 47)
     - 34
     - ``mtr_sched_chk`` (op, prefetch and completion rules)

Results
~~~~~~~

``make formal`` passes every proof and cover. The unit tests and the
top-level tests at both sizes passed with the formal checkers bound before
the turn-credit change. Since that change only the scheduler unit test at
both sizes (``make test-mtr_sched``, fourteen runs) has run with the new
``mtr_sched_arb_order_chk`` bound, and it passes. The other tests have not
been run with it. The credit reference (``a_credit_ref``) and
``a_credit_landed`` that the drain turn added to that checker have not run
in simulation.

The arbiter properties can fail. Four copies of the RTL in ``build/``, each
with one fault in ``mtr_sched_turn``, failed their tasks (none was
committed):

.. list-table::
   :header-rows: 1

   * - fault
     - task
     - failed property
     - step
   * - round-end raise not capped at Q
     - ``credit``
     - ``a_credit_high`` (tenant 1)
     - 4
   * - eligibility at level 0 only, so a round end finds nobody
     - ``arb``
     - ``a_no_idle``
     - 2
   * - late AUTO charge not written into the credit
     - ``credit``
     - ``a_round_charge`` (tenant 1)
     - 16
   * - holder keeps the choice while it requests, whatever its credit
     - ``wait``
     - ``a_wait_charge`` (tenant 0)
     - 16

``mtr_sched/deep_ops`` can fail where ``mtr_sched/bmc`` cannot look. A copy
of the RTL in ``build/`` whose UL and DL job tables also posted a
completion at the job's last op failed it at step 44 on
``a_contract_post_d_open`` of the completion-queue checker (a DL job in
that trace). The copy was not committed.

``mtr_sched/deep_est`` fails on the scheduler from before the ADMM budgets
of AUTO jobs, which costed an AUTO UL job with its own budget only. With
the ADMM budget free in every cycle it failed at step 19 on
``a_auto_bank_covered``: an AUTO EST job pushed at a budget above zero and
an AUTO UL job pushed at a lower budget binds its bank. The same checker
fires in ``cfg_commit_auto`` at 8 antennas and 4 layers on that scheduler,
at both binds, ahead of ``a_drain_counted``.

The first runs of ``mtr_sched/bmc`` found two faults of the scheduler, both
fixed in the RTL and each covered by a case of the scheduler unit test:

* A soft reset of the pushing tenant in the cycle of
  ``sch_csr_push_done`` admitted the descriptor (step 8). Its completion
  entry was reserved after the reset had ended the open entries, while the
  cleared descriptor queue dropped it, so the entry stayed open and hid the
  tenant's later entries. The push is now refused with ``VE_DISABLED`` in
  that cycle, and no entry, descriptor, charge or filter budget is kept.
  Through ``mtr_csr`` the pulse cannot meet a push, because the APB write of
  the push is held until ``push_done``.
* A soft reset in the last cycle of an activation (step 15) ended the entry
  with RESET, and the activation then posted NOT_READY to the closed entry.
  A granted bind in that cycle also created a UL job after the reset. The
  reset now cancels the last activation stage like the ones before it, and
  the bank of a granted bind or claim is handed back.

The first runs with drain offers found that two choices could come in
consecutive cycles, a drain turn and then any item, so the second choice
was made from credits without the raise and charge of the first.
``mtr_sched_issue/credit`` failed ``a_credit_landed`` and
``mtr_sched_issue/wait`` failed ``a_wait_round`` at step 3: at step 1 both
credits were zero and tenant 1 was chosen for a drain turn of 8 with a
round end, and at step 2 tenant 0 was chosen for a batch with a second
round end, because its credit still showed zero instead of 1. The issue
stage now keeps choices at least two cycles apart (``a_choice_spacing``).

``mtr_cmem/bases`` first failed on a claim of a disabled tenant in the
cycle after the host moved its partition: the bank start registers follow
the partition one cycle later, and a disabled tenant's admitted jobs still
run, so that claim got the old start. The partition check of the accesses
uses the new values at once, so no access crosses a partition. The
interface specification now states this and asks the host to let the
tenant's jobs drain before it moves the partition, and the environment
keeps claims and binds out of that one cycle.

Not proved:

* The credit and wait properties of the arbiter are bounded. abc pdr and
  k-induction did not close them: the credit bound needs a lemma that ties
  the charge in flight between a choice and its credit write, and a late
  AUTO charge between the prefetch report and its write, to the credit.
  pdr found none within ten minutes, and k-induction fails on pipeline
  states that reset never reaches. Batches are chosen about 13 cycles
  apart, so at depth 36 a trace holds three batch choices and at depth 28
  a wait spans up to two batches of the other tenant. Drain turns need no
  prefetch and can be chosen every second cycle, so the same depths hold
  more choices when drains are offered. yices reached only step 23 of the
  credit task and step 20 of the wait task in ten minutes with drain
  offers, so both tasks run on bitwuzla. A tenant builds debt,
  is passed over for it and is raised by a shifted quantum within that
  (see the covers), but a turn of many choices at a large quantum is not
  reached. The ``wait`` task passed at depth 32 once, in 505 s, too close
  to the time-out to keep.
* The wait bound in the form of the specification, 2 ``BATCH_HOLD`` + A0 +
  the sum over the other tenants of (D + 1) Q_u + E (C_MAX - 1), is not in
  the proof. Its smallest value at this size is above 330 cycles, so no
  bounded run can break it, and its divider slows the solver. The proof
  checks the three steps that it follows from, and ``a_wait_bound`` of
  ``mtr_sched_arb_order_chk`` and of ``mtr_sched_chk`` check the whole form
  in simulation.
* The tile-op term A0. ``adm_sch_tile_next`` and ``ap_sch_pf_ready`` are
  free in the issue proofs, so the waits count only cycles without a tile
  op and outside a held shadow set, and the A0 bound on the tile ops of the
  ADMM slots held at c0 stays with ``a_wait_bound`` of ``mtr_sched_chk``
  in simulation. No symbol strobe reaches the issue stage alone, so N is
  zero there, and a wait whose offer a strobe withholds ends unchecked.
* The whole scheduler is bounded. With the full environment
  ``mtr_sched/bmc`` ends at depth 16, which reaches admissions, aborts and
  activations but no array op (step 17 alone took over a minute with
  strobes eight cycles apart). Array, tile and DL ops and the UL and DL OK
  completions are reached only in the ops flow of the harness, whose BMC
  holds to depth 48. The first op there leaves at step 32. The job pushed
  at step 1 is admitted and activated at step 15, the readiness pipeline
  and the offer take five cycles, the promote of the batch waits nine
  cycles after the prefetch accept (``DM_PROMOTE``, kept for the demapper
  whatever the prefetch latency), and the op leaves two cycles after the
  promote. A one-PRB job has twelve ops, so its completion reaches the
  head of the queue at step 47.
* The drain count in the ``mtr_sched`` runs rises only in the cycle after
  the slot it shows goes idle, or in the cycle after a soft reset pulse.
  ``mtr_admm`` also raises it when a slot starts draining while that slot
  is still busy, and that timing is not in the runs. The count never reaches a drain offer within the depth of
  the deep runs (the first batch starts at step 32), so drain turns are
  proved in the ``mtr_sched_issue`` tasks, whose drain offers are free
  within the offer rules.
* Soft resets, receive reports, demapper output, prefetch faults, a full
  ring, egress or DL FIFO, and pushes of tenant 1 stay out of the deep
  runs. Their effect on the completion order is proved only to depth 16 in
  ``mtr_sched/bmc`` and otherwise checked in simulation.
* The completion-queue contract, which ``mtr_sched_cq`` assumes for its
  unbounded proof, is proved only to the depths of the scheduler runs.

Mutants
-------

We check that the tests can fail by planting deliberate test bugs in the
RTL. Each one is a one-line fault that ``dv/mutants/run.sh`` applies to its
own copy of ``rtl/`` in ``build/mutants/<id>/``. The copy is built and the
test named in the row runs against it. The design in ``rtl/`` never carries
a fault, and no parameter or define selects one.

Drawing the lines
~~~~~~~~~~~~~~~~~

``dv/mutants/draw.py`` lists the candidate lines of ``rtl/<unit>/*.v``,
leaving out ``rtl/include``, the leaf wrappers of ``rtl/common`` and the
checkers. A line that holds a condition, a handshake, a state, a counter or
a pointer counts as control logic, any other line with an operator as
datapath. ``shuf`` with the fixed ``dv/mutants/random_source`` picks half
of the lines of each kind, and the fault of each line is taken from this
list:

.. list-table::
   :header-rows: 1

   * - operator
     - fault
   * - invert
     - ``if (c)`` becomes ``if (!(c))``
   * - eq_swap
     - ``==`` and ``!=`` are exchanged
   * - constant
     - the first constant of the line goes up by one (down by one at its
       maximum)
   * - and_or
     - ``&&`` and ``||``, ``&`` and ``|`` are exchanged
   * - valid_zero
     - a valid assignment becomes ``1'b0``
   * - drop_term
     - the last term of a sum, difference or bitwise expression is dropped

The table ``dv/mutants/mutants.tsv`` holds the old text, the new text and
the catching test of every row. Every draw was committed before its first
run. Later draws only add rows, and a row leaves the table only when it
does not build or its line is gone. The test column names a top-level test,
a unit test target as ``unit:<target>``, ``equivalent`` or ``waived``.

The table has had four draws:

* The first draw took 30 lines across the units.
* Four of them (M03, M14, M21, M27) left when the scheduler and stream
  changes rewrote their lines, and a second draw added M31 to M34.
* M31 left when the forwarded record header of ``mtr_apply`` was
  registered. Its line ``if (valid_s2)`` in ``mtr_apply_tile`` became the
  tree enable ``tree_two_en`` and no longer exists.
* A third draw gave the new units their share:
  ``draw.py --units admm --count 4`` added M35 to M38 and
  ``draw.py --units dlout --count 2`` added M39 and M40.
* M03, M14, M21 and M27 are back, because their lines still exist. M14's
  line is now in ``mtr_io_ingress`` and M27's in ``mtr_sched_ul``
  (``ul_late``) after the scheduler split, both with the first-drawn text.
  M03's wire was renamed from ``skip_req`` to ``skip_want`` and M21's stride
  6 became ``JOB_INFO_W``, so their old and new text keep the same fault on
  the part of the line that is unchanged. M31 stays out: its statement was
  replaced, and the same text in ``mtr_dlout`` is another line.

A line that moved is still the drawn line. ``apply.py`` applies a row to the
line that holds its old text nearest to the recorded line, and stops with
an error naming the file and text when no line holds it or two lines at the
same distance do. The row then counts as a failure (``stale``), never as a
skip. Seven rows needed their file and line written into the table by hand.
The filter split moved the lines of M12 and M24 from ``mtr_filt_out`` into
``mtr_filt_var`` unchanged, and the old text of M09, M11, M15, M18 and M22
now also appears on a second line of the same file, so the row was pointed
at the line that holds the drawn statement. Apart from M03 and M21, the
fault text of every row is the one first drawn.

Running the rows
~~~~~~~~~~~~~~~~

A mutant is killed when the testbench prints a FAIL line. This covers a
failed check, a bound assertion and the cycle watchdog. A unit testbench
that stops on a bound assertion prints the assertion message instead, which
also counts. A build error, a crash and a wall-clock time-out are no kill.

``run.sh`` needs an unmutated build and a passing run of every test named
by the rows. In ``make ci`` these are the full-size build and the results
of ``make test`` (``MUTANT_BASE=.`` with ``MUTANT_BASELINE``), so nothing is
built or run twice. Alone, it builds a copy of the tree in
``build/mutants/base`` and runs the named tests there. A row whose test
fails on the base reports an error instead of a kill. Each mutant copy then
starts from the objects of the base. Every Verilator build of the project
goes through ``dv/verilate.sh``, which verilates, gives every generated file
that matches the one before (or the base's, paths aside) its old time back
and leaves the compile to make, so a one-line fault recompiles one or a few
C++ files of the full-size ``mtr_top`` instead of about a hundred. The
full-size top is built with ``--output-groups 0``, because Verilator would
otherwise group its output by job count and a mutant build would be
recompiled almost whole.

``make mutants`` runs the rows of the units listed in ``MUTANT_UNITS``
(every unit, including ``mtr_admm`` and ``mtr_dlout`` since their unit
tests pass) with ``MUTANT_JOBS`` mutants at once (``NUM`` by default) and
one compile job per mutant. It
writes ``PASS mutant <id>`` for a kill and a FAIL line for any other
outcome into the test results. Equivalent and waived rows are not built.
``MUTANT_TEST=<test> dv/mutants/run.sh <id> ...`` runs rows against another
test.

Results
~~~~~~~

All rows were run again on the current RTL with the catching test of the
table (``make mutants``, in four parts because of the time on the loaded
machine), with the same outcome for every row that was in the table
before. Of the four rows put back, M03 and M27 are killed by
``backpressure``, M14 is equivalent and M21 is killed by
``ul_abort_tenant3``. When the collision rule of ``mtr_cmem`` became its
internal write accept (``wr_take``), M08 was put on that line with the same
fault, the collision rule switched off in ``mtr_cmem`` alone. ``mmse_bundles``
puts no write and read on one sub-bank and lets it survive, so its catching
test is the unit test of ``mtr_cmem``, which kills it through
``a_wr_take_rule``. Earlier runs:

All rows were run on the merged RTL with the catching test of the table.
Two later merges changed ``mtr_cmem_banks``, ``mtr_csr``, ``mtr_io_egress``
and ``mtr_sched_ul``. Their simulated rows (M02, M04, M17, M19, M29, M30,
M32) were run again on the new RTL with the same outcome, and M25 and M33
in ``mtr_io_egress`` were proved again at ``ANT=8 LAY=4``.
``dv/mutants/results.tsv`` has the same outcomes with the first FAIL line
of every kill.

.. list-table::
   :header-rows: 1

   * - id
     - unit
     - kind
     - outcome
     - catching test
   * - M01
     - sched
     - control
     - killed
     - desc_errors
   * - M02
     - cmem
     - control
     - killed
     - bank_shadow
   * - M03
     - sched
     - control
     - killed
     - backpressure
   * - M04
     - io
     - control
     - killed
     - backpressure
   * - M05
     - sched
     - control
     - killed
     - ul_abort_tenant3
   * - M06
     - gram
     - control
     - killed
     - mmse_masks
   * - M07
     - ldl
     - control
     - killed
     - mmse_bundles
   * - M08
     - cmem
     - control
     - killed
     - unit:test-mtr_cmem
   * - M09
     - filt
     - control
     - equivalent
     - eqy
   * - M10
     - sched
     - control
     - killed
     - mmse_layers
   * - M11
     - filt
     - control
     - killed
     - mmse_masks
   * - M12
     - filt
     - control
     - killed
     - mmse_masks
   * - M13
     - cmem
     - control
     - killed
     - registers
   * - M14
     - io
     - control
     - equivalent
     - eqy
   * - M15
     - gram
     - control
     - killed
     - mmse_masks
   * - M16
     - filt
     - datapath
     - killed
     - mmse_masks
   * - M17
     - csr
     - datapath
     - killed
     - registers
   * - M18
     - gram
     - datapath
     - killed
     - mmse_masks
   * - M19
     - io
     - datapath
     - killed
     - mmse_masks
   * - M20
     - cmem
     - datapath
     - killed
     - mmse_bundles
   * - M21
     - sched
     - datapath
     - killed
     - ul_abort_tenant3
   * - M22
     - filt
     - datapath
     - killed
     - mmse_masks
   * - M23
     - sched
     - datapath
     - equivalent
     - eqy
   * - M24
     - filt
     - datapath
     - survived, waived
     - none
   * - M25
     - io
     - datapath
     - equivalent
     - eqy
   * - M26
     - ldl
     - datapath
     - survived, waived
     - none
   * - M27
     - sched
     - datapath
     - killed
     - backpressure
   * - M28
     - gram
     - datapath
     - killed
     - mmse_masks
   * - M29
     - csr
     - datapath
     - killed
     - desc_errors
   * - M30
     - csr
     - datapath
     - killed
     - pivot_floor
   * - M32
     - sched
     - control
     - killed
     - backpressure
   * - M33
     - io
     - datapath
     - equivalent
     - eqy
   * - M34
     - apply
     - datapath
     - killed
     - mmse_layers
   * - M35
     - admm
     - control
     - killed
     - unit:test-mtr_admm
   * - M36
     - admm
     - control
     - killed
     - unit:test-mtr_admm
   * - M37
     - admm
     - datapath
     - killed
     - unit:test-mtr_admm
   * - M38
     - admm
     - datapath
     - equivalent
     - eqy
   * - M39
     - dlout
     - control
     - killed
     - unit:test-mtr_dlout
   * - M40
     - dlout
     - datapath
     - killed
     - unit:test-mtr_dlout

The six rows of ``mtr_admm`` and ``mtr_dlout`` were also run against one
top-level test each with ``MUTANT_TEST`` (``admm_k5_mmse`` and
``dl_layers``). M35, M36, M37 and M39 fail there as well. M38 passes, as
its proof says it must. M40 leaves the clip counters of tenant 0 out of
reset and still passes ``dl_layers``. The unit test kills it and stays its
catching test.

Survivors
~~~~~~~~~

Five rows of the first draw (M10, M13, M17, M19, M30) survived their first
test and were caught by another top-level test, which the row now names.
Two got new top-level tests:

* M02 drops the top bit of the half partition size, so with a partition of
  the whole memory bank 1 starts on bank 0. ``bank_shadow`` builds a second
  bank for a later slot before the first bank's UL jobs run.
* M05 sends the ring skip of tenant 3 to tenant 1. ``ul_abort_tenant3``
  aborts a UL job on tenant 3 with half a batch written, so the skipped
  vectors would reach the next job.

Five rows only change the width of a zero replication inside an expression
whose result width does not change (M09, M23, M25, M33, M38). eqy proved
each of them equivalent to the unmutated module with the SBY strategy.
``dv/mutants/eqy.sh <id> <module> [NAME=VALUE ...]`` repeats a proof in
``build/mutants/eqy``, with the given parameters in place of the module's
defaults. As a check of the flow, the same script on the killed row M29
reports partitions of ``mtr_csr`` that are not equivalent.

.. list-table::
   :header-rows: 1

   * - id
     - module
     - parameters
   * - M09
     - ``mtr_filt_out``
     - ``ANT=8 LAY=4``
   * - M23
     - ``mtr_sched_time``
     - defaults
   * - M25
     - ``mtr_io_egress``
     - ``ANT=8 LAY=4`` (defaults before the egress room change)
   * - M33
     - ``mtr_io_egress``
     - ``ANT=8 LAY=4`` (defaults before the egress room change)
   * - M14
     - ``mtr_io_ingress``
     - ``ANT=8 LAY=4 VEC_W=256 DEPTH=64``
   * - M38
     - ``mtr_admm_wb``
     - ``ANT=8 LAY=4``

M38 was proved at ``ANT=8 LAY=4`` because the full size has about 30,000
partitions. The widths in ``row_of`` come from ``TEN`` and the batch and
tile constants only, which the reduced build keeps, and ``ANT`` and ``LAY``
only set the number of value boxes. M09 was proved again at the same size
after the filter split changed ``mtr_filt_out``. Its fault assigns a zero
one bit narrower than ``read_count``, which is equivalent at any width.
M23 was proved again at the default sizes after the widths of its file
were named.

M14 widens the tenant compare of the ingress beat to ``t[2:0]``. The loop
index stays below four tenants, so its third bit is zero and eqy proved the
row equivalent (50 minutes of wall time on the loaded machine).

M21 moves the completion-queue event info of tenants 1 to 3 by one bit per
tenant. It survives ``backpressure``, which logs no such event on those
tenants, and ``ul_abort_tenant3`` kills it (the error-log entry of tenant 3
after its UL deadline), so the row now names that test.

Two rows survive every test and have no proof. They are the two waivers
the flow allows, marked ``waived`` in the table, and they stay in the
known-issues list until a test reaches them:

* M24 clears bit 71 of a Q.64 variance, which matters only for a variance
  from 128 to 256. ``variance_range`` spreads the layer powers over 15
  octaves at high noise and still does not reach it.
* M26 drops the sign bit of the imaginary part of an LDL matrix entry in
  one product. ``pivot_imag`` (two users 90 degrees apart) does not reach
  an entry that large.

Run time
~~~~~~~~

In ``make ci`` the mutant stage builds and runs nothing before its rows.
Each top-level row verilates its copy of the full-size ``mtr_top`` (about a
CPU minute), compiles the C++ files that its fault changed, links and runs
its one test. The full-size top is verilated without Verilator's DFG pass,
which numbered its temporaries across the whole design, so that a one-line
fault changes only the files that hold the line: of the 26 top-level rows
4 still recompile most files, against 10 with the pass. The generated C++
is compiled at -O1, the Verilator runtime objects and the reference model
library come from ccache and from one build of the model, and each mutant
copy reuses them. The unit rows rebuild two unit testbenches each.

With these builds the mutant stage took about 21 CPU minutes, against 33
before, measured with ``/usr/bin/time`` on a loaded 8-core machine. The
wall time of the whole CI run on two cores is in the README's CI notes.
