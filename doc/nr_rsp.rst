==========================
nr_rsp: Responder checks
==========================

1. Design
=========

``nr_rsp`` checks every request packet of a responder QP against its slice,
updates the slice, and places the payload of Sends and RDMA Writes in host
memory. It is built from six blocks.

* ``nr_rsp_pipe`` holds the input queues, the slice RAM and the four-stage
  slice pipeline. Request packets, RQ doorbells, slice commands (FILL,
  MODIFY, READ, FREE) and RQ flush steps are all operations of this pipeline,
  so packets, doorbells and slice commands take effect in arrival order for
  each slot.
* ``nr_rsp_check`` is the combinational check and next-state logic of stage S2.
* ``nr_rsp_place`` is the placement queue. Every packet that leaves the
  pipeline takes one entry, in pipeline order, and keeps it until its
  completion stage has finished with it.
* ``nr_rsp_queues`` holds the translation, Read/Atomic and receive WQE
  queues beside the placement queue and issues the receive WQE reads.
* ``nr_rsp_xlat`` captures receive WQEs and sends the translation requests of
  the placement queue to ``nr_mpt``.
* ``nr_rsp_done`` writes the receive completions of the placement queue.

Every response obligation (ACK, NAK, Read, Atomic, duplicates) leaves on
``rsp_op`` in placement-queue order, which is pipeline order, so the
obligations of one QP are in PSN order.
The port carries the obligations of every QP, so an obligation that
``nr_rdat`` does not take holds the placement queue, and with it the packets
of every QP behind it (the ``nr_rdat`` datasheet, section 3.11).

QP errors found by ``nr_rdat`` (a Read or Atomic beyond
``max_dest_rd_atomic``) arrive on the internal ``rdat_error`` channel. The
following table lists the two channels between the units.

==============  =========  ================  ===================================
Channel         Direction  Type              Use
==============  =========  ================  ===================================
``rsp_op``      To         ``nr_rsp_op_t``   Response obligations in PSN order
                nr_rdat                      per QP
``rdat_error``  From       ``nr_uevent_t``   ``UEV_QP_ERROR`` for a QP that
                nr_rdat                      ``nr_rdat`` has stopped
==============  =========  ================  ===================================

2. Slice pipeline
=================

2.1 Stages
----------

The pipeline has four stages. S0 is the issue cycle and has no register.

=====  ====================================================================
Stage  Work
=====  ====================================================================
S0     Choose a flush step if one waits, else the older of the request
       queue head and the slice command queue head, and read the slot's
       slice from the one-port RAM
S1     Slice data from the RAM, S3 forwarding mux, Read response counts for
       the five path MTUs
S2     Checks in the order of section 3, next slice, work item
S3     Slice write, 32-bit carry into the high word of the write VA,
       hand-off to the placement queue, slice READ return
=====  ====================================================================

2.2 Stalls and forwarding
-------------------------

S0 issues an operation only when all of the following hold. These are the
only stalls of the pipeline, and no stage after S0 ever waits.

#. S1 is empty. Issues are therefore at least two cycles apart, and S1 and S2
   are never occupied in the same cycle.
#. S3 does not write the slice RAM in this cycle, because the RAM has one
   port.
#. The placement queue and each of its side queues have more free entries
   than there are operations in S1 to S3 that can still hand off work. A
   MODIFY, an RQ doorbell or a flush step also needs the 4-entry flush-step
   queue to have room for every such operation, counting the one it frees.

The only forward is from S3 into S1. When S3 writes the slot that S1 holds,
S1 takes the S3 image instead of the RAM data. S3 holds the operation issued
two cycles before the S1 operation, which read the RAM one cycle before that
write, so without the forward it would see stale state. No forward from S2
exists, because S2 is empty whenever S1 is occupied. An operation issued
three or more cycles after another reads the RAM after its write.

Request packets and slice commands arrive on two queues. Each accepted item
carries a 4-bit arrival tag, and S0 takes the older head. A slice command
and a request accepted in the same cycle carry the same tag, and the slice
command goes first.

2.3 Rates
---------

The pipeline sustains one operation every two cycles and takes bursts of one
descriptor per cycle into a 4-entry request queue. RQ doorbells and slice
commands use the same issue slots as packets.

The following table lists the RAMs and their accesses against these rates.

=================  ===========  =========  ==========================================
RAM                Words        Width      Accesses
=================  ===========  =========  ==========================================
Slice              num_slots    500 bits   One port. One read in S0 and one write in
                                           S3, each at most once per two cycles
Acknowledgement    64           98 bits    1r1w. Write at allocation, read by A1
Completion         64           191 bits   1r1w. Write at allocation, read by C1
Receive wr_id      64           64 bits    1r1w. Write at WQE capture, read by C1
=================  ===========  =========  ==========================================

3. Checks
=========

3.1 Order and outcome
---------------------

The checks run in S2 in the order of the table. The first failing check
decides the outcome.

===  ==========================  ===============================================
No.  Check                       Outcome on failure
===  ==========================  ===============================================
1    State is RTR, RTS or SQD,   Dropped and counted, RX span freed
     and the slot has no
     placement error latched
2    P_Key                       Dropped and counted
3    Source path                 Dropped and counted
4    PSN class                   See section 3.2
5    Opcode sequence and         NAK invalid request at the packet PSN, QP error
     payload length              event
6    Per-QP enable for Write,    NAK remote access at the packet PSN (invalid
     Read or Atomic              request for an Atomic), QP error event
7    Receive WQE posted (Send    RNR NAK with the QP's minimum RNR timer code at
     first/only, Write with      the packet PSN. Only the NAK-sent flag changes
     Immediate)
===  ==========================  ===============================================

The P_Key check compares ``desc.pkey`` with the entry of this unit's own copy
of the P_Key table at the path's P_Key index. The low 15 bits must be equal
and not zero, and at least one of the two must have the membership bit set.
An index beyond the table fails. The table is written from ``tbl_wr`` at
``REG_PKEY_TABLE`` and every entry resets to 0xFFFF.

The source path check compares the packet's local GID index with the path's
SGID index and the last four bytes of the source IP with the last four bytes
of the path DGID (the whole address for IPv4). A packet from the alternate
path is dropped, except while a migration is being loaded (below).

The slice keeps the path migration state, loaded by FILL and by a MODIFY
with ``ATTR_PATH_MIG_STATE``. A request that passes the state and P_Key
checks with MigReq set while the state is Armed raises ``UEV_MIG_REQ`` with
its slot and QPN and is then checked and answered as usual, with the source
path check passed. The slice state becomes Loading (code 3, which no command
can set) at once, so the event is raised once. While the state is Loading
the source path check is passed by every request, because the peer has
already moved and ``nr_cmd`` still has to read the alternate path from the
host image. The MODIFY of the migration (``ATTR_AV`` and
``ATTR_PATH_MIG_STATE`` with Migrated) loads the new path and ends Loading.
Until then the answers leave on the old path. The event leaves from the
acknowledgement stage in packet order, and a QP error of the same packet
takes its place.

An atomic whose VA is not 8-byte aligned fails check 5. The payload length
rules are: first and middle packets carry exactly one PMTU, last and only
packets at most one PMTU, a Send last at least one byte, and a Write's
packets add up to the RETH DMA length.

3.2 PSN classes
---------------

The class comes from ``psn - ePSN`` modulo 2^24.

=============  ===============================  =====================================
Class          Condition                        Action
=============  ===============================  =====================================
Expected       Difference zero                  Remaining checks, then execution.
                                                Clears the NAK-sent flag
Duplicate      Difference in the 2^23 below     Send or Write: ACK at ePSN - 1 with
               ePSN                             the current MSN, never placed again.
                                                Read: ``RSPOP_DUP_READ``. Atomic:
                                                ``RSPOP_DUP_ATOMIC``
Out of         Any other difference             NAK sequence error at ePSN if the
sequence                                        NAK-sent flag is clear, then sets
                                                the flag. Dropped otherwise
=============  ===============================  =====================================

An RNR NAK sets the NAK-sent flag, so the packets already sent behind the
refused one draw no sequence-error NAK while the requester waits out the RNR
timer. The flag is cleared when the expected PSN is accepted.

3.3 State update
----------------

An accepted packet advances ePSN by one, or a Read by its response count
(the DMA length divided by the PMTU and rounded up, at least one). MSN
advances on the last or only packet of a Send or Write, and on every Read
and Atomic. A Send first or only packet and a Write with Immediate consume
the receive WQE at ``rq_ci``. The send-in-progress and write-in-progress
flags, the received byte count, and the write VA, rkey and remaining length
track the message in progress. An RQ doorbell sets ``rq_pi``.

Every new Read and Atomic also takes the next number of the QP's Read/Atomic
sequence, which counts modulo 32 and is passed to ``nr_rdat`` as
``ring_index``. Its low four bits select the ring entry, and ``nr_rdat`` also
uses it to count the Reads and Atomics ahead of a new one. The slice keeps
the ring head and the ring count, which saturates at 16 and tells how many
entries before the head belong to the current QP. Every obligation carries
both, so a duplicate Atomic is matched only inside that window. FILL loads
them, a MODIFY to Reset clears them, and a slice READ returns ``ring_head``,
``ring_tail`` (head less count) and ``ring_count``.

A MODIFY to Reset keeps the fields that ``CREATE_QP`` set (QPN, PD, receive
CQ, RQ base, RQ log depth and log stride) and clears every other field of the
slice. The RQ indices therefore start again at 0, the destination QPN and
path are loaded again by the next transitions, and the migration state is
Migrated (code 0), as after ``CREATE_QP``. The move also clears the error
latch of section 4.2.

3.4 RQ flush
------------

A QP in Error completes every posted receive WQE with ``WC_WR_FLUSH_ERR`` in
index order. A MODIFY that leaves the QP in Error, an RQ doorbell to a QP in
Error and a flush step each take the WQE at ``rq_ci`` (if ``rq_ci`` differs
from ``rq_pi``), advance ``rq_ci`` and hand a flush entry to the placement
queue. If WQEs remain, S3 queues another flush step for the slot. The flush
entry reads the WQE for its ``wr_id`` and writes its CQE in queue order, and
frees no RX span. A packet entry stopped by an earlier error that consumed a
WQE completes that WQE with a flush error too.

A Send consumes its WQE at its first packet, so a Send in progress
(``send_busy`` set) owns the WQE at ``rq_ci - 1``. Every way of stopping such
a Send completes that WQE exactly once, ahead of the WQEs after it.

* A move to Error hands a flush entry for ``rq_ci - 1`` to the placement
  queue before the one for ``rq_ci``. This entry consumes no WQE, so it
  writes no CQE if an earlier error of the slot poisons it.
* An invalid request or access NAK from the checks (section 3.1) that stops
  a Send in progress completes that WQE with ``WC_WR_FLUSH_ERR`` in its own
  entry.
* A placement error on a packet of the Send completes the WQE in the failing
  entry with the status of section 4.2, and an error on an earlier packet
  completes it in the poisoned first packet of the Send. The slot then has
  its entry-stop latch set, and the move to Error adds no entry for
  ``rq_ci - 1``.

The move to Error and the NAK entry clear ``send_busy`` and the received byte
count. An ``nr_rdat`` error sets the error latch but not the entry-stop latch,
so the WQE of a Send cut that way is flushed by the move to Error. A Write
with Immediate consumes its WQE at its last packet and owns none while in
progress. A move to SQ Error drops requests without a flush, and the Send in
progress keeps its WQE until it resumes after a move back to RTS or until a
move to Error flushes it.

4. Placement
============

4.1 Placement queue
-------------------

The placement queue has 64 entries. Four pointers walk it in order:
the translation stage, the RX buffer release, the acknowledgement stage (A1,
A2) and the completion stage (C1, C2). Entry state that is updated out of
order (translation requests outstanding, payload writes outstanding, writes
whose data is still in the RX buffer, error, poison, released) is kept in
flops per entry, with the entry's RX span.

Receive WQE reads are issued at allocation, through a 4-entry queue and a
two-stage 64-bit address add, so many are in flight. The WQE is read at
``rq_base + (index mod depth) * (64 << rq_log_stride)``, for the smaller of the
stride and 272 bytes. Every packet of a Send reads its WQE again, rather than
keeping SGE lists per QP.

The translation stage takes entries in order. A Write asks ``nr_mpt`` for
its rkey, VA and length with ``ACC_REMOTE_WRITE``. A Send walks the SGE list
of its WQE from SGE 0 to find the bytes of the packet at its message offset
and asks for each SGE span with ``ACC_LOCAL_WRITE``. A plain Write takes
two cycles in this stage, and the Send walk costs five cycles per SGE.
Translation responses return by tag, one piece per page or 4 KB span, and
each good piece becomes one ``DMA_WR_PLACE`` write from the RX buffer.

4.2 Acknowledgements and errors
-------------------------------

A1 takes the entry at the acknowledgement pointer once every translation of
the entry has answered and every payload write of it has its write response.
A2 then sends the entry's response obligation. A packet is therefore
acknowledged only after its access check has passed and its data is in host
memory. Entries are acknowledged in queue order, which is pipeline order, so
the writes of every earlier packet of the QP have their responses as well,
and an ACK never covers data that a later write error response loses. An ACK
is sent for every accepted packet with AckReq set and for every duplicate
Send or Write. Reads and Atomics wait behind the same pointer, which also
gives the rule that a Read or Atomic reaches host memory only after every
earlier payload write of its QP has its response.

A translation error, a receive WQE whose SGEs end before the packet, a WQE
with more than 16 SGEs, or an error write response (SLVERR or DECERR) on a
payload write turns the entry's response into a NAK at the packet PSN, with
the MSN of the last message completed before the packet. The following table
gives the NAK code and the status of the receive CQE for each error. An entry
keeps the first error it records.

=============================================  ==================  ======================
Error                                          NAK code            Receive CQE status
=============================================  ==================  ======================
Translation failure                            Remote access       ``WC_LOC_PROT_ERR``
Receive buffer too short, or over 16 SGEs      Invalid request     ``WC_LOC_LEN_ERR``
Error response on a payload write              Remote operational  ``WC_LOC_QP_OP_ERR``
=============================================  ==================  ======================

The error stops the slot in the cycle it is found: when the translation
stage finishes the entry, when a translation piece fails, or when the write
response arrives. An obligation that the checks already made fatal (section
3.1) stops the slot when it enters the queue. The stop sets an error latch
for the slot one cycle later, and the latch drops every later packet of the
slot in S2. Every younger entry of the slot already in the queue, and an
entry that passed S2 before the latch was set, is poisoned. A poisoned entry
issues no further payload write, loses its response, and completes only a
receive WQE it consumed, with a flush error. No packet after the failing
one is therefore written to host memory, except a payload write that was
already issued when a write error response arrived. A2 raises
``UEV_QP_ERROR`` for the failing entry when it sends the NAK. A stop from
the placement queue also sets the slot's entry-stop latch, which section 3.4
uses. Both latches are cleared by FILL and by a MODIFY to Reset. Packets
that passed S2 before the latch was set have already advanced the slice
(ePSN, MSN, ring fields), so those fields of a stopped QP are not used again
before it is reloaded.

A Send longer than its receive buffer is a case of this rule. The packet
whose bytes run past the last SGE writes the part that fits and draws the
NAK invalid request, its receive WQE completes with ``WC_LOC_LEN_ERR``, and
the rest of the Send and every later request of the QP are not placed.

An error from ``nr_rdat`` is raised on ``uevent`` unchanged and sets the same
latch, so packets of the slot that reach S2 afterwards are dropped. Entries
already in the placement queue keep their responses, which ``nr_rdat``
drops for a stopped QP. A placement error goes first when both are waiting,
and an ``nr_rdat`` error keeps the port once it is offered, so the event
never changes under stall.

4.3 Completions and releases
----------------------------

C1 takes the oldest entry once it is acknowledged, which implies that every
payload write of it and of the entries before it has its write response. C2 writes the receive CQE of
the last packet of a Send (``WC_OP_RECV``) or of a Write with Immediate
(``WC_OP_RECV_RDMA_IMM``). An entry with a
placement error and a receive WQE completes with ``WC_LOC_PROT_ERR`` or
``WC_LOC_LEN_ERR``.

RX spans are freed by a release pointer that runs ahead of the
acknowledgement pointer, also in queue order. It passes an entry once every
translation of the entry has answered and ``nr_dma`` has reported the data of
every payload write of it read out of the RX buffer (``wr_read_valid``,
``nr_dma`` datasheet, section 3.3), and frees the entry's span as it passes.
The span is therefore not held for the host write latency. A write error
response that comes later still turns the entry's response into a NAK,
because the response obligation is decided at A2 from the write responses.
C1 takes an entry only after the release pointer has passed it. Every RX
span is freed exactly once, also for dropped packets and for packets without
payload, which the release pointer passes as soon as they are queued.

The following table gives the hold times of RX buffer rows measured with the
testbench row probe in ``unkind_host_timing`` (seed 3, 24 recovery messages,
host writes answered after 1,500 cycles, engine a, the windows of 10,000
cycles that end at cycles 50,000 to 80,000). Hold is from the descriptor reaching
``nr_ctx`` to the release, and the last column is from the last placement
read of the span to the release. The first row was measured with the spans
freed by C2.

=========================== ==================== =========================
Release point               Hold (cycles)        After the read (cycles)
=========================== ==================== =========================
C2 (write responses)        2,542 to 5,380       1,516 to 3,426
Data read by ``nr_dma``     917 to 2,608         28 to 50
=========================== ==================== =========================

``hold[slot]`` is set
in the cycle a request or RQ doorbell is accepted, and when a MODIFY hands
off flush work. It is cleared when the last item of the slot leaves the
unit.

5. Counters
===========

The unit drives eight event counters, listed in the table. Index ``n`` is
register counter ``24 + n``.

=====  ====================================
Index  Event
=====  ====================================
0      Packet accepted
1      Dropped on QP state or error latch
2      Dropped on P_Key
3      Dropped on source path
4      Sequence-error NAK sent
5      Duplicate request
6      RNR NAK sent
7      Invalid request or access NAK from
       the checks
=====  ====================================

6. Verification
===============

The testbench ``nr_rsp_tb`` drives six QPs on slots that share low address
bits, against a sequential model of the checks, placement and completions
written from this specification. Closed-loop requesters react to the model's
NAKs and RNR NAKs by going back to ePSN. The stimulus mixes multi-packet
Sends and Writes, Writes with Immediate, Reads (some of 70,000 bytes, 69
responses at PMTU 1024), Atomics, back-to-back bursts, duplicates, lost
packets, P_Key and source mismatches and RQ doorbells, and ends four QPs
with an opcode-sequence error, a disabled Atomic enable, a bad rkey and a
short receive buffer. The translation model answers out of order across
slots.

The testbench checks every response obligation per QP, every CQE with the
ordering rule for write responses, every RX span release, the error events,
the placed bytes and the final memory image, the flush completions after
each error (the testbench moves a QP to Error on its error event, as the
command unit does), ``hold`` against open writes, every Read and Atomic
obligation against the open payload writes of earlier packets of its QP, and
ePSN, MSN, ``rq_pi``, ``rq_ci`` and the NAK-sent flag through slice READs.

Every run starts with a first stream that is cut by a reset in mid-traffic,
checks that no port is ready or valid while the reset is held, and then runs
the checked stream from a fresh model, with a slice FILL as the first access
after the reset.

A rate run then reloads one QP and sends 200 64-byte Writes back to back
with every other port always ready and each write response returned 5 to 24
cycles after its request, oldest first. It requires them to be accepted at
no more than two cycles each, and measures 392 cycles. When the write model
picked a random open write instead, the placement queue filled on a few
seeds and the rate check failed for lack of write responses.

Waiting for write responses before the ACK does not change the occupancy of
the placement queue, because an entry already stayed until C1, and C1 has
always waited for the write responses. It adds the host write latency to the
time from a request to its ACK at the requester. In the 64-byte Write case of
the stated targets (one packet every 3 cycles over 1,024 QPs), the ACK comes
about 110 cycles later with the 100-cycle write latency of the testbench host
model (write issue, one data beat and the write response), so the
requester holds about 37 more tracker records, 487 instead of about 450 of the
pool of 1,024. The pool covers a write latency of up to about 1,700 cycles at
that rate. This is a calculation and has not been measured.

After the rate run, an ``nr_rdat`` error for one QP is offered with a
Write of the same QP right behind it. The testbench checks that the event is
raised once, that the Write is neither acknowledged nor placed, and that the
RQ is flushed after the move to Error. Every Read, Atomic and duplicate
obligation is also checked for its ring number and window against the
model. With the latch not set by ``nr_rdat`` errors, this case fails on
seeds 1 to 3.

A write error case follows. QP 0 is reloaded and sent six 64-byte Writes,
each with AckReq. The write of one of them, chosen by the seed, is answered
with an error response 400 cycles after its request, long after the writes
of the later packets have their responses. The testbench checks that only
the packets before it are acknowledged, that it draws a NAK remote
operational error with the MSN before it, that the error event is raised
once, and that nothing after it is acknowledged. With the acknowledgement
taken before the write responses, this case fails on seeds 1 and 2 with an
ACK at the failing packet's PSN.

The drain check waits for every expected CQE and for 8 cycles after a move
to Error, because the flush work of the MODIFY raises ``hold`` only when it
reaches S3. Without that wait a flush could still run into the rate run.

Seeds 1 to 10 pass.

The bad-rkey and short-buffer QPs are each followed, right behind the
failing packet, by the rest of the failing message and a one-packet Write
to the top 4 KB of the QP's region, which no other Write reaches. Any
placement write there fails the test. With the slot stopped only when A2
raises the error, every one of seeds 1 to 3 fails with a write of that
Write. With the stop taken when the error is found, seeds 1 to 10 pass.
Packets behind the failing one pass S2 before the error is found and
advance the slice, so the ePSN, MSN, ring and NAK-sent fields of a QP
stopped by an error are not compared with the model. Its RQ indices are.
Four deliberate faults were each caught: no NAK-sent flag, no S3 forward, a
CQE before the write responses, and, in an earlier form of the unit, an
early clear of a per-slot placement-busy output.

With A1 not waiting for the write responses of its entry, applied to a copy,
seeds 1 and 2 each fail the Read and Atomic order check of the testbench
(a Read or Atomic obligation before the write response of an earlier packet
of its QP), and, with that check disabled, the ``read_after_writes``
assertion of ``nr_rsp_place``. Without the fault, seeds 1 to 3 pass with
both in place.

Two groups of cases follow the write error case. In the first, QP 1 is
moved to Reset, read back, and taken through Init and RTR to RTS with images
that hold only the QPN, the state and the fields under each mask. The slice
READ after the Reset must return zero indices and the receive CQ, RQ base
and RQ sizes of the QP's FILL, which every slice READ of the testbench
compares. A 600-byte Send with Immediate must then read its WQE at index 0
of the QP's own ring, be placed, and complete on the QP's CQ. With the whole
slice cleared on Reset, seeds 1 to 3 fail with a receive WQE read at
address 0 and an invalid request NAK.

In the second group, four QPs each complete one Send and have the next one
cut after two packets: by a move to Error, by a Write first inside the Send,
by an ``nr_rdat`` error, and by a third packet that runs past the receive
buffer. The rest of the Send is delivered after the move, and one more WQE
is posted. The WQE of the cut Send must complete once, with
``WC_WR_FLUSH_ERR`` (``WC_LOC_LEN_ERR`` for the short buffer), ahead of the
flush of the later WQEs. With the flush starting at ``rq_ci``, seeds 1 to 3
fail at the first case with the flush of WQE 2 where WQE 1 is expected.
With the entry-stop latch taken as never set, applied to a copy, seeds 1
and 2 fail in the short-buffer case with a second CQE for the WQE that
the failing packet had completed. Seeds 1 to 10 pass with both groups.

The testbench sets no MigReq bit, so the migration request of section 3.1 is
run only at the top level. There, ``path_migration`` seed 1 with
``+ack_tick=256`` passes: the responder migrates on the first request from
the alternate path, acknowledges the resent Write 295 cycles after its last
packet and raises path migrated. The suite line of ``path_migration`` runs
without that plusarg. Seeds 1 to 3 of this testbench pass.

7. Not built
============

* The Send invalidate opcodes are handled as plain Sends.
* The placement queue retires in order across QPs, so a slow translation or
  write response of one QP delays the acknowledgements and completions of
  others.
* A write error on a Send's payload is not reached by the testbench, so the
  ``WC_LOC_QP_OP_ERR`` completion is checked by reading only.
* The flush completion of a stopped packet entry that consumed a WQE is not
  reached by the testbench stimulus.
