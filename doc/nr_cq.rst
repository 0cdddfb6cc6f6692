=========================================
nr_cq: Completion Queues and MSI-X Events
=========================================

1 Design
========

``nr_cq`` keeps ``Cfg.num_cqs`` CQ contexts (1,024 in the shipped build) and
writes the CQEs that ``nr_rtx`` and ``nr_rsp`` send it into the CQ rings in
host memory, one 64-byte write per CQE, in the order it accepts them. A
context holds the ring base, log2 size, producer and consumer indexes, arm
flag, MSI-X vector and error flag. It lives in a single-port RAM, and the
valid bit of each CQ is kept in flops, so a CQ never created since reset is
recognised without reading the RAM.

A CQE is written at ``base | (pi mod size) * 64``. The ring base is aligned
to the ring size, so the address is an OR and needs no add after the RAM read.
The owner bit (flags bit 7) is set to 1 on the first pass through the ring and
alternates on each wrap. A CQ whose producer index would pass its consumer
index plus its size enters the error state, sends ``UEV_CQ_OVERRUN`` to
``nr_cmd`` and drops every later CQE. An armed CQ is disarmed by its next CQE,
and its vector is requested on ``msix_*`` after the write response of that
CQE returns. A CQE write whose response is an error sends ``UEV_CQE_WR_ERR``
with the CQN to ``nr_cmd``, which raises the CQ error event. The CQ itself
stays usable.

2 Interface
===========

The unit has the following ports besides ``clk`` and ``rst_n``.

=====================  =====  ==========================================================
Port                   Dir    Use
=====================  =====  ==========================================================
``cq_cmd``             in     Create, destroy, query and doorbell (consumer index, arm)
``cq_cmd_rsp``         out    Status of create, destroy and query, no ready
``cq_req``             in     CQEs from ``nr_rtx`` and ``nr_rsp``, with the CQN
``cqe_wr_*``           out    CQE writes (client ``DMA_WR_CQE``)
``uevent``             out    CQ overrun and CQE write error toward ``nr_cmd``
``ev_msix``            in     Async event vector from ``nr_cmd``
``msix_*``             out    MSI-X requests of the block
``sq_done``            out    Send CQE done (QPN, SQ index) toward ``nr_cmd``, two ports
``cq_progress``        out    Next CQE write tag, next tag to be answered, and whether the
                              ``nr_rtx`` port was idle or a CQE was taken from it in the
                              previous cycle, toward ``nr_cmd``
``counters``           out    Counter words 40 to 43
=====================  =====  ==========================================================

The commands behave as follows.

==========  ======================================================================
Command     Effect
==========  ======================================================================
Create      ``BAD_PARAM`` for a CQN beyond the table, a log2 size above 15 or a
            base not aligned to the ring size, ``BAD_RESOURCE`` for a CQ that
            exists, otherwise a cleared context with the base, size and vector
Destroy     ``BAD_PARAM`` for a CQN beyond the table, ``BAD_RESOURCE`` for a CQ
            that does not exist, otherwise the CQ is marked invalid. CQE writes
            already queued still complete
Query       ``BAD_PARAM`` for a CQN beyond the table, ``BAD_RESOURCE`` for a CQ
            that does not exist, otherwise ``OK``. Nothing changes. ``nr_cmd``
            uses it to check the CQs of ``CREATE_QP``
Doorbell    Sets the consumer index and, with ``arm``, arms the CQ. Ignored for a
            CQ that does not exist. No response
==========  ======================================================================

``cq_cmd_ready``, ``ev_msix_ready`` and ``cq_req_ready`` are low in reset and
rise one cycle after it. ``msix_valid`` is also gated by the synchronized
reset, a flop, so it is low from the first clock edge with ``rst_n`` low.

The counters are assigned as follows.

=====  ============================================================
Index  Event
=====  ============================================================
40     CQE accepted for writing
41     CQ entered the overrun error state
42     MSI-X request taken on ``msix_*`` (CQ and async events)
43     CQE dropped (CQ absent, in error, or the one that overran)
=====  ============================================================

3 Structure
===========

Every operation takes two cycles. The first reads the context RAM, and the
second computes the new context, writes it back and, for a CQE, pushes the
write into a four-entry queue. A new operation starts only when none is in its
second cycle, so two CQEs of one CQ never need forwarding. Commands and
doorbells go ahead of CQEs, and the two CQE sources are served round robin.

Each CQE write carries an 8-bit tag. When the CQE was for an armed CQ, its
vector is parked on the tag and moved to a four-entry vector queue when the
write response of that tag returns. The MSI-X port takes the async event
vector from ``nr_cmd`` first and CQ vectors after it, and holds each request
in a register until ``msix_ready``.

The CQN of each tag is written into a 256 x 10 ``nr_ram_1r1w`` when the CQE
is accepted. A write error response sets the tag's bit in a 256-bit error
map and leaves the tag counted as outstanding, so the tag is not reused and
the map cannot overflow. The lowest set bit is taken, its CQN read from the
RAM, and the ``UEV_CQE_WR_ERR`` event formed. An overrun event goes first on
``uevent``. While an error event is formed or waits, no CQE starts, so no
overrun can arise behind it and the event at the port never changes before
``nr_cmd`` takes it. The error bit and the tag are released when the event
is taken. An armed CQ's vector is still requested after an error response,
because the response has returned.

A CQE from ``nr_rtx`` also writes its QPN and SQ index into a 256 x 32
``nr_ram_1r1w`` on its tag. One cycle after the write response of such a tag,
whatever its status, port 0 of ``sq_done`` reports them, and port 1 reports a
send CQE in the cycle it is dropped. ``nr_cmd`` uses the reports to hold the
flush done event of a QP until its last flushed WR has completed. The ports
have no ready.

Write responses of ``DMA_WR_CQE`` return in tag order, which the assertion
``a_answer_order`` checks, so a register that counts them holds the tag of
the next response. ``cq_progress`` carries it with the next tag to be issued
and two flags of the ``nr_rtx`` port, all from registers. A CQE taken from
``nr_rtx`` in cycle *t* has its tag, or has been dropped, by cycle *t* + 2.
``nr_cmd`` uses these to hold a flush done event until every CQE that
``nr_rtx`` sent before it has its write response.

4 Rates and conflict stalls
===========================

The context RAM allows one operation every two cycles, so CQEs are written at
up to one every two cycles. The rates needed by the performance targets of
the requirements are compared with it below. The needed rates follow from
the targets, and the unit rate from the structure above. Neither has been
measured at the top level.

=========================================  =====================  =====================
Case                                       CQEs needed            Unit rate
=========================================  =====================  =====================
64-byte RDMA Writes, one packet every 3    At most one every 3    One every 2 cycles
cycles, every WR signaled                  cycles per engine
RDMA Write at PMTU 4096, 64 QPs            At most one per 65     One every 2 cycles
                                           cycles
=========================================  =====================  =====================

Commands and doorbells take the same two cycles. With every WR signaled, the
unit keeps one cycle in six for them at the rate of the first row. A write
response latency of up to 756 cycles is covered by the 252 CQE writes that
may be outstanding at one CQE every 3 cycles.

A new CQE waits:

* while a command or doorbell is waiting, because they go first;
* while the write queue holds three entries or 252 CQE writes await their
  response (failed writes whose event has not been taken count as waiting);
* while an overrun event has not been taken by ``nr_cmd``;
* while a CQE write error event is formed or waits for ``nr_cmd``;
* while four MSI-X requests are owed (parked, queued or at the port).

5 Verification
==============

The unit has no testbench of its own and is exercised by the top-level tests.
The SymbiYosys harness of the formal document (section ``nr_cq``) covers the
query command and the write error event. Both of its tasks pass at a depth
of 13 cycles (``make formal``, run here with the ``nr_cq.sby`` tasks alone),
and the cover task reaches a taken write error event at step 12.

6 Not built
===========

* Destroying a CQ does not wait for its CQE writes already queued.
* Tags are reused in order, so an error bit is safe only while write
  responses return in request order, as they do for the single write ID of
  ``DMA_WR_CQE``.
* Timing at 400 MHz has not been checked.
