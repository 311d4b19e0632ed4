Monterosso-MIMO interface specification
=======================================

Monterosso-MIMO detects uplink layer symbols from 64 antenna samples per
subcarrier and returns 6-bit LLRs, and precodes downlink layer symbols onto
64 antennas. Filters are built inside the block from channel estimates. Up to
four tenants (operators) share the block. Each tenant owns one carrier, one
APB page, one interrupt, its own queues and its own partitions of every
shared memory. One tenant's traffic, errors or reset never change another
tenant's outputs.

This document states everything that is visible at the ports and registers.
The sizes are given for the full build (``ANT`` = 64 antennas, ``LAY`` = 16
layers, ``TEN`` = 4 tenants). The layout build (8 antennas, 4 layers, 4
tenants) scales every stream width and memory as ``rtl/include/mtr_cfg.vh``
states.

Conventions
-----------

* One clock ``clk``. Every input is sampled and every output changes on its
  rising edge.
* Complex samples are packed ``{Q, I}``, I in the low half. A vector of N
  complex values puts element 0 in the low bits.
* Signed values are two's complement. "Round" means round half up: add half
  an LSB, then shift right arithmetically. "Saturate to N bits" clamps to
  [-2^(N-1), 2^(N-1)-1].
* A tenant number is 0 to ``TEN``-1. Per-tenant port vectors put tenant 0 in
  bit 0.

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - clk
     - in
     - 1
     - 320 MHz clock
   * - rst_n
     - in
     - 1
     - asynchronous active-low reset, release synchronized inside (two
       flops)
   * - sym_stb
     - in
     - 1
     - symbol strobe, one cycle, at the start of every OFDM symbol
   * - slot_stb
     - in
     - 1
     - slot strobe, one cycle, coincides with the ``sym_stb`` of symbol 0
   * - ul_ant_s_tdata
     - in
     - 4 x 512
     - four antenna lanes, lane k in bits [512k +: 512], 16 antennas each
   * - ul_ant_s_tvalid, ul_ant_s_tready, ul_ant_s_tlast
     - in, out, in
     - 4
     - one bit per lane
   * - ul_ant_s_tid
     - in
     - 4 x 2
     - tenant, per lane
   * - ul_ant_s_tuser
     - in
     - 4 x 13
     - ``{slot[7:0], sos, symbol[3:0]}`` per lane
   * - est_s_tdata
     - in
     - 512
     - one antenna row of H: 16 layers
   * - est_s_tvalid, est_s_tready, est_s_tlast
     - in, out, in
     - 1
     - TLAST on row 63 of a group
   * - est_s_tid
     - in
     - 2
     - tenant
   * - est_s_tuser
     - in
     - 16
     - ``{slot[7:0], group[7:0]}``
   * - lay_s_tdata
     - in
     - 512
     - 16 layer symbols of one subcarrier
   * - lay_s_tvalid, lay_s_tready, lay_s_tlast
     - in, out, in
     - 1
     - TLAST on the last subcarrier of the tenant's symbol
   * - lay_s_tid, lay_s_tuser
     - in
     - 2, 13
     - tenant, ``{slot[7:0], sos, symbol[3:0]}``
   * - dl_ant_m_tdata
     - out
     - 4 x 512
     - four antenna lanes
   * - dl_ant_m_tvalid, dl_ant_m_tready, dl_ant_m_tlast
     - out, in, out
     - 4
     - one bit per lane, the lanes move in lockstep
   * - dl_ant_m_tid, dl_ant_m_tuser
     - out
     - 4 x 2, 4 x 12
     - tenant, ``{slot[7:0], symbol[3:0]}``
   * - llr_m_tdata
     - out
     - 512
     - packed LLRs
   * - llr_m_tvalid, llr_m_tready, llr_m_tlast
     - out, in, out
     - 1
     - TLAST on the last beat of a job's packet
   * - llr_m_tdest
     - out
     - 2
     - tenant
   * - llr_m_tuser
     - out
     - 4
     - job status on the TLAST beat, zero otherwise
   * - llr_credit
     - in
     - 4
     - one credit per tenant per cycle while high
   * - psel, penable, pwrite
     - in
     - 1
     - APB
   * - paddr
     - in
     - 16
     - byte address, bits [1:0] ignored
   * - pwdata, prdata
     - in, out
     - 32
     - APB data
   * - pready, pslverr
     - out
     - 1
     - APB response
   * - irq_tenant
     - out
     - 4
     - level interrupt per tenant
   * - irq_host
     - out
     - 1
     - level interrupt of the host page

Every stream follows AXI4-Stream: a beat transfers in a cycle where TVALID
and TREADY are both high, and a master holds TVALID and its payload until
the beat transfers.

Numeric formats at the ports
----------------------------

.. list-table::
   :header-rows: 1

   * - quantity
     - format
     - meaning
   * - antenna sample y (``ul_ant_s``)
     - 16-bit signed I and Q, integer
     - the receiver's sample in LSBs
   * - channel estimate H (``est_s``)
     - 16-bit signed I and Q, integer
     - scaled so that y = H s + n, where s is a unit-energy TS 38.211
       constellation point; H[a][l] is antenna a, layer l
   * - layer symbol (``lay_s``)
     - 16-bit signed I and Q, Q3.12
     - value = integer / 4096
   * - DL antenna sample (``dl_ant_m``)
     - 16-bit signed I and Q, integer
     - saturated
   * - LLR (``llr_m``)
     - 6-bit signed
     - positive means bit 0 is more likely
   * - noise variance rho, pivot floor (registers)
     - 32-bit unsigned integer
     - in LSB^2 of y, the scale of H^H H

The filter and detection arithmetic between these points is specified
bit-exactly in the sections on filter build and detection below.

Antenna lanes (ul_ant_s)
------------------------

One antenna vector is 64 antennas of one subcarrier, carried as one beat on
each of the four lanes in the same cycle. Lane k carries antennas 16k to
16k+15, antenna 16k+i in bits [32i +: 32] of the lane. The lanes move in
lockstep. A vector is accepted in a cycle where all four lanes are valid and
their TID, TUSER and TLAST agree. ``ul_ant_s_tready`` is high on all lanes in
every cycle the block is out of reset, so every valid lane beat is consumed
in the cycle it is presented. In a cycle where some but not all lanes are
valid, or where their sidebands differ, every valid lane beat of that cycle
is dropped, the host misaligned-beat counter counts one, and the host error
log gets an ``EL_LOCKSTEP`` entry. Within one tenant, vectors arrive in
subcarrier order from the first PRB of the job, the first vector with
``sos`` set and the last with TLAST set.

The stream sections that follow (ingress matching, partitions, LLR packing,
credits, DL output) are in :ref:`streams`.

.. include:: interface/streams.rst

Descriptors and jobs
--------------------

A tenant pushes a descriptor by writing ``DESC0`` and ``DESC1`` and then
``DESC2`` in its page. The write to ``DESC2`` pushes all three words. The
push either is accepted (the descriptor is admitted and queued) or is
refused with ``pslverr`` high on that write and an ``EL_PUSH`` entry in the
tenant's error log with the cause. A refused descriptor leaves no trace in
the queue, the admitted costs or the completion queue.

.. list-table:: Descriptor words
   :header-rows: 1

   * - word
     - bits
     - field
     - values
   * - DESC0
     - [1:0]
     - type
     - 0 EST, 1 UL, 2 DL
   * - DESC0
     - [15:8]
     - tag
     - returned in the completion entry
   * - DESC0
     - [23:16]
     - target slot
     - slot number modulo 256
   * - DESC0
     - [27:24]
     - target symbol
     - 0 to 13, UL and DL only
   * - DESC1
     - [8:0]
     - first PRB
     - 0 to 272
   * - DESC1
     - [24:16]
     - PRB count
     - 1 to 273
   * - DESC2
     - [3:0]
     - antenna group mask
     - bit k enables antennas 16k to 16k+15
   * - DESC2
     - [12:8]
     - layers
     - 1 to 16
   * - DESC2
     - [17:16]
     - kind
     - 0 MMSE, 1 ADMM, 2 AUTO, 3 ZF: the bank kind an EST job builds, or
       the bank kind an UL or DL job expects
   * - DESC2
     - [21:20]
     - modulation (UL)
     - 0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
   * - DESC2
     - [27:24]
     - ADMM iterations K
     - 1 to 8

Unused bits are ignored. Validation, admission, activation, batches,
deadlines and the completion queue are in :ref:`scheduling`.

.. include:: interface/scheduling.rst

Job status codes
----------------

.. list-table::
   :header-rows: 1

   * - code
     - name
     - cause
   * - 0
     - OK
     - job completed
   * - 1
     - MALFORMED
     - bound bank does not match the job (kind, layers, mask, bundle, PRB
       range)
   * - 2
     - DEADLINE
     - deadline passed before the job completed
   * - 3
     - OVERFLOW
     - a beat of the job found the ingress partition full
   * - 4
     - LENGTH
     - TLAST early or late against the job's vector count
   * - 5
     - PARTITION
     - a cmem access of the job fell outside the tenant's partition
   * - 6
     - RESET
     - tenant soft reset
   * - 7
     - NOT_READY
     - no ready bank at or before the target slot

Coefficient memory and records
------------------------------

.. include:: interface/cmem.rst

Filter build
------------

.. include:: interface/filter.rst

Detection
---------

.. include:: interface/detection.rst

ADMM detection
--------------

.. include:: interface/admm.rst

Downlink precoding and output
-----------------------------

.. include:: interface/downlink.rst

Registers
---------

.. include:: interface/registers.rst

Reset
-----

``rst_n`` resets the whole block. While it is low and for the two cycles of
the release synchronizer, every TREADY output, ``pready`` and every TVALID
output are low, ``prdata`` is zero and no interrupt is raised. All queues,
credits, partitions, counters and banks are empty or zero, every register
holds its reset value. In the first cycle after the synchronized release,
every port accepts transfers: an APB access and a stream beat presented in
that cycle complete normally.

A tenant soft reset (host page ``TEN_RST``) affects that tenant only, and
it discards only what belongs to the tenant's jobs that have not ended. A
job whose packet is complete in its output buffer has ended, with the status
its packet carries: an UL packet is complete once its close is reported to
the scheduler (its last beat is in the tenant's egress partition), a DL
packet once its TLAST entry is in the DL FIFO. Each complete packet is
delivered whole, exactly as without the reset, and its completion entry
keeps its status. The tenant's other queued and active jobs end with
status RESET (one completion entry each, in order), their in-flight results
are dropped, its ingress partitions are emptied and its EST job in the
filter pipeline is cancelled (the bank stays not ready). On ``llr_m`` the
beats of packets that are not complete are discarded, but a beat already
presented completes. If that beat is not the last of its packet and the
packet is not complete, the packet is cut after it by one all-zero beat with
TLAST and TUSER RESET. On ``dl_ant_m`` the entries already in the DL FIFO
are sent, and a packet that is not complete but has entries there is cut by
an all-zero terminating entry. Downstream credits survive the soft reset.
The tenant's configuration, committed and shadow, and its counters and error
log are kept. The soft reset takes effect in the cycle in which the write to
``TEN_RST`` completes and lasts 16 cycles, while ``TEN_RST`` reads one for
that tenant. While it lasts, the tenant's beats on the input streams are
dropped without being counted and pushes to its queue are refused with
``VE_DISABLED``. A beat on ``ul_ant_s`` or ``lay_s`` is judged by the cycle
in which it is matched, one cycle after it is presented. The tenant's
coefficient banks are emptied whatever their state, ready banks included
(coefficient memory, soft reset). The cycle rules
(which packets count as complete, and when their entries are written) are
given in the soft reset parts of :ref:`streams`, of the downlink section and
of :ref:`scheduling`.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - APB write of a tenant configuration register and a slot strobe that
       commits
     - the write lands in the shadow copy at the end of its first access
       cycle. When that cycle is the strobe cycle, the commit takes the value
       before the write and the write waits for the next committing strobe.
       When the strobe falls in the ``pready`` cycle, the write is committed.
       A write of ``COMMIT`` whose first access cycle is the strobe cycle or
       later waits for the next strobe
   * - cmem prefetch read and filter write on one sub-bank
     - the read is served, the write waits for a cycle without a read on its
       sub-bank
   * - credit return and a beat sent on ``llr_m`` for one tenant in one
       cycle
     - both count, the credit counter is unchanged
   * - beats of two tenants on one stream
     - each is matched to its own tenant, order between tenants is free
   * - descriptor push into a full queue
     - refused with ``VE_QFULL``
   * - abort (deadline, overflow) against an in-flight batch
     - ops already issued complete in the array, their results are dropped
       at the packer, the terminating beat carries the abort status
   * - ``rst_n`` against a presented beat
     - the beat is not accepted (TREADY is low in reset)
   * - soft reset against a beat presented on ``llr_m``
     - the beat completes, then the rest of the packet follows when the
       packet is complete, or else a RESET beat closes it
   * - soft reset against complete packets of the tenant in its output
       buffers
     - they are delivered whole and their jobs keep their status
   * - completion-queue pop and a completion posted in one cycle
     - the pop returns the old head, the new entry is appended
