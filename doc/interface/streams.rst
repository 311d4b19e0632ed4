.. _streams:

All input streams are consumed by ``mtr_io`` at the rate they arrive, and the
only output that a downstream stall can hold is ``llr_m``. We keep per-tenant
state (rings, packers, credits) behind every shared port, so a tenant's jobs,
errors and resets decide only which of its own beats are kept. ``W`` below is
the beat width ``LLR_BEAT_W`` (512 at full size, 128 in the layout build).

Ingress matching
~~~~~~~~~~~~~~~~

``ul_ant_s_tready`` (all lanes) and ``lay_s_tready`` are high in every cycle
the block is out of reset, whatever the tenants do. ``mtr_top`` drives them
from the synchronized reset, so they are not ports of ``mtr_io``. A beat
presented in cycle t is registered and matched in cycle t+1 against the
receiving job of its tenant in cycle t+1 (defined below). A written vector is counted in
``io_sch_avail`` from cycle t+2, and ``io_sch_rx_done`` pulses in cycle t+2
when the beat ended the receive.

An antenna vector that passes the lockstep check carries tenant T (the common
TID), slot, symbol, ``sos`` and TLAST. The scheduler shows up to two UL jobs
of T, the current one on ``sch_io_rx_*`` and the next one on
``sch_io_rx_next_*``. A beat matched in cycle c is checked against:

* the next job, when c is the cycle of ``io_sch_rx_done[T]`` (a receive of T
  ended in cycle c-1) or ``sch_io_rx_act[T]`` is low;
* the current job in every other cycle.

We call it the receiving job. T has a receiving job while its ``act`` bit is
high and the job has not ended. A new job begins in a cycle where the
receiving job is active and either no job was active in the cycle before or
its jid differs from the jid of the cycle before. It starts with k = 0
accepted vectors.

From the cycle after ``io_sch_rx_done[T]``, the job that was next is shown
as the current one (see the scheduling rules), so it continues without a new
start. A symbol can therefore follow the previous one of the same tenant with
no idle cycle. If the TLAST of job n is presented in cycle t, the first
vector of job n+1 can be presented in cycle t+1, and it is accepted when job
n+1 is on ``sch_io_rx_next_*`` in cycle t+2. When no next job is shown then,
that vector is dropped with code 0.

The rules below are tried in order, and the first that applies decides.

.. list-table:: Antenna vector of tenant T, k vectors accepted so far
   :header-rows: 1

   * - condition
     - outcome
   * - T is in soft reset (``csr_ten_rst`` or ``csr_ten_in_rst``)
     - dropped, not counted
   * - T is discarding and slot and symbol equal the discarded job's
     - dropped, not counted; TLAST ends the discard
   * - T is disabled, or has no receiving job
     - dropped and counted, code 0
   * - slot or symbol differ from those of the receiving job
     - dropped and counted, code 1
   * - k = 0 and ``sos`` is low
     - dropped and counted, code 2
   * - T's ring is full
     - dropped, the receive ends with OVERFLOW, and without TLAST the
       discard starts
   * - TLAST and k differs from nvec-1
     - dropped, the receive ends with LENGTH
   * - no TLAST and k = nvec-1
     - dropped, the receive ends with LENGTH, and the discard starts
   * - otherwise
     - written to T's ring, k increments, and TLAST (then k = nvec-1) ends
       the receive with OK

``sos`` is checked only for the first vector. A beat with a slot or symbol
different from the discarded job ends the discard and is then matched
normally. The discard also starts when a receive that has accepted at least
one vector loses its job before it ends (the receiving job's ``act`` bit
falls or its jid changes). This way the tail of an aborted symbol is thrown
away quietly instead of being logged beat by beat.

A counted drop pulses ``io_csr_cnt_drop[T]`` and sends an ``EL_DROP`` event
with tenant T, the code from the table, tag = the beat's slot and info =
{10'b0, TLAST, ``sos``, symbol[3:0]}. A receive that ends pulses
``io_sch_rx_done[T]`` with ``io_sch_rx_status`` of T set to ST_OK,
ST_LENGTH or ST_OVERFLOW. The dropped vector that ends a receive is not a
counted drop, because its status reports it.

A cycle that fails the lockstep check (some but not all lanes valid, or TID,
TUSER or TLAST differ between the lanes) pulses ``io_csr_host_lockstep`` and
no tenant state changes. A TID of ``TEN`` or above is dropped without being
counted.

Ingress partitions
~~~~~~~~~~~~~~~~~~

Antenna vectors sit in one 1R1W SRAM of ``AING_DEPTH`` (2,048) words of
``AVEC_W`` bits. Tenant T's ring is the word range [``aing_base_T``,
``aing_base_T`` + ``aing_size_T``) from ``csr_host_aing_base`` and
``csr_host_aing_size``. Words are written and read in address order, and the
address after the last word of the range is its first word. The ring is
full when it holds ``aing_size_T`` vectors. The host changes a partition
only while the tenant is not counted (see the host page), and the ring of a
tenant that is neither enabled nor live, or is in reset, is held empty. A
disabled tenant that is still live (``sch_csr_live``) keeps its ring, so its
admitted jobs pop their vectors to the end.

Per cycle at most one vector is written and one popped. Occupancy, reported
as ``io_sch_avail`` of T, is updated at the end of the cycle as
occupancy + written - popped - skipped.

* A pop (``sch_io_rd_valid`` with ``sch_io_rd_tenant``) in cycle c reads the
  head of the ring, and the vector is on ``io_ap_vec`` in cycle c+2. The
  head entry is free from cycle c+1.
* A skip (``sch_io_skip_valid``, ``sch_io_skip_tenant``, ``sch_io_skip_cnt``)
  drops that many vectors from the head. A skip and a pop of the same tenant
  in one cycle remove 1 + cnt vectors, the pop reading the old head. The
  scheduler never pops an empty ring or skips more than the ring holds.
* The full check of a vector uses the occupancy at the start of its cycle,
  so a pop in the same cycle does not make room for it.
* A pop may read the vector written in the cycle before.

The SRAM write is made one cycle after the beat and the SRAM read one cycle
after the pop, both from register stages, so the scheduler's receive and pop
ports do not reach the SRAM address pins. A pop names only an entry that is
counted in the occupancy, and such an entry is written no later than the
cycle of the pop, so its read in the next cycle finds it and the rules above
hold unchanged. A write still in the register stage when its ring is emptied
or reset is completed, and the word is never read.

Layer vectors (``lay_s``) go to a second SRAM of ``LING_DEPTH`` (2,048) words
of ``LVEC_W`` bits, partitioned by ``csr_host_ling_base`` and
``csr_host_ling_size`` in the same way. A ``lay_s`` beat carries one vector
with its tenant, slot, symbol, ``sos`` and TLAST, and is matched with the
rules above against the tenant's DL receiving job, shown on
``sch_io_lrx_*`` and ``sch_io_lrx_next_*`` exactly as the UL jobs are shown
on ``sch_io_rx_*``. The receive ends on ``io_sch_lrx_done`` with
``io_sch_lrx_status``, the ring occupancy is ``io_sch_lavail``, and the
ring is popped and skipped with ``sch_io_lrd_*`` and ``sch_io_lskip_*``
(``io_ap_lvec`` two cycles after the pop). The two rings are independent,
so an UL and a DL job of one tenant can receive in the same cycle, and a
full layer ring ends only the DL receive with OVERFLOW.

A counted ``lay_s`` drop pulses ``io_csr_cnt_lay_drop[T]`` and is not
logged. Drops of both streams add into the tenant's ``CNT_DROP``.

Every ring address is formed as base plus an offset below the size, so an
access can never leave its tenant's partition. The host page checks at
enable that partitions of enabled tenants lie inside the memory and do not
overlap.

The channel estimate stream ``est_s`` is not handled here. It goes straight
to ``mtr_gram``.

LLR packets
~~~~~~~~~~~

Each UL job produces one packet on ``llr_m``. The packet is the job's LLRs as
one bit stream: LLR i of the packet (counting over the vectors in subcarrier
order, within a vector in the order ``mtr_demap`` delivers them) is at packet
bit 6i, and beat b carries packet bits [W b +: W]. Every beat of the packet
has ``llr_m_tdest`` = T, and ``llr_m_tuser`` is zero except on the TLAST
beat, which carries the job status.

* A job that ends with ST_OK (after its last vector) has ceil(6N / W) beats
  for N LLRs. The last beat is zero above the last LLR.
* A job closed by ``sch_io_term`` has floor(6N / W) full beats for the N LLRs
  accepted before the close, followed by one terminating beat that carries
  the remaining 6N mod W bits, zero-padded. A job closed before any LLR
  arrived therefore sends one all-zero beat with TLAST and its status.

One vector from ``mtr_demap`` (``dm_io_valid``, ``dm_io_meta``,
``dm_io_llr``) holds n = layers x q LLRs, where q is 2, 4, 6 or 8 for
QPSK, 16-QAM, 64-QAM and 256-QAM (from the op record's modulation and layer
fields). LLR j is in ``dm_io_llr`` bits [6j +: 6]. LLR j belongs to layer
j / q and is bit j mod q of that layer, so layer 0 comes first and each layer
lists b0, b1 and so on. Bits at and above 6n are ignored. At 16 layers and
256-QAM a vector is 768 bits, 1.5 beats.

Packets and the packer
~~~~~~~~~~~~~~~~~~~~~~

A packet is opened by ``sch_io_open[T]`` with ``sch_io_open_jid``. Opening
reserves one beat of T's egress partition for the packet's last beat. Every
tenant has one packer, which holds the partial beat, and the open packets of
a tenant are filled in the order they were opened. A vector is appended when
its tenant T is out of soft reset and its jid equals the jid of T's oldest
open packet. Any other vector is dropped without a count (its job was closed
or aborted).

A packet closes in one of two ways:

* the vector with the last-of-job bit is appended, and the packet closes with
  ST_OK;
* ``sch_io_term_valid`` names the tenant and the jid of its oldest open
  packet, and the packet closes with ``sch_io_term_status``. A term that
  names any other jid is ignored.

Timing is counted from the cycle a request is at the ports. An open in cycle c
applies to vectors delivered in cycle c+1 or later. A term in cycle c closes
the packet before the vector delivered in cycle c, so that vector and all
later vectors of the job are dropped.

When the last beat of a packet is in the egress SRAM, ``io_sch_closed_valid``
pulses once with the tenant, jid and status. Reports come one per cycle, in
each tenant's packet order. A tenant can have at most two packets that are
opened and not yet reported closed, and the scheduler opens a third only
after the first is reported. A vector of a tenant never reaches ``mtr_io``
in the cycle after an open of that tenant (the array latency is longer).

Egress partitions
~~~~~~~~~~~~~~~~~

The egress SRAM has ``EGR_DEPTH`` beat addresses (4,096 at both sizes) in
two banks of ``EGR_DEPTH`` / 2 words. Beat address a is in bank a mod 2 at
word a / 2.
A word holds the beat and its TLAST and TUSER. Tenant T's partition is the
beat range [``egr_base_T``, ``egr_base_T`` + ``egr_size_T``) from
``csr_host_egr_base`` and ``csr_host_egr_size``, used as a ring like the
ingress partitions. Bit 0 of both settings is ignored (taken as zero), so
consecutive beats of a tenant always alternate between the banks.

The packer writes up to two beats per cycle, one to each bank, so one vector
per cycle at 768 bits never stalls. The last beat of a packet that does not
fit in the cycle (a third beat, or a bank already taken) waits in a tenant
register and is written in a later cycle in which its bank is free. One such
beat is written per cycle, round robin among tenants. Beats that follow it
in the tenant's ring are written at once but leave only after it.

``io_sch_egr_room`` of T is ``egr_size_T`` - used - open, where used counts
beat addresses of T that are written or assigned and not yet read out, and
open counts packets opened and not yet closed. A beat address is assigned
when the packer completes a beat or closes a packet, in the cycle after the
vector or term is at the ports. A beat is read out, and its address freed,
when it is chosen for ``llr_m``, two or more cycles before it is presented
(a four-beat queue sits in front of the output register). The scheduler
issues a batch only when the room covers all the beats the batch can
complete, so the partition never overflows.

A disabled tenant keeps its egress partition while it is live, and its last
packets leave on ``llr_m`` after its jobs have ended. A soft reset does not
remove complete packets either. So that no other tenant is placed on beats
that are still waiting, ``mtr_io`` reports per tenant whether its egress is
busy (``io_csr_egr_busy``). A tenant's egress partition stays in the egress
overlap rule of the host page, and its ``EGR_BASE``, ``EGR_SIZE`` and
``RATE`` stay locked, until its last beat has left (see the registers
section, host page). Its RSV, quantum and other partitions leave the host
checks as soon as it is neither enabled nor live. Beats leave only with
credits, so when the consumer never returns them, only ``rst_n`` frees the
range.

``io_csr_egr_busy`` bit T is registered. It is high in cycle n + 1 when in
cycle n the egress holds any of the following of T:

* an open packet, or an open of cycle n - 1;
* a beat address that is assigned and not yet read out, which includes the
  beats of packets kept by a soft reset;
* a last beat waiting to be written, or a partial beat whose packet has
  closed;
* a beat read out and not yet presented (unless a soft reset has discarded
  it), or presented and not transferred in cycle n;
* a packet begun on ``llr_m`` whose TLAST beat has not been presented, or a
  RESET beat owed.

The bit falls in the cycle after the handshake of T's last beat when
nothing else of T is left. Once T is neither enabled nor live and every beat
of T has been read out, T's pointers return to the partition base. A tenant
that is neither counted nor busy therefore always has an empty partition
with its pointers at its base.

The room uses a copy of ``egr_size_T`` registered one cycle after
``csr_host_egr_size``, which keeps the host page off ``io_sch_egr_room``.
The room is still exact, because the host changes the size only while the
tenant is not counted, and the scheduler reads the room of counted tenants
only.

Credits and llr_m
~~~~~~~~~~~~~~~~~

Each tenant has a 16-bit credit counter. It is zero after ``rst_n``. It is
incremented in every cycle ``llr_credit[T]`` is high and decremented by every
beat of T that transfers on ``llr_m``. In a cycle with both it is unchanged.
A soft reset keeps it. Downstream never holds more than 65,535 unused credits
for a tenant.

A beat of T is presented on ``llr_m`` only while T's counter exceeds the
number of T's beats already presented and not yet transferred, so the
counter never goes negative. One beat per cycle is chosen by the egress
share below. At full rate (TREADY and credits always high) ``llr_m`` sends a
beat in every cycle.

The port follows the AXI4-Stream hold rule. Once ``llr_m_tvalid`` is high,
TDATA, TLAST, TUSER and TDEST stay unchanged and TVALID stays high until the
beat transfers. A beat is presented from an output register, so no
per-tenant condition, reset or credit changes a presented beat.

Egress share
~~~~~~~~~~~~

``llr_m`` cannot carry every tenant at its peak. A vector of 16 layers at
256-QAM gives 768 bits, 1.5 beats (at both build sizes, because a beat is
32 ``LAY`` bits), so two 100 MHz carriers at RATE 100 produce 1.17 beats per
cycle while their vectors arrive, and the port moves at most one, 0.9 with
TREADY low in 10% of cycles. The egress partitions take up the difference.
We give each tenant a share of the port that is set by the RATE registers
alone, so that the backlog a tenant's partition must hold depends on its own
traffic and never on what the other tenants send.

Each tenant T has a weight w_T = max(1, RATE_T) from ``csr_host_rate`` and a
share counter s_T between 0 and w_T. T competes for the next beat when it
has a beat waiting or a RESET beat owed, holds a credit, is out of soft
reset, and the output queue has space. The beat is chosen as follows:

* among competing tenants with s_T > 0, round robin after the tenant chosen
  last;
* when tenants compete but none has s_T > 0, a round ends in that cycle.
  Every counter is set to its weight, and the beat is chosen round robin
  among all competing tenants.

The chosen tenant's counter then drops by one. A round end costs no cycle,
and a tenant without beats or credits leaves its share to the others, so the
port is work-conserving. A counter is cleared by ``rst_n``, while its
tenant is in soft reset, and while its tenant is neither enabled nor live
and its ``io_csr_egr_busy`` bit is low. A disabled tenant whose last beats
still wait therefore competes at its weight until they have left. The
weights are registered one cycle after ``csr_host_rate``, and RATE can
change only while its tenant is neither counted nor busy, so a counter never
exceeds its weight.

The share follows from the round rule. A round cannot end while T competes
with s_T > 0, so in a round during which T competes throughout, T gets
exactly w_T beats and another tenant u at most w_u. Let SW be the sum of the
weights of the tenants that are enabled, have an admitted job not yet
complete or have their egress busy. In any L consecutive choices made while
T competes, at least

   w_T (L - 2 (SW - w_T)) / SW

are T's, and the queue and output register hold at most four beats chosen
before them. This holds whatever the other tenants send, their detector
settings, their credits or their resets.

Egress rule
~~~~~~~~~~~

A tenant's batches wait for egress room only when its own partition is full
(see the batch rules of the scheduler), so the host sizes each UL tenant's
partition for the backlog that its share leaves. The rule assumes that
downstream takes at least 0.9 beats per cycle while beats are presented and
returns T's credits as T's beats arrive. With

* d_T = 0.9 w_T / SW, T's drain in beats per cycle;
* b_T, the beats per vector of T's widest setting (layers x bits per symbol
  x 6 / 32 ``LAY``, at most 1.5);
* N_T, the vectors of T's largest symbol (12 x PRBs, 3,276 at 100 MHz);
* A_T = 256 N_T / RATE_T, the cycles over which that symbol arrives;
* H_T = ``RING_HOLD`` + 2 (n - 1) ``TILE_MAX`` + 2 (SQ - Q_T) + (n - 1)
  (``COST_MAX`` - 1), the window of the host page's ring check, over which
  T's vectors can wait in the ring for the array (n counted tenants, quanta
  summing to SQ);

T's partition must hold

   ``EGR_SIZE`` >= max(b_T RATE_T H_T / 256, b_T N_T - d_T (A_T - H_T))
   + 2 w_T (SW - w_T) / SW + EGR_FIX

where EGR_FIX = 158 beats covers two 72-beat batches, ``EGR_SLACK``, the two
reserved last beats and the four queued beats. The backlog also has to clear
before the next symbol, that is b_T N_T <= d_T ``SYM_CYCLES``, which is the
throughput budget of the carriers split by their weights.

Worked numbers at full size (``SYM_CYCLES`` 11,400, partitions rounded up
to even sizes):

.. list-table::
   :header-rows: 1

   * - tenants, b_T
     - d_T
     - H_T
     - partitions (beats)
     - total
   * - two 100 MHz, RSV 5,700, b = 1.5
     - 0.45
     - 787
     - 1,754 each
     - 3,508
   * - 100, 40, 40, 20 MHz, RSV 3,744, 1,600, 1,600, 800, b = 1.125
     - 0.45, 0.18, 0.18, 0.09
     - 1,351 to 1,535
     - 852, 484, 484, 330
     - 2,150
   * - four 50 MHz, RSV 2,850, b = 1.125
     - 0.225
     - 1,635
     - 594 each
     - 2,376

The two 100 MHz carriers at 256-QAM use 4,914 beats per symbol each against a
share of 5,130. With 256-QAM and 16 layers on all four tenants of the last
two mixes the rule asks for 4,416 and 4,632 beats, more than the 4,096 of
the egress SRAM, because every tenant then buffers the worst ring wait of a
four-tenant array with ADMM neighbours. Such a mix is served, but a tenant's
batches can then wait for egress room at its share, and its ring holds what
the partition cannot.

The first term of the max applies when the tenant's LLR rate is within its
share, and then only the ring wait is buffered. A partition below the rule
never affects another tenant, because the room test holds back only the
tenant's own batches. The host page does not check the rule, because N_T and
b_T are settings of the tenant's jobs and not of the host page.

Tenant soft reset
~~~~~~~~~~~~~~~~~

A soft reset of T discards only what belongs to T's jobs that have not
ended. An UL job ends when its packet is complete, and its packet is
complete once ``io_sch_closed`` has reported its close, which happens when
its last beat is in the egress SRAM. Let r be the first cycle of the reset
(``csr_ten_rst`` high). A packet whose close is reported in cycle r - 1 or
earlier is complete, and its job has ended with the reported status. A close
that would be reported in cycle r or later is never reported, so its packet
is not complete and ``mtr_sched`` ends its job with RESET. ``mtr_io`` loads
its own copy of the reset from ``csr_ten_rst_next`` and
``csr_ten_in_rst_next``, so at its ports r is the cycle after the one with
``csr_ten_rst_next`` high.

While T is in soft reset (``csr_ten_rst`` or ``csr_ten_in_rst`` high):

* T's beats on ``ul_ant_s`` and ``lay_s`` are dropped without being counted,
  and T's rings are empty;
* T's DL packets end as the downlink section states;
* vectors, opens and terms of T are ignored, and no close of T is reported;
* no beat of T is read out of its egress partition;
* credits are kept.

In cycle r the complete packets of T are kept and all else of T in the egress
is discarded: the partial beat, the waiting last beats and every beat of a
packet that is not complete, in the partition or already read out. Closes
are reported in packet order, so the complete packets are always T's oldest
ones, and a complete packet never follows a discarded one. From cycle r + 1
``io_sch_egr_room`` of T is ``egr_size_T`` less the beats of the kept
packets that are still in the partition, and T's next packets are written
behind them.

Kept beats leave on ``llr_m`` in order and unchanged, exactly as without the
reset. They, and a RESET beat owed, keep T's egress busy, so T's egress
partition stays reserved on the host page until they have left, also when T
is disabled. Those already read out (at most five, in the output queue) can
be presented while the reset lasts, and the others are read out after it,
with the egress share and credits as usual. A beat of T already presented
on ``llr_m`` stays there until it transfers.

When the last beat of T presented on ``llr_m`` up to cycle r was not a TLAST
beat and its packet is not complete, the packet is cut. T's next beat after
the reset is then one all-zero beat with TLAST and ST_RESET, sent like any
beat (it needs a credit), and it goes ahead of T's later packets. T owes at
most one RESET beat. A further soft reset before it is sent keeps it and
adds none. When the packet is complete, its remaining beats are kept and no
RESET beat is sent. Packets that are not complete and had not begun on
``llr_m`` are discarded whole.

DL antenna output
~~~~~~~~~~~~~~~~~

``dl_ant_m`` is fed by a FIFO of ``DLQ_DEPTH`` (128) antenna vectors, each
sent as one beat on all four lanes with the same TID, TUSER and TLAST. It
holds two 48-vector DL batches and the vectors still on their way from the
array, so with ``dl_ant_m`` ready a DL tenant's next batch passes the room
test while its current batch issues. DL packets,
their termination and the FIFO room are specified with the downlink.

Requests that meet in mtr_io
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - vector arrives for a full ring, and a pop of that ring in one cycle
     - the vector is dropped with OVERFLOW, the pop is served
   * - vector written, pop and skip of one ring in one cycle
     - occupancy changes by 1 - 1 - cnt
   * - pop of the vector written in the previous cycle
     - served with that vector
   * - credit return and a beat of that tenant transferred in one cycle
     - counter unchanged
   * - term and a vector of the same job in one cycle
     - the vector is dropped, the packet closes with the term status
   * - term of one tenant and a vector of another in one cycle
     - both take effect
   * - last beats of several tenants waiting
     - one written per cycle, round robin, only into a bank the packer
       leaves free
   * - beats of several tenants waiting with credits
     - one beat per cycle by the egress share, round robin among tenants
       with share left
   * - soft reset against a presented beat of the tenant
     - the beat completes, then the rest of its packet follows when the
       packet is complete, or else the RESET beat closes the packet if the
       beat was not the last
   * - soft reset against a beat read out but not yet presented
     - a beat of a complete packet is presented, any other beat is discarded
       and its credit is kept
   * - close report of T in the first cycle of T's soft reset
     - the close is not reported, the packet is discarded and its job ends
       with RESET
   * - ``rst_n`` low against a presented stream beat
     - not accepted, every TREADY is low and ``llr_m_tvalid`` is low

Ports of mtr_io
~~~~~~~~~~~~~~~

Besides the stream ports of the block, other than ``ul_ant_s_tready`` and
``lay_s_tready``, and the ingress and egress port contract, ``mtr_io`` has
these ports.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - csr_host_aing_base, csr_host_aing_size
     - in
     - TEN x (AING_AW + 1)
     - antenna ingress partitions
   * - csr_host_ling_base, csr_host_ling_size
     - in
     - TEN x (LING_AW + 1)
     - layer ingress partitions
   * - csr_host_egr_base, csr_host_egr_size
     - in
     - TEN x (EGR_AW + 1)
     - egress partitions, bit 0 ignored
   * - csr_host_rate
     - in
     - TEN x 8
     - RATE of every tenant, the weights of the egress share
   * - csr_ten_en
     - in
     - TEN
     - tenant enable
   * - csr_ten_rst_next, csr_ten_in_rst_next
     - in
     - TEN
     - soft reset pulse and soft reset in progress of the next cycle,
       registered inside. The copy holds every tenant in soft reset in the
       first cycle after ``rst_n``, in which the ring pointers load their
       partition bases
   * - io_csr_ev_valid, _tenant, _src, _code, _tag, _info
     - out
     - 1, 2, 4, 4, 8, 16
     - ``EL_DROP`` events of ``ul_ant_s``
   * - io_csr_host_lockstep
     - out
     - 1
     - pulse per misaligned antenna cycle
   * - io_csr_cnt_drop, io_csr_cnt_lay_drop
     - out
     - TEN
     - counted drops on ``ul_ant_s`` and ``lay_s``
   * - io_csr_egr_busy
     - out
     - TEN
     - registered, the egress holds something of the tenant (egress
       partitions above)
   * - dlo_io_valid, dlo_io_meta, dlo_io_vec
     - in
     - 1, OPM_W, AVEC_W
     - scaled DL vectors from ``mtr_dlout``
   * - io_sch_dlq_room
     - out
     - DLQ_AW + 1
     - free DL FIFO entries less the reserved ones
