===============
Protocol Models
===============

Two rumur models check the parts of the engine whose correctness rests on a
protocol rather than on a datapath. The first is the go-back-N retry protocol
between the requester (``nr_req``, ``nr_rtx``, ``nr_tmr``) and the responder
(``nr_rsp``, ``nr_rdat``). The second is the read-modify-write pipeline of the
``nr_rsp`` slice, stepped one clock at a time. Both were written before the
retransmission RTL, and the rules in section 5 bind that RTL. ``make model``
runs both, together with the rule variants of section 4, through
``dv/murphi/run.sh``. It runs outside CI.

1. Retry protocol model
=======================

1.1 Contents
------------

``dv/murphi/nr_retry.m`` contains one requester and one responder of an RC
queue pair, joined by a request channel and a response channel. Each channel
keeps packets in order and can drop or duplicate the packet at its head.

The requester posts five WRs at the start and sends them with go-back-N. It
keeps the oldest unacknowledged PSN, the next new PSN and the resend pointer,
holds back a message that does not fit the window, and handles coalesced ACKs,
sequence-error NAKs, RNR NAKs, implicit NAKs, the ACK timer, the RNR timer, the
restart-pending flag with its recovery PSN, and the retry and RNR counters. An
RNR retry count of 7 is modelled as a flag, and both settings are start states.

In the run ``retry_fatal`` the responder can also fail an expected Write, Read
or Atomic with a fatal NAK, after which it has entered Error and answers
nothing. The requester enters Error at a fatal NAK in every state, the RNR
wait and a pending restart included.

An RNR NAK rewinds the requester. The NAKed message and every later one are
released, and the oldest unacknowledged PSN, the next new PSN and the resend
pointer all move to the first PSN of the NAKed message, so the requester holds
nothing outstanding during the RNR wait. The RNR timer expiry only lets the
requester send again, and the wait ends when the first packet of the resend
leaves. Every response that arrives during the wait is dropped.

The responder classifies each request PSN against its ePSN, executes Send,
Write and Atomic, keeps the NAK-sent flag and an opcode-sequence state, and
holds one receive WQE that the driver may post at any time. Its responses pass
through one queue in PSN order. Consecutive ACKs in the queue coalesce, a Read
entry streams its response packets, and the result of every Atomic is saved
by PSN.

The protocol logic sees only the wire PSN of a packet. The model also carries
each packet's absolute position in the workload, and every wire comparison is
checked against it, so a comparison that wraps the wrong way is reported at the
packet where it happens.

Both timers are longer than a round trip. Each therefore expires only when both
channels and the response queue are empty and the requester has nothing it may
send. An early expiry is a fault, like a drop or a duplicate.

The workload is given in the following table. A start PSN of 6 in a 3-bit PSN
space places the wrap inside the Read.

.. list-table::
   :header-rows: 1

   * - WR
     - Operation
     - PSNs
     - Notes
   * - 0
     - Send
     - 6
     - Needs the receive WQE
   * - 1
     - RDMA Read
     - 7, 0, 1
     - Three response packets
   * - 2
     - RDMA Write
     - 2, 3
     - AckReq on the last packet only
   * - 3
     - Fetch and add
     - 4
     - Returns 0
   * - 4
     - Fetch and add
     - 5
     - Same word, returns 1

1.2 Sizes
---------

The model runs at the sizes in the following table.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - PSN space
     - 3 bits (8 PSNs, half space 4)
   * - Channel depth
     - 3 packets in each direction
   * - Responder response queue
     - 3 entries
   * - Retry count
     - 3
   * - RNR retry count
     - 2, and 7 (infinite)
   * - Fault budget
     - 4 drops, duplicates or early timer expiries in all

1.3 Checks
----------

The model reports an error in any of the following cases:

* a packet that its receiver does not expect in its state (Write Last outside
  a Write, a new message inside a Write, a response beyond every PSN ever sent,
  a response to a packet sent before an RNR rewind that is read as current, a
  read response for a PSN that is not a Read, an atomic acknowledge for a PSN
  that is not an Atomic, a duplicate Atomic with no saved result, or a
  duplicate Read that ends elsewhere than the Read in progress)
* a wire PSN comparison that disagrees with the absolute order, at either end
* a Send, Write or Atomic executed twice, or a WR completed before the
  responder executed it
* an Atomic that returns a value other than that of its one execution
* a retry counted without a fault of its own, which means every counted
  timeout, sequence-error NAK or implicit NAK must be matched by a separate
  drop, duplicate or early expiry, or by an RNR wait in which a response of a
  request the responder had executed was dropped (section 4.7)
* an RNR wait in which the requester holds an outstanding PSN
* a retry counted after a fatal NAK reached the requester (the timeouts that
  follow a responder's Error need no fault of their own)
* Error entered after other than the programmed number of retries since the
  oldest unacknowledged PSN last advanced, or entered with infinite RNR retry
  after no more faults than the retry count
* a state in which no rule is enabled, other than the one in which every WR is
  complete and the link and queue are empty
* a cover property that is never reached.

Completions leave in posting order by construction, because the requester
completes WRs from one counter as the oldest unacknowledged PSN passes them.
Nineteen cover properties show that the run reaches the cases the rules are
about, among them Error after the last retry and after the last RNR retry, an
RNR wait with infinite retry, a repeated RNR NAK during the wait, the resend
after the wait, a response to a packet sent before the rewind, an RNR NAK
ending a pending restart, restarts
inside a Write and inside a Read, implicit NAKs from an ACK and from a gap in
read responses, a duplicate Read restarting a Read in progress, a duplicate
Atomic after a later Atomic, and the window holding a message back.

1.4 Limits
----------

The model leaves out the following:

* MSN, so ACKs are matched by PSN only (the pipeline model checks MSN)
* fatal NAKs in the shipped run, which are checked only in ``retry_fatal``
  with a fault budget of two, and the max_dest_rd_atomic limit
* Read/Atomic credits, the tracker record pool and the SGE walk, so the
  release of records at an RNR NAK is modelled only as the rewind of the three
  PSN pointers
* an RNR NAK inside a message, because the only Send is one packet
* allocations of WQEs fetched before the rewind, which ``nr_rtx`` refuses
* multi-packet Sends and messages of more than two packets
* reordering in the link
* path migration, a driver move to Error, and timer durations
* read data and placement, since read responses are checked by PSN only
* liveness under fair choices, so a QP with infinite RNR retry and no posted
  receive loops forever, as it should
* traffic in the other direction.

2. Responder pipeline model
===========================

2.1 Contents
------------

``dv/murphi/nr_rsp_pipe.m`` steps the ``nr_rsp`` slice pipeline one clock
cycle per rule. The input FIFO of two entries accepts one descriptor per cycle
while it is not full. A descriptor moves into S0 only while S0 is empty, so at
most one enters every two cycles. It also waits while S2 is busy, so that S3
is empty during its S0 cycle (section 4.5). S0 reads the slot's slice from a one-port
RAM, S1 holds the RAM data and the forwarding mux, S2 runs the checks and
computes the new slice, and S3 writes it back. S1 takes forwarded data on a
slot match from S2 (the result being computed) and from S3 (the result being
written), and S2 wins over S3. Two QPs share the RAM, and RQ doorbells enter
the same FIFO as descriptors that set the producer index.

The checks are the PSN class, the NAK-sent flag, receive-WQE availability with
RNR NAK, the ePSN advance (one for a Send, the response count for a Read), the
MSN advance and the RQ consumer advance on a Send. A sequential responder
applies the same checks in FIFO order to its own copy of both slices as each
descriptor leaves S3, and the two results are compared there.

The FIFO never looks at a descriptor, so a descriptor's contents are chosen as
it leaves the FIFO for S0. This gives every order and spacing of descriptors
with far fewer states.

Every packet that leaves S3 takes an entry of the placement queue. An
executed Send carries one payload write, whose response may return at any
time, in any order across entries, and at most once in the run with an error.
The acknowledgement stage takes the oldest entry not yet acknowledged once
its write has its response, so an ACK waits for the writes of its packet and
of every earlier packet. An entry whose write failed sends a NAK instead,
latches the error for its QP and poisons the later entries of the QP, and
S2 drops every packet of a latched QP. An entry retires as soon as it is
acknowledged and its write answered. S0 issues only while the placement queue
has more free entries than there are packets in S1 to S3. Write responses and
acknowledgements are rules of their own between clock cycles, so they take
every spacing against the pipeline.

2.2 Sizes
---------

The model runs at the sizes in the following table.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - QPs
     - 2, symmetric
   * - Input FIFO
     - 2 descriptors
   * - PSN space
     - 2 bits (half space 2)
   * - Read response count
     - 2
   * - MSN
     - 1 bit
   * - RQ indices
     - 1 bit each, ring of one WQE
   * - Descriptor kinds
     - Send, Read, RQ doorbell
   * - Placement queue
     - 2 entries
   * - Write error responses
     - 1 in the run

2.3 Checks
----------

The model reports an error in any of the following cases:

* the RAM is read and written in the same cycle
* the response, ePSN, MSN, NAK-sent flag, RQ consumer index or RQ producer
  index written by S3 differs from the sequential responder
* the RAM differs from the sequential responder once the pipeline and FIFO
  are empty
* S1 and S2 hold descriptors in the same cycle
* a descriptor waits in the FIFO while S1 holds another and the placement
  queue has room, and does not enter S0 in the next cycle, which would drop
  the rate below one every two cycles
* a packet leaves S3 into a full placement queue
* a write error response arrives for a packet that is already acknowledged,
  or for one whose QP has a later packet acknowledged
* a response is sent for a QP after its write error
* a cover property is never reached.

The covers include forwarding of a doorbell into a Send, forwarding of the
state left by an RNR NAK, an S3 write of the other QP while S1 holds data, a
held issue, an issue held for placement room, a full FIFO, each check
outcome, a write error behind an older entry, the NAK for a write error, a
packet dropped by the error latch, a packet poisoned on its way in, and a
response sent from a full placement queue.

2.4 Limits
----------

The model leaves out the following:

* stalls from ``nr_rdat``, for which no stall is specified
* translations, Writes and multi-piece payloads, so each executed Send has one
  write and every other packet none
* the error latch being cleared again, and every packet of a latched QP is
  the same Send, because all of them are dropped alike
* slice writes by ``nr_ctx`` fill and writeback and by state changes
* the P_Key, QP state, access and opcode-sequence checks, and multi-packet
  messages
* RDMA Write, whose slice update is that of a Read with an advance of one.

3. Results
==========

The following table gives the results of a whole run of ``make model`` on this
tree, with two checker threads at low priority on a shared host whose load
average stayed between 17 and 25. Times are those that each checker reports.
State counts of the complete runs are exact. A variant stops at the first
error it finds, so its count depends on thread timing, except
``retry_wide_window``, which runs on past errors.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - States
     - Rules fired
     - Time
   * - ``nr_retry``
     - No error, every cover property hit
     - 6,433,410
     - 22,392,410
     - 37 s
   * - ``nr_rsp_pipe``
     - No error, every cover property hit
     - 3,007,728
     - 10,417,808
     - 80 s
   * - ``retry_fatal``
     - No error, every cover property hit
     - 394,515
     - 1,133,187
     - 2 s
   * - ``retry_drop_rnr``
     - Retry counted without a fault
     - 6,009
     - 14,604
     - 0 s
   * - ``retry_end_at_p``
     - Retry counted without a fault
     - 111,410
     - 302,817
     - 0 s
   * - ``retry_end_on_ack``
     - Retry counted without a fault
     - 20,037
     - 48,444
     - 0 s
   * - ``retry_rnr_timer``
     - Retry counted without a fault
     - 204
     - 322
     - 0 s
   * - ``retry_rnr_naks``
     - Retry counted without a fault
     - 1,304
     - 2,593
     - 0 s
   * - ``retry_wide_window``
     - Reissued Read classed as out of sequence
     - 478,695
     - 1,359,429
     - 3 s
   * - ``retry_rnr_drops_fatal``
     - Retry counted after a fatal NAK arrived
     - 16,031
     - 38,162
     - 0 s
   * - ``pipe_no_issue_hold``
     - RAM read and written in the same cycle
     - 566
     - 801
     - 0 s
   * - ``pipe_no_s3_forward``
     - Pipeline response differs from the sequential responder
     - 6,328
     - 11,198
     - 0 s
   * - ``pipe_ack_before_write``
     - An ACK covers a payload write that failed
     - 27,606
     - 61,279
     - 0 s

The whole run took 2 min 48 s and exited with status 0, and both shipped
models finished well inside the five-minute limit of the script. The checkers
of ``nr_retry`` and ``nr_rsp_pipe`` were also built and run alone without the
limit, with the options of the script, at the same load. They gave the same
results and counts in 33 s and 67 s. At a load average near 25 both shipped
models have also been stopped at the limit, so a pass on a busier host is not
assured.
``retry_wide_window`` reported 45,888 errors in all, among them new
requests read as duplicates (section 4.3). Every variant runs with a fault
budget of two to keep it short. The unit testbenches of ``nr_rtx`` and
``nr_rsp`` must carry each failing case of section 4 as a directed test.

4. Findings
===========

4.1 Restart-pending ends at the recovery PSN
--------------------------------------------

As first written, the restart rule ended restart-pending when a response or
ACK at or past P arrived.
Both readings of that rule count more retries than there were losses.

When restart-pending ends at the first advance (``retry_end_at_p``), the last
response of the Read is lost and the next ACK restarts the QP at that PSN. The
Atomic acknowledge behind it is dropped, as go-back-N requires. The resent Read
response then ends the restart, and the responder's ACK for the resent Write
carries its newest PSN, which covers the Atomic. The requester takes this as a
second implicit NAK.

When any ACK at or past P ends it (``retry_end_on_ack``), a second ACK that
covers the same incomplete Read restarts the QP again.

The shipped rule keeps restart-pending until the oldest unacknowledged PSN
reaches the recovery PSN, which is the next new PSN at the time of the restart.
Until then a sequence-error or implicit NAK before the recovery PSN may answer
a packet sent before the resend, and carries no news that the ACK timer would
not also catch. One at or past the recovery PSN answers a packet that had not
been sent when the restart was decided, so it acts. This matters when a Read
or Atomic whose resent answers are lost keeps the oldest unacknowledged PSN
from moving, because only such an answer then ends the wait before the
timeout.

4.2 RNR NAKs end restart-pending
--------------------------------

When restart-pending drops RNR NAKs for P (``retry_drop_rnr``), one early
timeout on a Send that has no receive WQE is enough. The resent Send draws RNR
NAKs, they are dropped, and the ACK timer expires on a quiet link and counts a
retry. A run with the fault check removed reached Error after three more
timeouts on a QP with rnr_retry 7 and one fault. RNR NAKs and fatal NAKs are
therefore always processed and end restart-pending.

4.3 Half the PSN space
----------------------

With the window above half the PSN space (``retry_wide_window``), the Send,
Read and Write of the workload are sent together, and five PSNs are still
unacknowledged once the Send is. An early timeout then reissues the Read at
PSN 7 while the responder's ePSN is 4, and the distance of 3 classes it as out
of sequence, so the responder would send a sequence-error
NAK instead of replaying the Read. The same run also finds new requests more
than half the space ahead of ePSN classed as duplicates. With the window at
half the space, every class is exact.

4.4 RNR wait
------------

An ACK timer left running during the RNR wait (``retry_rnr_timer``) expires
and counts a retry for a Send that was only refused. The responder also sees
the packets behind a refused Send as out of sequence. When the RNR NAK does
not set the NAK-sent flag and the requester acts on sequence-error NAKs during
the RNR wait (``retry_rnr_naks``), the NAK for the next packet counts a retry
as well. Either measure alone passes. Both are required, because each end may
face a peer that lacks the other. With the records released at the RNR NAK,
the requester drops every response during the wait, not only NAKs.

A response to a packet sent before the rewind can still arrive after the
resend has started, when the RNR timer expired early. Its PSN can lie past the
next new PSN, and it must then be dropped as unexpected, never read as
current. The first run of the rewound model stopped on such a read response.

4.5 Issue into S0
-----------------

With only the rule of one descriptor every two cycles (``pipe_no_issue_hold``),
a descriptor that reaches the FIFO one cycle late enters S0 three cycles after
the one ahead of it, and its read meets that descriptor's write from S3 on the
one-port RAM. The shipped rule holds a descriptor out of S0 while S2 is busy,
so S3 never writes during an S0 cycle, and it keeps the rate of one every two
cycles under a full FIFO.

4.6 Forwarding
--------------

Forwarding from S3 is required. Without it (``pipe_no_s3_forward``), two Sends
of one QP are issued two cycles apart. The first draws an RNR NAK and sets the
NAK-sent flag. The second, with the next PSN, reads the slice before that write
and sends a sequence-error NAK that the sequential responder suppresses. Forwarding
from S2 is never used, because S1 and S2 never hold descriptors in the same
cycle at this issue rate. It is more than needed and can be left out.

4.7 Responses lost in the RNR wait
----------------------------------

A fault can let a copy of the NAKed request through. In the counterexample an
early ACK timeout resends the Send, the first copy draws the RNR NAK, the
driver posts a receive, and the second copy and the Read behind it execute.
The requester rewinds on the RNR NAK and drops the ACK and the three read
responses that follow. After the resend, the responder answers the duplicate
Send with an ACK for its newest PSN, which covers the Read, and the requester
counts an implicit NAK. One fault thus costs two retries. This follows from
the rule that the RNR wait drops every response. The checker counts one such
loss per wait in which a response of an executed request was dropped, and the
case stays a known cost of the rule.

4.8 Acknowledgement after the write responses
---------------------------------------------

When the acknowledgement stage does not wait for write responses
(``pipe_ack_before_write``), a Send is acknowledged while its payload write is
open, and the write then fails. The requester would complete the WR with
success while the data never reached host memory. The shipped rule waits for
the write of the packet, and queue order gives the writes of every earlier
packet of the QP. The unit testbench of ``nr_rsp`` carries this case as its
write error case.

4.9 Fatal NAK in the RNR wait
-----------------------------

When the requester drops a fatal NAK during the RNR wait
(``retry_rnr_drops_fatal``), it resends after the RNR timer to a responder
that has entered Error and answers nothing, and the ACK timer then counts
retries until the QP reaches Error. The QP ends in Error either way, but with
the wrong status and after the full retry time. In the counterexample the
link duplicates the Send. The responder refuses the first copy with an RNR
NAK, the driver posts a receive, the second copy executes, and the Read behind
it fails with a fatal NAK. The requester starts the RNR wait at the RNR NAK and
drops the ACK and the fatal NAK that follow it. After the resend, the next ACK
timeout counts a retry. A fatal NAK is therefore processed in every state.

5. Rules for the RTL
====================

5.1 Requester
-------------

1. A new message is held back while its last PSN plus one, less the oldest
   unacknowledged PSN, modulo 2\ :sup:`24`, would exceed 2\ :sup:`23`. A Read
   counts all its response PSNs. Resent packets are never held back.
2. A response PSN is compared with the oldest unacknowledged PSN U and the next
   new PSN N. With d = (PSN − U) mod 2\ :sup:`24`, the response is current when
   d < (N − U) mod 2\ :sup:`24`, stale when d ≥ 2\ :sup:`23`, and unexpected
   otherwise. Stale responses are dropped with no effect. Unexpected responses
   are dropped and counted.
3. A response acknowledges every PSN below its own, and an ACK also its own
   PSN. Acknowledged records retire up to the first Read or Atomic whose
   response has not arrived. An acknowledged range that reaches past such a
   record is an implicit NAK from that record's first missing PSN.
4. A restart resends from P, the oldest unacknowledged PSN, sets
   restart-pending and records the recovery PSN, which is the next new PSN at
   that moment.
5. While restart-pending is set, sequence-error NAKs and implicit NAKs whose
   PSN lies before the recovery PSN still retire what they acknowledge but
   neither restart nor count, and only the ACK timer restarts the QP on them.
   One at or past the recovery PSN restarts and counts.
6. Restart-pending ends when the oldest unacknowledged PSN reaches the recovery
   PSN, or when an RNR NAK or a fatal NAK is processed. RNR NAKs and fatal NAKs
   are always processed.
7. The retry counter counts each ACK timeout, sequence-error NAK and implicit
   NAK that restarts the QP. The RNR counter counts each RNR NAK acted on,
   except with rnr_retry 7. Both reload whenever the oldest unacknowledged PSN
   advances. A failure that finds its counter at zero moves the QP to Error.
8. An RNR NAK acted on releases the NAKed message and every later one, and
   moves the oldest unacknowledged PSN, the next new PSN and the resend pointer
   to the first PSN of the NAKed message. It stops the ACK timer and starts the
   RNR wait.
9. During the RNR wait every ACK, read response, sequence-error NAK and RNR
   NAK is dropped and counts nothing. A fatal NAK moves the QP to Error. The RNR timer expiry lets the QP send
   again, and the wait ends when the first packet of the resend leaves.

5.2 Responder
-------------

1. With d = (PSN − ePSN) mod 2\ :sup:`24`, a request is expected when d = 0,
   out of sequence when 0 < d < 2\ :sup:`23` and a duplicate otherwise.
2. A sequence-error NAK and an RNR NAK both set the NAK-sent flag. The flag is
   cleared when the expected PSN arrives and set again if that packet draws an
   RNR NAK.
3. A duplicate Send or Write is answered with an ACK for ePSN − 1. It is queued
   in PSN order behind every response still pending for the QP and coalesces
   with an ACK already queued.
4. A duplicate Read whose PSN lies inside a Read still in progress restarts
   that Read at the duplicate's PSN in the same entry, and its last PSN must
   equal the entry's. Any other duplicate Read or Atomic waits until the QP has
   no Read or Atomic entry left.
5. A duplicate Atomic is answered with the value saved for its own PSN and is
   never executed again.

5.3 Responder slice pipeline
----------------------------

1. A descriptor reads the slice RAM (its S0 cycle) only in a cycle in which S1
   holds no descriptor and S3 does not write. Its read therefore never meets
   the write of the descriptor ahead of it.
2. S1 takes the slice from S3 when S3 holds the same slot. S3 writes the whole
   slice, and a masked write must forward the same fields.
3. Forwarding from S2 into S1 is not needed. If it is built, it must win over
   S3.
4. RQ doorbells pass through the pipeline as descriptors and never write the
   slice RAM directly.
5. A packet's response obligation leaves only after every payload write of it
   and of every earlier packet of its QP has its write response. A write
   error response turns it into a NAK remote operational error and stops the
   QP, and no later packet of the QP is acknowledged.

6. Running the models
=====================

``make model`` runs ``dv/murphi/run.sh build/model``, and the script may be run
alone with any build folder as its argument. It needs rumur (Debian package
``rumur``) and a C compiler. It compiles each generated checker with
``-O2 -mcx16`` and runs it with two threads and a limit of five minutes. The
script exits non-zero when rumur is missing, when a model reports an error or
an unreached cover, when a variant does not fail with its expected error, or
when any run takes longer than five minutes.
