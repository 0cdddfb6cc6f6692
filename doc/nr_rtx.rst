=====================================
nr_rtx: Outstanding-Request Tracker
=====================================

1 Design
========

``nr_rtx`` keeps a record for every message ``nr_req`` has accepted and not yet
completed. The records of a QP form a FIFO list in PSN order, held in a pool of
``Cfg.num_records`` records with their SGEs in a pool of ``Cfg.num_sges``
entries. Each slot has a tracker slice with the list head and tail, the oldest
unacknowledged PSN, the newest acknowledged PSN, the newest sent PSN, the next
new PSN, the restart-pending flag with its restart and recovery PSNs, the
RNR-wait, expiry and drop flags with the saved SQ index, the status kept for the
first WR of a flush, the retry and RNR counters and limits, the outstanding
Read/Atomic count and ``max_rd_atomic``, the credit-wait, fence-wait and
window-wait flags, PMTU, ACK timeout code, migration state, SCQ, signaling
mode, PD, QPN and state.

The unit is built from the modules in the following table.

==================== ==========================================================
Module               Contents
==================== ==========================================================
``nr_rtx``           Ports, slice READ, counters, wiring
``nr_rtx_queues``    Input queues and output queues with their room check
``nr_rtx_pipe``      Issue, loop forwarding, slice and record RAMs, stages 0
                     and 1
``nr_rtx_decide``    Stage 2 for slice, expiry, response, sent, allocation and
                     placement operations
``nr_rtx_loop``      Stage 2 for loop passes: pops, flush and end actions
``nr_rtx_timer``     Timer request queue, merged re-arms, stale expiry filter,
                     ACK expiry hold
``nr_rtx_slots``     Record flags, slot holds and the record waiter queue
``nr_rtx_records``   Record pool, store, deferred release and placement
``nr_rtx_defer``     Record release held back behind retransmission reads
``nr_rtx_store``     Record headers, SGE chains, record reads, release walk
``nr_rtx_freelist``  Free index lists of the record and SGE pools
``nr_rtx_place``     Read-response and atomic placement
``nr_rtx_pkg``       Operation, loop and record types shared by these modules
==================== ==========================================================

Every operation on a slot passes through one three-stage pipeline, so the
slice is read and written by exactly one sequence of operations. The sources
are the slice port, timer expiries, received responses, sent packets, record
allocations, finished placements and the pipeline's own loop passes.

===== =======================================================================
Stage Work
===== =======================================================================
Issue Pick one source whose head operation is not in flight and whose slot is
      not in stage 1 or 2. Read the slice.
1     Read the head record and the oldest outstanding Read (fields, next
      pointers). Class the response PSN (section 2.2).
2     Decide, write the slice back, push completions, wakes, timer requests,
      restarts, events, RX buffer releases and loop passes.
===== =======================================================================

A source keeps its operation at the head of its input queue until stage 2
commits it. An acknowledge that covers several records runs as a loop of
passes, each of which pops one record. The first pass is queued and issues
ahead of every other source. From then on the next pass of the same loop
issues every cycle, on the guess that the pass ahead pops its head record.
Stage 1 reads the head record through the next pointer that the pass ahead
has just read, and stage 2 takes the slice and loop state that pass leaves
from forwarding registers. The passes behind a pass that ends the loop are
dropped. While a loop runs, only a sent report of another slot may issue, in a
cycle the loop leaves free because it waits for room. The last pass
applies the end action (restart, RNR rewind, fatal completion or retry
exhaustion), re-arms or cancels the ACK timer and sends ``WAKE_WINDOW`` when
the window had refused a record.

2 Operation
===========

2.1 Records
-----------

An allocation is answered in order with one of the following statuses.

================== ===========================================================
Status             Condition
================== ===========================================================
``REC_STOPPED``    The slice is not in RTS, the QP is halted after a fatal
                   NAK or waiting after exhausted retries, or the QP is in
                   the RNR wait and the record is not the resend of the
                   saved message (section 2.5). A request that is not a
                   flush record and whose first PSN is not the slice's next
                   PSN is also refused this way, in every state including a
                   flush. It follows a refused request of the slot, and
                   refusing it keeps PSN order until ``nr_req`` sends the
                   refused WQE again.
``REC_NO_RECORD``  No free record, or fewer free SGEs than the message needs.
                   The slot joins a waiter queue and receives ``WAKE_RECORD``
                   once a record is free.
``REC_NO_CREDIT``  A Read or Atomic with ``max_rd_atomic`` already outstanding,
                   or a record with ``fence`` set while any Read or Atomic is
                   outstanding. The credit-wait flag is set, and the retirement
                   of a Read or Atomic in the same pipeline sends
                   ``WAKE_CREDIT``. For a fenced record the fence-wait flag is
                   also set, and only the retirement that leaves no Read or
                   Atomic outstanding sends the wake.
``REC_PSN_WINDOW`` The message would take the PSNs outstanding from the oldest
                   unacknowledged one past 2^23. ``WAKE_WINDOW`` follows the
                   next acknowledge that makes progress. A move to SQ Error or
                   Error clears the window-wait flag when its flush starts,
                   and the scheduler queues the waiting QP for its flush.
``REC_OK``         The record is linked at the tail and its SGEs are stored.
================== ===========================================================

SGEs of a refused record are consumed and dropped. A flush record, or a
record of a flushing QP that starts at the slice's next PSN, is not stored.
It is answered ``REC_OK`` with record 0 and completes at once, after every
record still in the list. A flush record completes with its own ``status``
and ``wr_id``. A record of a flushing QP that is not a flush record completes
with ``WC_WR_FLUSH_ERR``.

A flush record whose status is neither ``WC_SUCCESS`` nor ``WC_WR_FLUSH_ERR``
is a WR that failed in ``nr_req`` (``WC_LOC_QP_OP_ERR`` for an unreadable WQE,
``WC_LOC_PROT_ERR`` for a gather, page-table or lkey failure). When the QP is
neither flushing nor halted, it also raises ``UEV_QP_ERROR`` and halts the QP,
so later records are refused with ``REC_STOPPED`` until the move to Error
flushes them.

A gather that fails after its message took a record gives an error record
whose ``first_psn`` is the last PSN of that message, which is before the
slice's next PSN. Such a record is answered ``REC_OK`` at once, even with
records in the list, and the slice keeps its status and WQE index
(``err_pending``). The WR's own record then completes with that status
(``byte_len`` 0) when it reaches the head, after the WRs ahead of it are
acknowledged, and the pop raises ``UEV_QP_ERROR`` and halts the QP. Without
this the error record would wait for a list that never empties, because the
rest of the message is never sent. A flush pass also gives the kept status
to that record.

An error record can also arrive after the QP stopped for a cause of its own,
because ``nr_req`` writes it as soon as it sees the failure. Such a record is
answered ``REC_OK`` and completes nothing in two cases:

* The QP is halted, and the record's ``first_psn`` lies before the slice's
  next PSN with records in the list. The failed WR is still listed, and the
  flush completes it once, as it completes every listed record.
* The QP is in the RNR wait, and the record's ``first_psn`` is at or past the
  saved PSN. The rewind released the failed WR, and ``nr_req`` reads it
  again from the saved index, so its flush record completes it once in
  posting order. The record also raises ``UEV_QP_ERROR`` and halts the QP
  unless it is already halted, because ``nr_req`` has moved its own slice to
  Error. An error record for an unreadable WQE (``WC_LOC_QP_OP_ERR``) at the
  saved index and PSN is the resend's own failure and completes with its
  own status.

Error records carry no PSNs of their own, so they are exempt from the
refusal of a request whose first PSN is not the slice's next PSN. ``nr_req``
writes an error record only while its slot has no record request
outstanding and no refusal waiting to be rolled back (assertion
``error_record_alone`` in ``nr_req_pipe``), so an error record never follows
a refused request of its slot ahead of that rollback.

2.2 Acknowledges and completions
--------------------------------

Every response is first classed by its PSN *p* against the oldest
unacknowledged PSN *U* and a bound *N*. With *d* = (*p* - *U*) mod 2^24, the
response is current when *d* < (*N* - *U*) mod 2^24, stale when *d* >= 2^23,
and unexpected otherwise. Stale responses are dropped with no effect.
Unexpected responses are dropped and counted. Only current responses are acted
on.

For an ACK, RNR NAK or atomic acknowledge, *N* is the PSN after the newest
packet sent. A Read request is one packet whose responses take all the Read's
PSNs, so for a read response *N* is the next new PSN (the last PSN of the
newest record plus one). A NAK also uses the next new PSN, because a
responder that fails packet *k* of a Read NAKs at the Read's PSN plus *k*.

A current ACK with PSN *p* pops every Send or Write record whose last PSN is
at or before *p* and advances the oldest unacknowledged PSN inside a partly
acknowledged one. A Read or Atomic record
pops only when all its responses have arrived and their data has been
written. A record pops with a CQE when it is signaled, when the QP signals
every WR, or when its status is an error. The CQE carries the WR's ``wr_id``,
WQE index, byte length, the QPN and the completion opcode of ``nr_pkg``.

Read responses and atomic acknowledges are checked against the expected PSN
of the oldest outstanding Read or Atomic. A response with that PSN is taken
and also acknowledges every earlier record. An earlier PSN is a duplicate. A
later PSN is a gap, and an acknowledge that covers a Read still missing
responses means they were lost. Both are implicit NAKs from the expected PSN,
handled as section 2.4 describes.

A Read or Atomic at the head of the list whose responses have all arrived
cannot be popped until its last placement has written. An ACK, RNR NAK or
sequence-error NAK whose PSN lies past the last PSN of such a head record, and
a response gap behind it, would stop its pops at that record and name it in a
restart or rewind that does not hold its PSN. Such a response therefore waits
at the head of the response queue. It issues again after the next operation
of its slot has passed stage 2, which is normally the placed report that
retires the Read, and then acts as if it had arrived after the Read retired.
An ACK or sequence-error NAK that acknowledges a PSN not acknowledged before
is progress when it arrives, so its first hold reloads the counters and arms
the ACK timer again. Later holds of the same response move neither. Fatal
NAKs are not held (section 2.4). Responses of other slots wait behind
the held one, for at most the write response of one placement.

Read responses are not held, so the response of a later Read can be taken
while a Read or Atomic ahead of it still writes its data. Its acknowledge pass
then stops at that record, and the Sends and Writes between the two stay in
the list. The slice therefore keeps the newest acknowledged PSN, which is the
PSN of the newest current ACK, the PSN before a sequence-error NAK, or the PSN
of a read response or atomic acknowledge taken at its expected PSN. An RNR NAK
sets it to the PSN before its own, because the rewind resends from the NAKed
message. The pass started by the last placement of a Read or Atomic begins at
the newest acknowledged PSN instead of the PSN before the oldest
unacknowledged one, cut to the PSN before the first PSN of the oldest Read
still owed responses. It pops every record that those acknowledges covered,
and because it stops short of that Read it never ends in a restart.

2.3 Placement
-------------

Each accepted response with payload becomes a placement job. The job walks
the record's SGE list, asks ``nr_mpt`` (``XLAT_RPLACE``, lkey of the SGE,
``ACC_LOCAL_WRITE``, the QP's PD) for every SGE of non-zero length that the
payload overlaps at byte offset (PSN minus the Read's first PSN) times the
PMTU, and issues one ``DMA_WR_RPLACE`` write from the RX buffer per returned
piece. A zero-length SGE places nothing, wherever it lies in the list.

The walk position of a record is kept after each job: the last SGE the
payload overlapped, its byte offset in the message, its chain link, the
number of SGEs after it, and the byte offset at which the payload ended. An
eight-entry table indexed by the low three bits of the record index holds the
positions. A job whose record owns its entry and whose payload starts where
the last one ended goes on from the kept SGE, and reads the SGEs after it one
at a time through the chain (four cycles each) only when the payload runs
past it. Every other job reads the whole SGE list from the record header,
which covers the first response of a Read, a resend that goes back inside a
Read, and a record whose entry another record took. A new Read in a reused
record starts at offset 0, which never matches a kept end, so a stale entry is
never followed.

Jobs wait at three points, each 16 deep: the job queue ahead of the walk,
the answer stage and the completion stage, where a job stays until the write
completions of its pieces return. A job spends about one host write latency in
the completion stage, so 16 entries bound placement to one response every
write latency divided by 16 cycles (about 6 cycles at the 100-cycle write
latency of the top-level testbench, reasoned). With eight entries the RX
buffer of ``nr_pkt`` overflows in ``ack_timer_long_read`` (seed 1, 913
frames dropped for buffer space in the first 100,000 cycles).

The Read is marked done after the write completions of the job return. The
RX buffer span of the job is released earlier, once ``nr_dma`` has read the
data of every write of the job out of the buffer (``wr_read_valid``,
``nr_dma`` datasheet, section 3.3). The read pulses come in issue order, so a
count of them is matched against the write count of each job in turn, as the
completions are, and a job with no writes releases its span as soon as it
leaves the answer stage. The spans go to ``nr_pkt`` on the unit's one release
port, taking turns with the spans of responses that were not placed. The
outcome of the writes still decides the completion status, and a failed
write needs no data from the buffer, because the WR ends in error. A job
enters the answer stage when its SGE
walk starts, and its request count follows at the last SGE. Answers are taken while the
walk still issues requests, so every request issued to ``nr_mpt`` has a place
for its answer even while the four-entry translation queue is full. A
translation error marks the record, and the WR completes
with ``WC_LOC_PROT_ERR`` when it reaches the head of the list. That pop
raises ``UEV_QP_ERROR``, halts the QP and cancels the ACK timer, and it ends
the acknowledge pass, so WRs behind it complete with ``WC_WR_FLUSH_ERR`` in
the flush that follows the move to Error, even when their ACKs have come in.

The following table gives the hold times of RX buffer rows measured with the
testbench row probe in ``unkind_host_timing`` (seed 3, 24 recovery messages,
host writes answered after 1,500 cycles, engine a, the windows of 10,000
cycles that end at cycles 50,000 to 80,000). Hold is from the descriptor reaching
``nr_ctx`` to the release, and the last column is from the last placement
read of the span to the release. The first row was measured on a form of
the unit that released the span at the write completions.

=========================== ==================== =========================
Release point               Hold (cycles)        After the read (cycles)
=========================== ==================== =========================
Write completions           2,030 to 2,938       1,520 to 2,352
Data read by ``nr_dma``     550 to 1,232         8 to 40
=========================== ==================== =========================

Jobs still spend one host write latency in the completion stage, so the
placement rate limit of 16 jobs per write latency given above holds.

A placement write whose completion reports an error (``SLVERR`` or
``DECERR``) is handled in the same way, with ``WC_LOC_QP_OP_ERR``. Write
completions return in issue order, so a cursor counts them off against the
write count of each job and keeps whether any of them failed. Only jobs with
writes enter the cursor, and a completion that arrives in the cycle a job
ends there is counted for the next job with writes. A job without writes
(every piece refused by ``nr_mpt``, or a payload that overlaps no SGE)
reports as soon as it reaches the head of the completion stage, with no
write error. The job's placed report carries the outcome, and the record is
marked when the report passes stage 2. A record with both a translation
error and a failed write completes with ``WC_LOC_PROT_ERR``.

An atomic acknowledge writes the original value, 8 bytes in host byte order
(low byte first), to the first 8 bytes of the WR's SGE list. The write is
inline (``from_rxb`` low) and its data goes out on ``place_wr_data``, one beat
per piece with ``keep`` set for the bytes of that piece.

2.4 Restart, retry and RNR
--------------------------

A restart resends from a PSN *P* inside the head record. A sequence-error NAK
for PSN *q* acknowledges up to *q* - 1 and restarts from *q*. Its pops stop at
a Read or Atomic whose responses have not all arrived, because a NAK
acknowledges request PSNs only. When *q* lies past the expected response PSN
of such a head record, the restart is taken from that expected PSN instead,
which is the Atomic's own PSN or the first missing response of the Read. The
NAK still takes one retry, after the counters are refilled by any records it
popped. An ACK timeout restarts from the oldest unacknowledged PSN, or from
the first missing response of a Read at the head whose first responses were
taken. An implicit NAK restarts from the first missing response PSN of the
Read. An assertion checks that the PSN of every restart and rewind lies inside
the record it names. A restart sends ``restart`` (slot, head record, *P*) to
``nr_req`` and ``WAKE_RESTART`` to ``nr_sched``, sets restart-pending and
records the recovery PSN, which is the next new PSN at that moment (the last
PSN of the newest record plus one).

The rules of *Protocol Models*, section 5.1, apply as follows.

* Restart-pending ends when the oldest unacknowledged PSN reaches the
  recovery PSN, or when an RNR NAK or a fatal NAK is processed. An ACK that
  makes progress short of the recovery PSN leaves it set.
* While restart-pending is set, a sequence-error NAK or implicit NAK whose
  PSN lies before the recovery PSN retires what it acknowledges but neither
  restarts nor counts, because it may answer a packet sent before the
  restart. Only the ACK timer restarts the QP on such answers.
* A sequence-error NAK, response gap or ACK at or past the recovery PSN
  answers a packet first sent after the restart. It restarts and counts as it
  would with no restart pending. An ACK past a Read or Atomic still owed
  responses is such an implicit NAK, so a Read whose resent responses were
  dropped is asked for again without waiting for the timer.
* The retry counter counts every ACK timeout, sequence-error NAK and
  implicit NAK that restarts the QP. The RNR counter counts every RNR NAK
  acted on, except with ``rnr_retry`` 7. Both reload, before the event's own
  count is taken, whenever the oldest unacknowledged PSN advances, a response
  of the oldest Read is taken at its expected PSN, or an ACK or
  sequence-error NAK acknowledges a PSN newer than every PSN acknowledged
  before. The last holds also when the pops stop at a Read or Atomic still
  owed responses. An ACK that repeats an acknowledged PSN reloads nothing, so
  passes whose only answers repeat earlier ACKs run the count out.

When a counter is already zero, the event raises ``UEV_RETRY_EXC`` instead,
and the QP waits without retransmitting. A MODIFY that sets the migration
state to Migrated while waiting refills the counters and restarts from the
oldest unacknowledged PSN. A move to Error then completes the head WR with
``WC_RETRY_EXC_ERR`` and the rest with ``WC_WR_FLUSH_ERR``. An exhausted RNR
count is handled as section 2.5 describes.

Every slice write is also reported to ``nr_req`` on ``una`` (slot and oldest
unacknowledged PSN) one cycle later, so the copy that the retransmission lane
keeps follows slot loads and RNR rewinds as well as acknowledges. The
retransmission lane drops a resend packet whose PSN lies before the reported
PSN of its slot. The oldest unacknowledged PSN stays at the request PSN of a
Read or Atomic until it retires (section 2.2), so a reissued Read whose
responses are still owed is never dropped. A Read or Atomic whose answers
have all been taken but whose data is still being written is not dropped
either, and the responder answers its resend as a duplicate.

A NAK for an invalid request, remote access or remote operational error
acknowledges every PSN before its own, completes the WR whose PSNs hold the
NAK's PSN with ``WC_REM_INV_REQ_ERR``, ``WC_REM_ACCESS_ERR`` or
``WC_REM_OP_ERR``, raises ``UEV_QP_ERROR`` and halts the QP until the move to
Error. When that WR is at the head of the list after the pops and no
placement of the slot is in flight, it completes at once. Otherwise (a
placement in flight, or a Read or Atomic ahead of it still owed responses) the
records are kept with their SGEs and the NAK's PSN is kept in the slice (in
the restart PSN, which a halted QP does not use). Placements that finish on a
halted or flushing QP still mark their Read done or failed. The flush then
waits for the last placement and completes every record that ends before the
NAK's PSN with success (a failed translation with ``WC_LOC_PROT_ERR``, a failed write with
``WC_LOC_QP_OP_ERR``, and a Read or Atomic without all its answers with
``WC_WR_FLUSH_ERR``), the NAKed
WR with the NAK's status, and the rest with ``WC_WR_FLUSH_ERR``.

2.5 RNR wait
------------

An RNR NAK acted on first retires the records its PSN acknowledges, so the
head record is the NAKed message. Its SQ index and first PSN are saved in the
slice. ``restart`` is sent with kind ``RESTART_REWIND``, the saved index in
``wqe_index`` and the saved PSN in ``psn`` (``rec`` names the head record
and carries no meaning for a rewind). ``TMR_RNR`` is armed with the AETH
timer code and the RNR-wait flag is set. The oldest unacknowledged PSN and
the next new PSN move back to the saved PSN, and the newest sent PSN to the
PSN before it. Drop passes then release the records and SGEs of the NAKed
message and every later one without completions, and the first of them
cancels the ACK timer. Records that still have a placement in flight are
released after the last placement of the slot. A QP in the RNR wait therefore
holds no record.

During the wait the slot's inputs act as the following table gives.

=============================== ==============================================
Input                           Effect
=============================== ==============================================
ACK, read response, atomic      Dropped. RNR NAKs and NAKs are counted as
acknowledge, sequence-error     received (counters 1 and 2) and nowhere else.
NAK, RNR NAK                    The RX buffer span is freed.
Fatal NAK at or past the saved  ``UEV_QP_ERROR``, the QP halts, and the NAK's
PSN                             completion status is kept for the first WR of
                                the flush.
Sent report, ACK timer expiry   Dropped.
RNR timer expiry                ``WAKE_RNR_EXPIRED`` to ``nr_sched``, once.
Allocation with the saved PSN   Taken as in section 2.1 once the drop passes
and SQ index                    are done. ``REC_OK`` ends the wait.
Other allocation                ``REC_STOPPED``. No record or SGE is kept.
Move to SQE or Error            Flush (section 2.6). The list is empty, so the
                                WRs complete through the flush records that
                                ``nr_req`` fetches from the saved index.
=============================== ==============================================

When the RNR count is already zero, the RNR NAK releases the records and
rewinds ``nr_req`` in the same way, but arms no timer, raises
``UEV_RETRY_EXC`` and keeps ``WC_RNR_RETRY_EXC_ERR`` for the first WR of the
flush. A MODIFY to Migrated in this state refills the counters and sends
``WAKE_RNR_EXPIRED``, and the resend ends the wait as after an expiry. A
kept status goes to the first flush record only, and later ones complete
with ``WC_WR_FLUSH_ERR``.

2.6 Timers, flush and hold
--------------------------

The ACK timer (``TMR_ACK`` with the slice's timeout code, none for code 0)
runs while a sent PSN is unacknowledged, that is while the newest sent PSN is
at or past the oldest unacknowledged PSN. A Read or Atomic counts until it
retires, because the oldest unacknowledged PSN moves past it only then. The
timer is armed as follows.

* A sent report whose PSN is not yet acknowledged arms it when it is not
  armed. The first packet of a go-back resend (the report of the restart
  PSN) arms it again, so a timeout shorter than the resend's host read does
  not count a retry for a resend that has not left yet. When the
  retransmission lane drops that packet because an acknowledge covered it,
  no report comes and the timer runs from that acknowledge.
* An acknowledge pass that reloads the counters (section 2.4), and a read
  response or atomic acknowledge taken at the expected PSN of the oldest Read,
  arm it again while a sent PSN is still unacknowledged. Otherwise they
  cancel it, even while records still have packets to send (a paced
  message), and the next sent report arms it.
* The first hold of a response that is progress behind a placing Read
  (section 2.2) arms it again.
* A sequence-error NAK or read-response gap whose acknowledge pass is
  progress and ends in a restart arms it again as any such pass does.
  Otherwise a restart does not arm it. After a timeout restart the timer
  stays idle until a packet of the resend (a PSN before the recovery PSN) is
  reported sent, so a resend that waits longer than the timeout in the
  owed-restart table, the restart queue or behind host reads takes no second
  retry before it leaves, and a first send of the QP reported meanwhile does
  not arm it.

It is cancelled by the first drop pass of an RNR rewind, by a halt and by a
move to SQE or Error. A Read whose responses take longer than the timeout
therefore completes without a restart, and a Read whose responses stop
restarts one timeout after the last response taken.

A record allocated but not yet sent neither arms nor holds the timer, so it
never stops the timer of a Read or Atomic ahead of it. Two assertions check
the rule: the oldest unacknowledged PSN never passes the oldest Read or
Atomic still owed responses, and every acknowledge pass ends with the timer
armed while a sent PSN is unacknowledged, outside an RNR wait, a pending
restart, a halt, a flush and an exhausted count.

Timer requests pass a staging register and an eight-entry queue. An arm whose
timer has only arms with the same code waiting in the queue is merged into
them instead of being queued. ``nr_tmr`` takes the deadline from the tick at
which it accepts an arm, and the waiting arm is accepted no earlier than the
merged one would have been. A merged re-arm therefore gives a deadline that
is never earlier than its own event asks for, and never later than a request
of its own would have given, which is within one tick of the event while the
queue wait is shorter than a tick. Re-arms are not limited in any other way,
and at most one is pushed per response or acknowledge pass.

An expiry acts only if no later request for its timer could have replaced the
arm it fired for. ``nr_tmr`` withdraws expiries it fired before it accepted a
request for the same timer, except the one already offered on its port. An
expiry is marked stale in ``nr_rtx`` when a request for its timer was still in
the request queue when the expiry arrived, was accepted by ``nr_tmr`` while
the expiry was offered, or was pushed while the expiry waited in the expiry
queue. A stale expiry is dropped without any other effect.

An ACK expiry is acted on only after every answer that ``nr_pkt`` stored
before it has left the answer path, that is, has been popped at stage 2 or
dropped by ``nr_ctx``. An answer that waited inside the engine while the timer
ran therefore counts as progress ahead of the timeout. Three free-running
16-bit counts carry this. ``nr_pkt`` counts the answers it pushes into its
answer queue (``answers_stored``), ``nr_ctx`` the answers it drops
(``answers_dropped``), and ``nr_rtx`` the responses it pops at stage 2
(``answers_acted``). ``nr_top`` registers the first two once on their way to
``nr_rtx``, which adds the last two in a register of its own to give the
answers that left the path.

An arriving ACK expiry is placed in a 16-entry hold queue with the stored
count as its mark. The head is released once the count of answers that left
has reached its mark, compared modulo 2^16, or once it is stale. The path
holds at most 332 answers in the shipped build (256 in the ``nr_pkt`` answer
queue, 74 in ``nr_ctx`` and 2 in the response queue), far fewer than 2^15, so
the compare cannot alias. Marks grow in arrival order, so only the head is
compared, from the cycle after it became the head. A request pushed for the timer of a held
expiry marks it stale, as in the expiry queue, so an answer that makes
progress and re-arms the timer turns the expiry it overtook into a stale one.
RNR expiries pass through a two-entry queue of their own and are never held.
They are offered ahead of released ACK expiries, and a head once offered stays
until stage 2 takes it.

While the hold queue is full, no expiry is taken from ``nr_tmr``. ``nr_tmr``
keeps its expiries in its own eight-entry FIFO and stops walking its wheel
when that FIFO is full, so every timer of the engine, RNR timers included,
fires late until the head is released. It still accepts arms and cancels,
which are all that the answers ahead of a held expiry need from it. This was
reasoned from the issue logic of ``nr_tmr``, and no test fills the hold
queue.

The counts lag the events as the following table gives. An answer stored in
the cycle an ACK expiry reaches ``nr_rtx``, or in the cycle before, can miss
its mark and be acted on after the expiry. A late count of left answers only
delays a release.

=================================== ===========================================
Event                               Cycles until the hold sees it
=================================== ===========================================
Answer pushed into the answer queue 2 (``nr_pkt`` and ``nr_top`` registers)
Response popped at stage 2          2, and the head is released one cycle later
Answer dropped by ``nr_ctx``        3, and the head is released one cycle later
=================================== ===========================================

A held expiry waits at most as long as the engine needs to take the answers
that were waiting when it arrived. The counts treat the path as one queue.
Answers parked in ``nr_ctx`` for a context fetch can be overtaken by later
answers of other QPs, so the count can reach a mark while a parked answer
stored before the expiry still waits. That expiry is then acted on ahead of
the parked answer. The assertion ``answers_in_path_bounded`` in ``nr_top``
checks that the stored count minus both exit counts never exceeds those
places, which also catches an exit counted twice or a count below zero.

A MODIFY to SQE or Error cancels both timers, drops later expiries, restarts
and responses, and completes every record with ``WC_WR_FLUSH_ERR`` in order,
after any placement still in flight for the slot. The flush pass that leaves
the list empty with no placement in flight raises ``UEV_FLUSH_DONE``, which
``nr_cmd`` delivers as the flush done event. A FILL loads the slice from
the image, and a READ returns ``retry_cnt``, ``rnr_retry``, ``max_rd_atomic``,
``path_mig_state`` and ``una_psn``.

``hold[slot]`` is high while the slot has records, a restart pending, an RNR
wait, an exhausted or halted state, a loop pass or a placement in flight, and
from the cycle a record is accepted.

2.7 SQD
-------

In SQD every record allocation is answered ``REC_STOPPED``, except the resend
of a message sent before the move, which an RNR rewind makes ``nr_req`` fetch
again. A message is a resend when its first PSN is before the end of the
newest message ever accepted (``end_psn``, which the rewind does not move
back). ``nr_req`` holds at most one record request per slot and sends no
packet of a message before its record is accepted, so the first refusal is a
message boundary.

A move into SQD from another state sets ``drain_wait``. The tracker raises
``UEV_SQ_DRAINED`` once, from the operation that leaves the QP with
``drain_wait`` set, still in SQD, with an empty record list and none of an RNR
wait, restart, halt, exhaustion, flush or placement in flight. The event then
clears ``drain_wait``. A move from SQD to SQD leaves the flag as it was, and
a move out of SQD clears it.

2.8 Record release
------------------

Every retired record enters the release queue of 16 records. The release walk
returns the record index to the pool in the cycle it reads the record's
first-SGE pointer, or at once for a record without SGEs, so a record taken
again never has its new chain freed by the walk of its old one. It then frees
one SGE per cycle. An SGE index is freed in the cycle its chain link is read,
and the SGE writer can take it again only from the pool after that read.

A record can be acknowledged before its SGEs are stored, because its SGE plan
waits in an eight-entry queue for the beats of ``nr_req`` and for a free SGE
index. Each record therefore has a flag that is set when its plan is queued
with SGEs to store and cleared when the last of them is written. The release
walk does not start on a record with the flag set, and a record read for
``nr_req`` or for placement waits for it as well, so the chain RAMs are
read only once the record's chain has been written. The release queue can then
fill behind that record and hold the acknowledge loops until the SGEs arrive.

``nr_req`` reads the records of a go-back restart (``rec_rd``) from the named
record through its successors, so a record popped by an acknowledge may still
be read. Every go-back restart sent adds its slot to a walk table of 16
entries, and the record read that returns a record with no successor, with its
last SGE, ends the oldest walk. A rewind starts no walk. A record popped while its slot is in the walk table keeps its
index and SGEs. It enters a deferred queue, tagged with the number of walks
started so far, and joins the release queue once that many walks have ended.
Records of other slots join it at once. This relies on ``nr_req`` running
one walk at a time in the order of the restarts, with exactly one walk per
restart.

A restart can reach ``nr_req`` long after it was decided, because it waits
in the owed-restart table, in the restart queue and behind the walk before
it, while acknowledges go on retiring records. Each record therefore has a
retired flag, which is set when the record is popped and cleared when it is
taken again. A record read returns the flag (``retired``), and ``nr_req``
sends no message for a retired record, so a walk resends only the records
that were still in the list when it read them.

2.9 Counters
------------

The counters are read through the counter block at ``CNT_RTX_BASE``.

===== ===================================================================
Index Count
===== ===================================================================
0     Retries taken (timeouts, sequence-error NAKs and implicit NAKs that
      restart)
1     RNR NAKs received
2     NAKs received
3     Implicit NAKs that restart
4     ACK timeouts
5     Unexpected responses and responses ignored in the QP's state
6     CQEs sent
7     Restarts sent
===== ===================================================================

2.10 Waits on nr_req
--------------------

``nr_rtx`` and ``nr_req`` wait on each other through four queues, so the
rules below keep the waits between them free of a cycle. The following table
gives every wait between the two units.

=========================== ==================================================
Waiter                      Waits for
=========================== ==================================================
``nr_req`` WQE              Room among the record requests outstanding, which
                            ``nr_rtx`` frees by answering allocations
``nr_req`` restart          Answers to every record request of its slot, and
                            for a go-back restart an idle restart engine and
                            the resume of the walk before it
``nr_req`` resume           Room in the WQE batch queue, which drains only as
                            WQEs become record requests
``nr_req`` restart walk     Record reads, and the sent reports of its packets
``nr_rtx`` owed restart     ``nr_req`` taking restarts and ending walks
``nr_rtx`` RNR NAK          Restart room, which ``nr_req`` frees the same way
``nr_rtx`` allocation       Room in the allocation response queue, which
                            ``nr_req`` empties without condition
Every ``nr_rtx`` source     A loop waiting at the head of the loop queue
except sent reports
=========================== ==================================================

A loop pass never waits for restart room. A loop at the head holds every
source but the sent reports, so a pass that waited on the restart queue would
hold the allocations, and through them every restart ``nr_req`` could take,
and the two units would stop each other. A go-back restart is therefore
never refused. The pass that decides it writes it into the slot's entry of
the owed-restart table, and the table moves it into the restart queue while
the queue keeps three entries free and the walk table has room. The rules
are the following.

* Each slot owes at most one go-back restart. A later one of the same slot
  replaces it, because both start at the head record and ``nr_req`` would
  discard the first at the second anyway. The retry count, the wake and the
  timer arm are taken at each decision.
* An ACK timeout of a slot that owes a restart waits at the expiry input
  until that restart is sent or dropped, so a retry is never counted for a
  restart that has not reached ``nr_req``. Sequence-error and implicit NAKs
  do not count while restart-pending is set (section 2.4).
* Owed slots are moved in the order they first became owed. The slot in
  stage 2 is not moved in that cycle.
* Any record release of the slot in stage 2 (a pop, a deferred pop, a flush
  or an RNR release) drops its owed restart, because the release starts at
  the record the restart names. The restart-pending flag stays set and the
  ACK timer armed with the restart recovers what is still unacknowledged.
* A rewind is never owed, because the RNR timer armed with it could wake the
  QP before ``nr_req`` has rewound. It goes straight to the queue and drops
  the slot's owed go-back. Only an RNR NAK ends in a rewind, so a response
  that is an RNR NAK is the only operation that claims restart room (three
  free entries in the restart queue and in the walk table) before it issues.
  Each operation starts at most one loop and a source issues only while no
  loop is queued or running, so three entries cover the operation and the
  two ahead of it.

An assertion checks that every owed restart stays in line until it is sent
or dropped (``owed_never_lost``). With these rules a waiting loop depends
only on ``nr_cq``, ``nr_sched``, ``nr_tmr``, ``nr_cmd`` and the release walk,
none of which waits on ``nr_req``, and a full restart queue holds back no
response other than an RNR NAK, no MODIFY, and only the ACK timeouts of a
slot that still owes its restart. The order of the operations of one slot
is kept, because loop passes issue ahead of every other operation.

3 Storage and accesses
======================

The state is held as follows at the shipped sizes.

================ ================ ======== =======================================
Storage          Size             Kind     Accesses per cycle
================ ================ ======== =======================================
Tracker slice    2,048 x 411 bits 1r1w RAM 1 read (issue), 1 write (stage 2)
Record fields    1,024 x 176 bits 1r1w RAM 1 read (head), 1 write (allocation)
Read PSN range   1,024 x 48 bits  1r1w RAM 1 read (oldest Read), 1 write
Next, next Read  2 x 1,024 x 10   1r1w RAM 1 read each, 1 write each
Record headers   1,024 x 452 bits 1r1w RAM 1 read (record reads), 1 write
First SGE, chain 1,024 x 12,      1r1w RAM shared by record reads and the
                 4,096 x 12                SGE release walk, 1 write each
SGE words        4,096 x 128 bits 1r1w RAM 1 read, 1 write
Free lists       1,024 x 10,      1r1w RAM 1 read, 1 write each
                 4,096 x 12
Deferred records 1,024 x 21 bits  1r1w RAM 1 read, 1 write
Release queue    16 x 15 bits     flops    1 push, 1 pop
Placement jobs   16 x 557 bits    flops    job, answer, count and completion
                                           queues, 1 push and 1 pop each
Walk table       16 x 11 bits     flops    compared with the stage 2 slot
Owed restarts    2,048 x 34 bits  1r1w RAM 1 write (stage 2), 1 read (send)
Owed line        2,048 x 11 bits  1r1w RAM 1 push, 1 pop
Owed flags       2 x 2,048 bits   flops    owed and in line, 1 write each
Timer requests   8 x 18 bits      flops    compared with each arriving expiry
ACK expiry hold  16 x 30 bits     flops    slot compared with each timer
                                           request, mark of the head compared
                                           with the answers that left
Record flags     5 x 1,024 bits   flops    response done, translation error,
                                           write error, SGEs not yet stored,
                                           retired
Slot flags       2 x 2,048 bits   flops    hold, record waiter
================ ================ ======== =======================================

The free lists load themselves after reset, one index per cycle, and take no
allocation or return until they are full. Records can be taken once the record
pool is loaded (``Cfg.num_records`` cycles), and SGEs count as free as they
are loaded, so a record accepted in the first ``Cfg.num_sges`` cycles keeps
its SGE plan queued until the SGE pool is loaded. Its release and its record
reads wait for the plan (section 2.8). Allocations before the record pool is
loaded are refused with ``REC_NO_RECORD``.

4 Rates and conflict stalls
===========================

The pipeline issues one operation per cycle. The following limits apply.

* A source has one operation in flight, so each source runs at one every
  three cycles, and two operations of one slot are three cycles apart.
* Loop passes issue one per cycle, so an acknowledge pops one record per
  cycle from its first pass on. A loop holds the pipeline, and every other
  operation waits until it ends, except sent reports of other slots in cycles
  in which the loop waits for room.
* The pop rate is held to the release walk once the release queue is full.
  The sustained rate is one record per cycle for records of at most one SGE
  and one record per *n* cycles for records of *n* SGEs, while ``nr_cq``
  takes a CQE every cycle and no record read uses the chain RAM.
* An operation waits while a queue it can push has fewer than three free
  entries (four for the wake queue), as the following table gives. Every
  source can end an SQ drain, so every source needs room for an event. A full
  allocation response queue therefore stops only allocations, and the sent
  reports and loops that let ``nr_req`` take its head go on.

  ============ ==========================================================
  Source       Queues that must have room
  ============ ==========================================================
  Slice port   Wake, loop, event
  Expiry       Wake, loop, event
  Response     RX buffer release, timer requests, loop, event, restart
               room for an RNR NAK (and the placement jobs)
  Sent report  Timer requests, event
  Allocation   Allocation response, CQE, loop, event, SGE plan
  Placed       RX buffer release, loop, event
  Loop pass    CQE, wake, timer requests, event, loop, release queue
  ============ ==========================================================
* A response held behind a placing Read (section 2.2) does not issue again
  until another operation of its slot has passed stage 2. The response source
  wins the issue over the placed reports, so issuing it every time it is free
  would keep the Read from retiring.
* Responses also wait while the placement job queue has fewer than three free
  entries. Other sources do not, because the job queue drains only behind
  the placed responses, which must keep issuing.
* A record read for retransmission returns the header after three cycles and
  one SGE every three cycles. Placement uses the same engine behind it. A
  continued placement walk takes two cycles for a response inside the kept
  SGE and four more for every further SGE it reads, and a full walk reads
  the whole list.
* A read response of the head Read with full retry counters and nothing
  ahead of it in the list starts no acknowledge pass, so it costs two
  operations of its slot (the response and its placed report).
* The release walk uses the first-SGE and chain RAMs only in cycles the
  record reads leave free.
* Deferred records join the release queue in cycles in which stage 2
  releases no record itself and the queue has four free entries.

The following rates were measured by the testbench without backpressure
(``make test TEST=nr_rtx SEED=1``), from the acceptance of one coalesced ACK
to the last CQE.

=========================== ========
Records retired             Cycles
=========================== ========
32 records of one SGE       38
48 records of three SGEs    110
=========================== ========

Read responses at PMTU 256 were measured in the same run, one 64-packet Read
answered back to back on one QP, once with one SGE and once with 16 SGEs. The
first column gives the spacing of responses 16 to 48 as the tracker takes
them, the second the cycles from the first response to the CQE. The target is
one response every 5 cycles (line rate at PMTU 256). The spacing meets it
with the 16-entry placement queues, but 32 responses fit in those queues, so
the figure that counts for a long Read is the time to the CQE, about 6.1
cycles a response.

=========================== ==================== ===================
Read of 64 responses        Cycles per response  Cycles to the CQE
=========================== ==================== ===================
One SGE                     3.3                  390
16 SGEs                     3.4                  402
=========================== ==================== ===================

The limit is the issue rule of the pipeline. The two operations of each
response belong to one slot and issue at least three cycles apart (reasoned
from the issue rule, not probed).

5 Verification
==============

The testbench (``dv/unit/nr_rtx``) drives the reduced build with a model of
one QP written from this datasheet. Like ``nr_req``, it reports one sent
packet for each Read or Atomic request. ``nr_mpt`` is modelled as the identity
translation cut at 4 KB, ``nr_dma`` as in-order data reads 2 to 4 cycles
after each write and in-order write completions after a
random delay, and the timer as expiries the cases inject. A model of the
``nr_req`` restart walk reads the records of every restart from the named
record through its successors. Every case runs twice, with and without 30%
backpressure on every output.

=================== ======================================================
Case                Checks
=================== ======================================================
Coalesced ACK       Writes across the PSN wrap, coalesced and partial ACKs,
                    stale ACK, CQEs for signaled WRs only, timer arm, re-arm
                    and cancel, hold.
Read gap            Gap in the middle of a five-packet Read response,
                    restart from the lost PSN, no restart and no unexpected
                    count from later gaps and a NAK while restart-pending is
                    set, placement addresses and RX buffer releases.
Retry exhaustion    Error after exactly the programmed count (3 and 4),
                    migration with fresh counters, second exhaustion, flush
                    with ``WC_RETRY_EXC_ERR`` first. Every timeout restart
                    arms no timer, and the sent report of its resend does.
RNR forever         Twelve RNR NAKs with ``rnr_retry`` 7, each releasing
                    every record (pool full again) with a rewind to the
                    NAKed WR, RNR arm and ACK cancel, ACK timeout dropped
                    during the backoff, ``WAKE_RNR_EXPIRED``, resend. Move
                    to Error during the backoff: no CQE from the released
                    records, flush records from the saved index complete in
                    order, late RNR expiry dropped.
Credit              ``REC_NO_CREDIT`` then ``WAKE_CREDIT`` at the Read's
                    retirement, no wake when the Read retires first, and the
                    atomic original value written inline.
Fence               A fenced Send behind a Read and an Atomic is refused
                    with ``REC_NO_CREDIT``, no wake at the Read's
                    retirement, ``WAKE_CREDIT`` at the Atomic's. Sent again
                    it is taken, and a fenced Write with nothing outstanding
                    is taken at once.
Fatal NAK           Remote access NAK completion and ``UEV_QP_ERROR``.
Refusals            ``REC_STOPPED`` and ``UEV_SQ_DRAINED`` in SQD with no
                    records, ``REC_PSN_WINDOW`` and ``WAKE_WINDOW``.
Refused flush       With every record taken, a Write is refused with
                    ``REC_NO_RECORD``. A Read sent behind it arrives during
                    the flush of the move to Error with records still
                    listed, and a Send once the list is empty. Both are
                    refused with ``REC_STOPPED``, ``WAKE_RECORD`` follows the
                    flush, and the flush records from the refused Write
                    complete the three WRs in posting order.
Pool                ``REC_NO_RECORD`` and ``WAKE_RECORD``, record read-back
                    of header and SGEs, a 62-record coalesced ACK.
Slice READ          Returned fields.
Recovery PSN        An ACK short of the recovery PSN keeps restart-pending,
                    so the next sequence-error NAK neither restarts nor
                    counts. Reaching it ends restart-pending.
Implicit counted    With a retry count of 1, an implicit NAK restart takes
                    the retry and the next ACK timeout exhausts it.
Second ACK          An ACK past a Read missing responses restarts it once,
                    and a second such ACK during the resend does not.
RNR wait            A sequence-error NAK, a second RNR NAK, an ACK and a sent
                    report during the RNR wait have no effect and count no
                    retry, an allocation of a later WQE is refused, a second
                    expiry wakes nothing, and after the resend the retry is
                    still there for the ACK timer.
RNR exhaust         ``rnr_retry`` 1: a repeated RNR NAK in the wait is not
                    counted, the RNR NAK after the resend runs the count
                    out with a rewind, and the flush completes the NAKed WR
                    with ``WC_RNR_RETRY_EXC_ERR`` first.
RNR fatal           A remote access NAK in the wait halts the QP, the RNR
                    expiry wakes nothing, and the flush completes the NAKed
                    WR with ``WC_REM_ACCESS_ERR`` first.
Pool low            With every record taken, eight records of 12 SGEs are
                    popped and taken again at once by one-SGE records.
                    Every live record reads back with its own SGEs, and both
                    pools are full at the end.
Pop rate            The retirement times of section 4.
RNR placing         An RNR NAK right behind the first response of a Read
                    (its placement writes take 5 to 45 cycles) rewinds to
                    the Read, completes nothing, and leaves both pools full.
                    Move to Error, flush from the saved index.
Response classes    Stale ACKs are not counted, unexpected ACK, NAK and
                    read response are counted, and none acts.
Stale expiry        An ACK expiry arriving while requests for its timer
                    still wait for ``nr_tmr`` is dropped. The re-arm of an
                    ACK pushed while the first arm waits is merged into it,
                    so one request reaches ``nr_tmr``. A later expiry
                    restarts.
Expiry hold         An ACK expiry with one answer counted as stored ahead of
                    it does nothing until that answer is driven. An ACK
                    that makes progress re-arms the timer and the expiry is
                    dropped without a timeout count. A duplicate ACK makes
                    none, and the expiry then restarts the QP and counts one
                    timeout. An expiry with nothing stored ahead restarts
                    at once. Every case ends with as many responses popped
                    as the bench counted as stored.
Record reuse        Records popped before the restart walk reads them are
                    not given to another QP (``REC_NO_RECORD`` with 61 of
                    64 records taken), the walk reads them unchanged, and
                    ``WAKE_RECORD`` follows the walk.
Restart retired     A restart of three records whose walk is held until an
                    ACK retires the first two: the walk reads those two
                    back retired and the third not.
Long read           A 40-packet Read across the PSN wrap answered back to
                    back completes with every placement, so the placed
                    responses retire while the job queue is full.
Rows before         With every write response held, the three responses
response            of a Read free their RX spans once their writes are
                    read, and the Read completes only after the responses
                    are let through.
Timeout mid Read    An ACK timeout after two of five responses restarts
                    the Read at its third response, and the resent
                    responses complete it.
Two Reads           A lost middle response of the first of two Reads
                    restarts it. Responses of the second that overtake the
                    resend are dropped, and the resent responses of both
                    complete them with no unexpected count.
Error record        An error record with ``WC_LOC_PROT_ERR`` waits behind
                    two outstanding records, then completes with its own
                    status and ``wr_id`` and raises ``UEV_QP_ERROR``. A later
                    record is refused with ``REC_STOPPED`` until the move
                    to Error.
SQD drain           A move to SQD with two messages outstanding, a refused
                    allocation, no event after the first ACK, one
                    ``UEV_SQ_DRAINED`` after the second, none on SQD to
                    SQD, and records accepted again in RTS.
Gather error        An error record naming the last PSN of a sent,
                    unacknowledged Write is taken at once, the Write
                    completes with ``WC_LOC_PROT_ERR`` and raises
                    ``UEV_QP_ERROR`` only after the ACK of the WR ahead.
Read protection     A Read response whose translation fails, with the ACK
                    of a Write behind it: the Read completes with
                    ``WC_LOC_PROT_ERR`` and raises ``UEV_QP_ERROR``, the
                    Write does not complete until the move to Error flushes
                    it with ``WC_WR_FLUSH_ERR``.
Responses held      ``rec_alloc_rsp_ready`` is held low until six responses
                    wait. The sent reports arm the ACK timer, and an ACK
                    completes the two WRs ahead, before the responses are
                    taken.
Walk answers        The translation model takes no request while an answer
                    waits. One Read response overlaps seven SGEs, more than
                    the translation queue holds, and the Read completes.
Restart held        With ``restart_ready`` held low, five ACK timeouts
                    restart into the queue, the sixth is owed and the
                    seventh waits for it. A late sent report of the first
                    packet arms the idle timer before each timeout after
                    the first. A record request is still answered, and
                    after the release seven restarts and wakes follow and
                    the WRs complete.
Restart owed        With ``restart_ready`` held low and the timer armed as
                    above, six ACK timeouts fill the queue and owe one
                    restart. An ACK is still taken and completes the
                    Write, its release drops the owed restart, and after
                    the release exactly the five queued restarts follow.
Fatal NAK placing   An invalid-request NAK for the second of two Reads
                    while the first still writes its responses, and the
                    move to Error before those writes end: the first Read
                    completes with success after them, the NAKed Read with
                    ``WC_REM_INV_REQ_ERR``, the Write behind with
                    ``WC_WR_FLUSH_ERR``, and both pools are full again.
NAK placing         A sequence-error NAK at the second PSN of a Write
                    behind a two-packet Read whose last response is still
                    being written, and a response gap of the second of two
                    Reads while the first is in that state. Neither
                    restarts before the Read ahead completes, then the
                    restart names the record that holds the PSN and takes
                    one retry.
NAK past response   A Write, then an Atomic whose response is lost (or a
                    three-packet Read with its first response only), a
                    Send and a two-packet Write. A sequence-error NAK at
                    the second Write completes the first Write and
                    restarts at the Atomic's PSN (or the Read's second
                    response) in its record. The resent responses and an
                    ACK complete every WR and cancel the timer.
ACK placing         A coalesced ACK of a Write behind a Read still writing
                    its last response completes the Read, then the Write,
                    and cancels the ACK timer.
ACK timer           An ACK of every sent packet of a four-packet Write
                    cancels the timer, a report of an acknowledged packet
                    arms nothing, the next packet arms it once. Each
                    response of a six-packet Read re-arms it once, a
                    duplicate does not, and the Read's retirement cancels
                    it.
Zero-length SGEs    A Read of four SGEs with a zero-length SGE before each,
                    one of them strictly inside the first response: no
                    translation or write of zero length.
Placement rate      The Reads of section 4 at PMTU 256 with one and 16
                    SGEs complete with every placement. The rates are
                    printed, and not compared with the target.
ACK behind Reads    A Read, a Fetch-and-Add, a three-packet Write and
                    Reads of four and eight responses, answered in order
                    with slow placement writes and an ACK at the last
                    PSN: every WR completes with success, no restart,
                    and the timer is cancelled.
Fatal NAK behind    A Read of three responses with two, none or one of
a Read              them, a Write and a Send, and a remote access,
                    invalid request or remote operational NAK at the
                    Write: after the move to Error the Read completes
                    with ``WC_WR_FLUSH_ERR``, the Write with the NAK's
                    status and the Send with ``WC_WR_FLUSH_ERR``.
Answers lost in     The responses of a Read are lost on two passes, the
restart             atomic acknowledge behind them restarts it, and an
                    ACK covers both while the restart is pending. No
                    completion, the timer stays armed with a record
                    waiting to be sent, and its expiry restarts the Read.
ACK past pending    A restart of a Read by the ACK timer is pending, the
Read                resent Read and the Compare and Swap behind it get no
                    answers, and an ACK of a Send first sent after the
                    restart covers both while the next WR is allocated but
                    not sent. No completion, the timer is not cancelled,
                    and the ACK restarts the Read and takes one retry. The
                    answers then complete every WR sent, and the timer is
                    cancelled until the last WR is sent.
NAK past recovery   While a restart is pending, a sequence-error NAK inside
                    a Write first sent after the restart, and a gap in the
                    responses of a Read first sent after the restart, each
                    restart at once and take one retry.
Atomic ACK lost     A Fetch and Add whose acknowledge is lost on every
                    pass, with retry counts 3 and 4. The first ACK past it
                    reloads the count and restarts nothing, its repeats do
                    neither, and the timeout after the retry count of
                    restarts without progress raises ``UEV_RETRY_EXC``. The
                    flush gives ``WC_RETRY_EXC_ERR`` to the atomic and
                    ``WC_WR_FLUSH_ERR`` to the two WRs behind it.
Atomic replayed     The same with retry count 7, and the acknowledge that
                    the peer replays from its saved value arrives on the
                    third pass. The atomic and both WRs behind it complete
                    with success, and no retry event is raised.
Write error         The first placement write of a two-response Read, or
                    the write of an Atomic's original value, fails, with a
                    Send ahead and an acknowledged Write behind. The Read or
                    Atomic completes with ``WC_LOC_QP_OP_ERR`` after the
                    Send and raises ``UEV_QP_ERROR``, and the Write is
                    flushed with ``WC_WR_FLUSH_ERR`` after the move to Error.
Failed pair         Both responses of a Read fail translation between one
                    Read placed ahead and two behind, each with one write,
                    and the held write responses return on consecutive
                    cycles. The first Read completes, the failed Read
                    completes with ``WC_LOC_PROT_ERR`` and raises
                    ``UEV_QP_ERROR``, the two Reads behind are flushed after
                    the move to Error, no placement job is left waiting, and
                    a new Read on the QP is placed and completes.
Window error        A Read of 2^23 - 2 PSNs is outstanding and a
                    three-packet Send is refused with ``REC_PSN_WINDOW``.
                    The move to Error flushes the Read and raises
                    ``UEV_FLUSH_DONE``, and the Send's flush record
                    completes with ``WC_WR_FLUSH_ERR``.
Late SGEs           The SGE beats of a two-SGE Write arrive after its ACK
                    and CQE. Both pools are full afterwards, and 16 records
                    of 16 SGEs that take the whole SGE pool read back their
                    own SGEs.
Reset               Reset with records and a placement outstanding: every
                    input ready, output valid and hold low during reset, a
                    FILL held through reset is taken when ready rises,
                    counters cleared, then a record completes normally.
Post at reset       A two-SGE Write and a Read taken as soon as the record
                    pool is loaded after a reset, acknowledged and answered
                    while the SGE pool still loads, complete with their
                    placement, and both pools end full.
ACK held timer      A coalesced ACK of a Write behind a three-packet Read
                    whose write responses are held arms the ACK timer
                    once when it is first held, a second hold arms
                    nothing, and the Read's retirement completes both
                    WRs and cancels the timer.
Error after rewind  After an RNR NAK on a Send releases it and a
                    three-packet Write, an error record for the Write's
                    last PSN is answered ``REC_OK`` with no CQE and raises
                    ``UEV_QP_ERROR``, the RNR expiry wakes nothing, and the
                    flush records from the saved index complete the Send
                    and the Write once each with ``WC_WR_FLUSH_ERR``.
Error after halt    After a fatal NAK on a Write halts the QP with a
                    three-packet Write and a Send listed, an error record
                    for the listed Write's last PSN is answered ``REC_OK``
                    at once with no CQE and no event, and the move to Error
                    completes both WRs once with ``WC_WR_FLUSH_ERR``.
=================== ======================================================

The counters are compared with the counts the cases produce, and every
case that moves the QP to Error expects one ``UEV_FLUSH_DONE``. Seeds 1 to 3
pass with random initial state (``--x-initial unique``,
``+verilator+rand+reset+2``).

Each case below fails on a tracker that lacks the rule given (an earlier
form of the unit or a copy of it), at the seeds given, so the case checks
that rule. The RNR cases expect a rewind, which a tracker that kept its
records through the RNR wait would never send (found by reading, not run).

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Case
     - Rule left out
     - Outcome without it
   * - Long read
     - Sources wait only for room in the queues they push (no wait for room
       in the job queue)
     - Times out (seed 1)
   * - Timeout mid Read
     - A timed-out Read with answers taken is not restarted at its first PSN
     - Fails (seed 1)
   * - Recovery PSN to Record reuse (seven cases)
     - The rules of section 2.4 and the deferred release of section 2.8
     - Fail
   * - Two Reads, Read gap
     - Read responses are not bounded by the newest sent PSN
     - Fail
   * - Pool low and later cases
     - A record returns to the pool only after its first-SGE pointer is read
     - Fail (Pool low in seed 3, later cases in seeds 1 and 2)
   * - ACK behind Reads
     - The placed pass does not begin at the PSN before the oldest
       unacknowledged one
     - Three CQEs missing
   * - Fatal NAK behind a Read
     - The NAK's status is not given to the head record
     - Fails (seeds 1 to 3)
   * - ACK past pending Read, NAK past recovery, Atomic ACK lost
     - The recovery PSN rule and the reload on new acknowledged PSNs of
       section 2.4
     - The ACK, the NAK and the gap restart nothing, and the count runs out
       one restart early (seed 1)
   * - Write error, Late SGEs, Post at reset
     - The SGE flag of section 2.8 and the write outcome of section 2.3
     - Write error stops on the assertion that placement writes never fail,
       Late SGEs reads back SGEs that two records share, and Post at reset
       stops on ``no_free_in_init`` (seed 1)
   * - Restart owed
     - Restart room is not claimed for every response and expiry
     - The ACK is not taken while the queue is held, and six restarts follow
       instead of five (seed 1)
   * - Error after rewind
     - An error record behind a released WR completes nothing
     - The failed Write gets its ``WC_LOC_PROT_ERR`` CQE ahead of the Send
       (seed 1)
   * - Error after halt
     - An error record behind a halt completes nothing
     - The record is held until the flush, and the Write completes a second
       time (seed 1)

Answers lost in restart passes on the trackers of the ACK behind Reads and
Fatal NAK behind a Read rows, Atomic replayed on that of the recovery PSN
row and Window error on that of the SGE flag row, so they do not check
those rules.

The top-level test ``unkind_host_timing`` (seed 3, ``+recovery_messages=24``,
``+mem_write_latency=1500``, not a suite line) depends on the owed-restart
table of ``nr_rtx``. A tracker that held responses and expiries for restart
room instead leaves 49 CQEs of engine A owed at cycle 400,000 while
responses wait for that room. With the table every WR completes.

6 Not built
===========

* An ACK is current only up to the newest sent PSN. When the newest packet
  sent is a Read request, an ACK at a later PSN of that Read is dropped and
  counted as unexpected, although the responder may send it. The Read's own
  responses acknowledge the same PSNs, and an ACK past a Read whose responses
  were lost is then recovered by the ACK timer instead of an implicit NAK.
* Placement assumes write completions of ``DMA_WR_RPLACE`` return in issue
  order.
* Placement takes about one response every 6 cycles at the write latency of
  the top-level testbench (section 2.3), against one every 5 at line rate at
  PMTU 256. It also takes none for about 400 cycles while a
  translation of the Read buffer misses in ``nr_mpt``. Responses that arrive
  faster wait in the RX buffer of ``nr_pkt`` (256 responses at PMTU 256) and
  are dropped for buffer space once it is full. In ``ack_timer_long_read``
  (seed 1) the peer sends one response every 11 cycles, 16,400 responses in
  182,192 cycles, and none is lost.
* Answers that queue behind a response held at a placing Read are taken
  only once it issues again, so the ACK timer runs from the held response,
  not from the later answers. In ``read_replay_room_drop`` (seed 1) the held
  ACK reached the tracker at cycle 7,612 and the last answer behind it at
  8,626, and the restart that followed was timed from the earlier of the two.
* After a sequence-error or implicit NAK restart the timer keeps running
  from the progress that armed it, so a resend that waits longer than the
  rest of that timeout can still take a second retry before it leaves.
* Restart-pending of a Read at the head lasts until the Read retires,
  because the oldest unacknowledged PSN does not move inside a Read. A loss
  later in a long Read is therefore recovered by the ACK timer only.
* A slice evicted and filled again in SQD loses ``drain_wait`` and
  ``end_psn``. Eviction needs an empty record list, so the event has already
  been raised unless an RNR wait was in progress.
* The record waiter queue holds 64 slots. More slots refused at once overflow
  it, which an assertion reports.
* ``UEV_FLUSH_DONE`` covers the records the tracker held at the move to
  Error. WRs that ``nr_req`` fetches afterwards in flush mode complete after
  the event, because the tracker cannot tell which flush record is the last.
* The walk table assumes that ``nr_req`` walks every go-back restart exactly
  once, in order, including one that an RNR rewind overtakes. The testbench
  models this, but the pair has not run together in the top-level test.
* An error record for a resend whose WR an acknowledge of its first copy
  completed before the record arrived is not told apart from a listed one
  (reasoned, not tested). With later records listed it sets
  ``err_pending`` for a WQE index that no listed record carries, so the QP
  is neither halted nor moved to Error, although ``nr_req`` has stopped its
  own slice. With the list empty it completes the WR a second time.
* An error record taken in the RNR wait leaves the WRs to the flush records
  that ``nr_req`` writes from the saved index. They start there only if the
  rewind reaches ``nr_req`` before the grant of the flush, which holds unless
  the rewind waits in its restart queue behind a restart of another QP
  (reasoned, not tested).
* During the RNR wait an allocation other than the resend is answered
  ``REC_STOPPED``. ``nr_req`` must not roll its fetch index back on that
  answer, because the rewind has already set it.
* A fatal NAK during the RNR wait is taken at any PSN at or past the saved
  PSN, and its status goes to the saved WR whichever packet it names.
* Around an RNR wait one fault can cost two retries (*Protocol Models*,
  section 4.7).
* The sequence-error NAK figure is measured at the top level by
  ``perf_nak_restart`` and ``perf_nak_window`` (``nr_req`` datasheet,
  section 3), which include the pops of this unit.
* A coalesced ACK over many records holds the pipeline for one cycle per
  record, so other slots' responses wait behind it.
* Timing at 400 MHz fails before placement, by 5,150 ps at 7,371 endpoints
  in the synthesis of commit ``ca60399``. The slice RAM address comes
  straight from the issue arbiter with no register and drives 384 regfile
  tiles, and the loop-continue and stage-2 source decode nets fan out to the
  whole next-slice mux. Stage 2 holds the whole decision in one cycle, and
  stage 1 puts three parallel 24-bit compares and a mux for the response
  class behind the slice RAM read. A continuing loop pass
  addresses the record RAMs from the next-pointer RAM output through a mux,
  and the release walk addresses the chain RAM from its own output.
* The first access after reset is a FILL. A record allocation in that cycle
  would be refused, because the pools are still filling.
