Downlink jobs precode layer vectors onto the antennas in ``mtr_apply`` and scale them in ``mtr_dlout``.
A DL job reads the layer vectors of one symbol from the tenant's layer ring
(``lay_s``, see :ref:`streams`), and every vector becomes one op with
``PATH_DL``. ``mtr_apply`` returns one antenna vector per op, ``mtr_dlout``
applies the tenant's per-antenna gain, and the result goes through the DL
FIFO of ``mtr_io`` to ``dl_ant_m``. One vector per cycle passes through
every stage, and nothing between ``mtr_apply`` and the DL FIFO can stall.

Gain, rounding and saturation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``mtr_dlout`` takes ``ap_dl_valid``, ``ap_dl_meta``, ``ap_dl_job_start`` and
``ap_dl_y``. Antenna a of the vector is ``ap_dl_y`` bits [32a +: 32], {yQ, yI}, 16-bit signed
integers. The tenant T of the vector is the op record's tenant field.

The gain of tenant T and antenna a is the committed register ``DL_GAIN_a``
of T's page, carried on ``csr_cfg_dl_gain`` bits [32 (ANT T + a) +: 32] as
{gQ, gI}. ``mtr_dlout`` selects the gains of T in the cycle c in which the
first vector of a batch (``OPM_FIRST_BIT`` set in ``ap_dl_meta``) arrives
and applies them to every vector of that batch. The vectors of one DL batch
arrive together, with no other DL vector between them. gI and gQ are 16-bit
signed with 14 fraction bits (value = integer / 16384, from -2 to just under
2). The reset value 0x00004000 is a gain of one.

A commit leaves the committed gains as they are and raises
``csr_cfg_dl_gain_pending`` of T, and the copy is made at the start of T's
next DL job (see when settings are sampled in the registers section). A
DL job starts at the vector with ``ap_dl_job_start`` high, which is always
the first vector of a batch. Job ids are not compared. In cycle c the batch
uses:

* the shadow gains ``csr_cfg_dl_gain_shadow`` of T, when ``ap_dl_job_start``
  is high, ``csr_cfg_dl_gain_pending`` of T is high and T is not in soft reset
  (``csr_ten_rst`` and ``csr_ten_in_rst`` low). ``dlo_csr_gain_take`` of T
  then pulses in c + 1, and ``mtr_csr`` copies the shadow gains of cycle c
  into the committed gains and clears the pending flag at the end of c + 1;
* the gains of that copy, when ``dlo_csr_gain_take`` of T is high in c,
  because the committed gains are not yet updated then;
* the committed gains of T otherwise.

Every port between the two units is driven from a register. A commit in
cycle c + 1 raises the pending flag again, and a shadow write that lands in
cycle c stays out of the copy.

For every antenna the product is formed exactly and then rounded:

.. code-block:: text

   pI = yI gI - yQ gQ
   pQ = yI gQ + yQ gI
   rI = (pI + 2^13) >> 14          arithmetic shift
   rQ = (pQ + 2^13) >> 14
   zI = saturate(rI, 16 bits)
   zQ = saturate(rQ, 16 bits)

pI and pQ need 33 bits, so no intermediate value wraps. The output vector
``dlo_io_vec`` holds {zQ, zI} for antenna a in bits [32a +: 32], and
``dlo_io_meta`` is ``ap_dl_meta`` unchanged. ``dlo_io_valid`` is high exactly
three cycles after ``ap_dl_valid``. ``mtr_dlout`` passes every vector on,
whatever its tenant's state. ``mtr_io`` decides which vectors are kept.

Clip counters
~~~~~~~~~~~~~

Antenna a of a vector clips when rI or rQ lies outside [-32768, 32767], so
that at least one of zI and zQ was saturated. A clip of I and Q together
counts once.

Each tenant has one clip counter per antenna, read as ``DL_CLIP_a`` on its
page. A counter is 16 bits wide and saturates at 65,535. It counts the
antenna's clips over every vector of T that ``mtr_dlout`` counts (below),
including vectors that ``mtr_io`` later drops because their job was closed.
A read of ``DL_CLIP_a`` returns the count and clears it. A clip counted in
the same cycle as the clear is kept, and the counter restarts at one.
Counters are cleared by ``rst_n`` and are kept across a soft reset.

Power reports
~~~~~~~~~~~~~

For every counted vector and antenna the output power is
p = zI^2 + zQ^2, an unsigned value of at most 2^31. Per tenant and antenna
``mtr_dlout`` adds p into a 44-bit sum over the vectors of one DL job (a job
has at most 4,095 vectors, so the sum never wraps).

The vector whose op record has the last-of-job bit (``OPM_LASTJ_BIT``)
latches the report. For every antenna, ``DL_POWER_a`` of T becomes bits
[43:12] of the sum including that vector, that is floor(sum / 4096), and the
sum restarts at zero. A report stays until the next one of T replaces it.
It is zero after ``rst_n`` and is kept across a soft reset.

The sum of T restarts (the vector's p replaces the sum instead of being
added) at every vector with ``ap_dl_job_start``, and at the first counted
vector after ``rst_n``, after a latch or after a soft reset of T. The
partial sum of an aborted job is therefore never reported, also when the
next DL job of T has the same job id.

A vector delivered to ``mtr_dlout`` in cycle c is counted when its tenant is
not in soft reset (``csr_ten_rst`` and ``csr_ten_in_rst`` low) in cycle c + 4,
the cycle in which counters and sums are updated. A soft reset lasts longer
than the array latency, so every vector issued before the reset is either
counted before it or falls inside it.

Each report pulses ``dlo_csr_report`` of T in cycle c + 5 with
``dlo_csr_report_jid``, and ``mtr_csr`` keeps the job id and a report count
in ``DL_REPORT``. A counted vector with at least one clipped antenna pulses
``dlo_csr_clip`` of T in the same cycle. Both pulses set interrupt bits of the
tenant page (see :ref:`registers`).

Read port
~~~~~~~~~

Counters and reports stay in ``mtr_dlout``. ``mtr_csr`` reads them one word
at a time. For an APB read of ``DL_CLIP_a`` or ``DL_POWER_a`` it raises
``csr_dlo_rd_valid`` from a register in the first access cycle, with the
tenant, the antenna and ``csr_dlo_rd_sel`` (0 for a clip counter, 1 for a report).
``dlo_csr_rd_data`` holds the word in the next cycle. A clip read clears the
counter at the end of its request cycle.

Ports of mtr_dlout
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ap_dl_valid, ap_dl_meta, ap_dl_y
     - in
     - 1, OPM_W, AVEC_W
     - precoded antenna vector from ``mtr_apply``
   * - ap_dl_job_start
     - in
     - 1
     - the vector is the first of a DL job
   * - csr_cfg_dl_gain
     - in
     - TEN x ANT x 32
     - committed gains
   * - csr_cfg_dl_gain_shadow
     - in
     - TEN x ANT x 32
     - shadow gains, the source of a copy
   * - csr_cfg_dl_gain_pending
     - in
     - TEN
     - a committed copy waits for the tenant's next DL job
   * - dlo_csr_gain_take
     - out
     - TEN
     - pulse, copy the shadow gains of the previous cycle
   * - csr_ten_rst, csr_ten_in_rst
     - in
     - TEN
     - soft reset pulse and soft reset in progress
   * - dlo_io_valid, dlo_io_meta, dlo_io_vec
     - out
     - 1, OPM_W, AVEC_W
     - scaled vector into the DL FIFO, three cycles after the input
   * - csr_dlo_rd_valid, csr_dlo_rd_tenant, csr_dlo_rd_sel, csr_dlo_rd_ant
     - in
     - 1, TEN_W, 1, ANT_IDX_W
     - read request, one cycle
   * - dlo_csr_rd_data
     - out
     - 32
     - read data, one cycle after the request
   * - dlo_csr_report, dlo_csr_report_jid
     - out
     - TEN, 4
     - pulse per latched report and the job id of the report
   * - dlo_csr_clip
     - out
     - TEN
     - pulse per counted vector with a clip

DL packets and the DL FIFO
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each DL job produces one packet on ``dl_ant_m``: one beat per vector on all
four lanes with TID = T, TUSER = {slot, symbol} of the job and TLAST on the
last beat. The FIFO holds ``DLQ_DEPTH`` entries shared by all tenants, and
beats leave in the order they were written.

``sch_io_dopen[T]`` with ``sch_io_dopen_jid``, ``sch_io_dopen_slot`` and
``sch_io_dopen_sym`` opens a packet of T. A tenant has at most two packets
opened and not yet reported closed, and its vectors fill them in the order
they were opened. A vector from ``mtr_dlout`` of tenant T is written to the
FIFO when T is out of soft reset and its job id equals that of T's oldest open
packet. Any other vector is dropped without a count. An open in cycle c
applies to vectors delivered in cycle c+1 or later.

A packet closes in one of three ways:

* the vector with the last-of-job bit is written with TLAST, and the packet
  closes with ST_OK;
* ``sch_io_dterm_valid`` names T and the job id of its oldest open packet,
  and the packet closes with ``sch_io_dterm_status``. When at least one of
  its vectors is already in the FIFO, one terminating entry follows them: an
  all-zero vector with TLAST, TID = T and the job's TUSER. When none is,
  nothing is written, so the packet leaves no trace on ``dl_ant_m``. A term
  that names another job id is ignored;
* T enters soft reset (below).

A term in cycle c closes the packet before the vector delivered in cycle c,
so that vector is matched against the next open packet of T, if any. The
terminating entry of a term in cycle c is written in cycle c+1 ahead of any
vector written in that cycle.

Every close except a soft reset is reported once on ``io_sch_dclosed_*``
with the tenant, job id and status. The report leaves two to five cycles
after the vector or term is at the ports, through a report queue of four
entries, one report per cycle in close order. When a term and a last vector
close packets in the same cycle, the term's report goes first.

FIFO room
~~~~~~~~~

``io_sch_dlq_room`` is ``DLQ_DEPTH`` - stored - reserved, from the state at
the end of the previous cycle. Stored counts FIFO entries written and not
yet read out toward ``dl_ant_m``. An entry is read out up to two cycles
before it is presented, into one of two registers in front of the lanes, so
the FIFO holds up to ``DLQ_DEPTH`` + 2 entries in all. Reserved counts one entry per open packet and
one per terminating entry that a soft reset still has to write. Each packet
therefore always has room for its TLAST entry, whether that is its last
vector or a terminating entry. The scheduler opens a packet only when the
room is at least one, and issues a DL op only when the room covers it
together with every DL op it has issued whose vector has not yet been
written. ``dl_ant_m`` backpressure thus stalls DL issue for every tenant,
and nothing else.

Tenant soft reset
~~~~~~~~~~~~~~~~~

A DL job ends when its packet is complete, and its packet is complete once
its TLAST entry (its last vector, or the terminating entry of a term) is in
the FIFO. The packet stage sees a soft reset one cycle late. With r the
first cycle of the reset (``csr_ten_rst`` high), vectors and terms of T at
the ports up to cycle r - 1 are handled as usual and write their entries up
to cycle r, and those from cycle r on are ignored, as are opens from cycle r
on. A packet whose TLAST entry is written in cycle r or earlier is complete.
Its close is reported as usual, during the reset, and the job ends with the
reported status.

In cycle r + 1 T's open packets are discarded, and their jobs end with
RESET. If the oldest one already had vectors in the FIFO, one terminating
entry (all-zero vector, TLAST, TID = T and the job's TUSER) is written for
it within the reset. These closes are not reported, because ``mtr_sched``
ends the jobs itself. Entries of T already in the FIFO are sent normally, so
a reset never removes beats from the middle of the stream and never touches
another tenant's beats.

dl_ant_m
~~~~~~~~

The head entry is presented on all four lanes at once, lane k carrying
antennas 16k to 16k+15 (antenna 16k+i in bits [32i +: 32] of the lane).
Each lane holds TVALID and its payload until its own TREADY, and the next
entry is presented only after every lane has transferred the current one.
TID, TUSER and TLAST are the same on all lanes. ``dl_ant_m_tvalid`` is low
while ``rst_n`` is low.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - term and a vector of the same job in one cycle
     - the vector is dropped, the packet closes with the term status
   * - term of T and a vector of another tenant with the last-of-job bit in
       one cycle
     - both packets close, the term is reported first
   * - terminating entry and a vector in one cycle
     - both are written, the terminating entry first
   * - open and a vector of the same tenant in one cycle
     - the vector is matched against the packets open before
   * - soft reset of T against T's entries already in the FIFO
     - they are sent
   * - TLAST entry of T written in the first cycle of T's soft reset
     - the packet is complete, its close is reported and the job ends with
       its status
   * - ``dl_ant_m_tready`` low on some lanes
     - those lanes hold, the others do not present the next entry
