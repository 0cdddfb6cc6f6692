====================================
nr_sched: Doorbells and Scheduling
====================================

1 Design
========

``nr_sched`` takes SQ doorbells, keeps every send queue that has work on one
of 16 ready lists (one per SL), and grants the QP at the head of a list to
``nr_req``. The SLs are served in deficit round robin, a QP with a static
rate is paced through a calendar, and a QP refused for credits, records or
the PSN window waits for the matching wake from ``nr_rtx``.

The unit is built from the modules below.

===================== ===========================================================
Module                Role
===================== ===========================================================
``nr_sched``          Input queues and the connections between the blocks
``nr_sched_db``       Coalescing doorbell queue and lookup requests
``nr_sched_update``   Update pipeline over the scheduler slice
``nr_sched_hold``     Slot phases and hold bits
``nr_sched_charge``   Quantum and rate tables, grant charges, append delay
``nr_sched_grant``    Ready lists, SL deficit round robin, grant pipeline
``nr_sched_list``     FIFO lists linked over slots (16 SL lists and the record
                      wait list)
``nr_sched_pace``     Pacing calendar of linked buckets
``nr_sq_slice``       Slice RAM with write forwarding, shared with ``nr_req``
===================== ===========================================================

Each slot is in one of four phases, kept in two flops per slot. The hold bit
of a slot is set in every phase but idle, and also from the handshake of a
doorbell lookup hit or a FILL until its event has passed the update pipeline.

========== ==================================================================
Phase      Meaning
========== ==================================================================
Idle       Nothing to send, or the QP cannot be granted
Queued     On a ready list, in the append delay or in the pacing calendar
Granted    In the grant pipeline or holding a grant in ``nr_req``
Waiting    Refused and waiting for a wake (credit, record or window), or
           parked until its RNR backoff ends
========== ==================================================================

1.1 Doorbells
-------------

A doorbell (QPN, producer index) enters an 8-entry queue. A doorbell for a
QPN already queued behind the head only replaces that entry's producer index,
so repeated doorbells of one QP take no room and the register interface is
held only while eight different QPs wait for their lookup. The head is sent
to ``nr_ctx`` on ``db_lookup``. A ``LOOKUP_HIT`` answer enters the update
pipeline with its slot. A ``LOOKUP_DEFERRED`` answer is dropped, because the
producer index was written to the host image and arrives with the FILL.
``nr_ctx`` also sends unasked hits from its pending-doorbell loader. One with
``wake`` set carries no index and is handled as a doorbell with the slice's
own producer index.

1.2 Update pipeline
-------------------

Every change to a slot's scheduler slice passes through one two-stage
pipeline, with the write of stage 1 forwarded to the next event on the same
slot. The slice holds the producer index, the last returned fetch index, SL,
static rate code, state, the restart-pending flag, the credit, window and RNR
wake flags, the RNR park flag, the open-message flag and the wait kind. The events, in priority
order, are the following.

============ =====================================================================
Event        Work
============ =====================================================================
Slice op     FILL queues the QP when ``sq_pi`` differs from ``sq_ci``, unless
             ``sq_deferred`` is set. Such a FILL stores ``sq_pi`` and leaves
             the QP idle until a wake. MODIFY applies the state and the path
             (SL, rate). READ returns ``sq_pi``.
Return       Grant return from ``nr_req`` (see 1.3)
Wake         Wake from ``nr_rtx`` (see 1.4)
Doorbell     Keep the newer producer index (counted from the last fetch
             index, since lookups of one QP can return out of order). Queue an
             idle QP with work unless it is parked.
Record drain QP taken from the record wait list after a record wake
Pace due     QP whose calendar bucket came due goes back to its ready list,
             or goes idle when it is parked
============ =====================================================================

A QP is queued only from the idle, granted or waiting phase, and the update
pipeline never changes the phase of a queued QP. The grant side changes only
queued slots to granted, and granted slots it still holds back to queued or
idle, so the two writers never meet on one slot. Stage 1 also writes the
slot's producer index and grant mode (run, flush or stop) into a copy that
the grant pipeline reads.

An append leaves the update pipeline four cycles after its event, in the
cycle that the charge of the same event is written (section 1.7), so a pop
always reads the charge of the grant that returned.

1.3 Grant returns
-----------------

A return records the fetch index and clears the credit and window wake flags.
The RNR wake flag is cleared only by a ``GRANT_RNR_WAIT`` return. In RTS the
QP is queued again as follows (DR-01, DR-02 and DR-22). A QP queued from a
return with restart-pending set goes to the restart list (section 1.6).

==================== ===========================================================
Reason               Outcome
==================== ===========================================================
``GRANT_SQ_EMPTY``,  Queued when the producer index differs from the fetch
``GRANT_QUANTUM``,   index, restart-pending is set or ``msg_open`` is set, idle
``GRANT_RESTARTING`` otherwise
``GRANT_RD_LIMIT``   Queued when a credit wake came during the grant, waiting
                     for one otherwise
``GRANT_PSN_WINDOW`` Queued when a window wake came during the grant, waiting
                     for one otherwise
``GRANT_NO_RECORD``  Queued when a record wake came in the last 1,023 cycles,
                     otherwise waiting on the record wait list
``GRANT_RNR_WAIT``   Queued when the RNR wake came before the return, waiting
                     for it otherwise
``GRANT_STOPPED``    Idle until a state change
==================== ===========================================================

The other reasons also queue the QP when its RNR wake flag is set, so the
grant that collects the RNR wait is issued. In SQ Error or Error a QP is
queued on the restart list while its producer index differs from the fetch
index, so ``nr_req`` can flush every posted WQE. In SQD a ``GRANT_RNR_WAIT`` return parks the QP
as in RTS, because the backoff outlasts the state, and a return with
``msg_open`` set queues it, so a paced message finishes before the QP stops
(DR-27). In any other state the QP goes idle.

Every return that ends a grant copies its ``msg_open`` bit into the slice,
and a ``park_only`` return clears it. While the bit is set in SQD, the mode
copy that the grant pipeline reads is ``SCHED_RUN``, so the QP is paced and
granted there like a QP in RTS. The copy is written again at every return in
SQD.

A MODIFY into SQ Error or Error queues an idle QP even when its producer
index equals the last returned fetch index, and so does a MODIFY into RTS of
an idle QP whose RNR wake flag is set. The same MODIFY ends every wait of
the QP. A QP waiting for a credit (the Read/Atomic limit or a fence), for
the PSN window or for its RNR backoff is queued at once, and the QP waiting
for records is queued by the record drain that the MODIFY starts. Every QP
queued in SQ Error or Error goes to the restart list (section 1.6), and so
does one whose calendar bucket comes due in those states.

Every return carries ``quantum_left``, the grant's quantum less the bytes of
the messages it accepted (each charged at least 64 bytes). It is negative
when the last message overran the quantum. The return sends it to the charge
block with the slot's SL and rate code.

1.4 RNR park
------------

The RNR park flag keeps a QP in RNR backoff from being made ready (DR-28).
It is set by the RNR rewind, whether or not the QP holds a grant at that
moment. A rewind of a QP with a live grant in ``nr_req`` ends the grant with
a ``GRANT_RNR_WAIT`` return. A rewind of a QP without one is reported by a
return with ``park_only`` set, which carries the rewound fetch index, ends no
grant and leaves the phase as it is. Both set the flag unless the RNR wake
flag shows that the expiry has already arrived, because the rewind travels
through ``nr_req`` and the expiry comes straight from ``nr_rtx``.

While the flag is set, the following events leave the QP where it is.

==================== ===========================================================
Event                Outcome for a parked QP
==================== ===========================================================
Doorbell             Index recorded, QP not queued
Pace due             QP goes idle instead of back to its list
Credit, window and   QP not queued
restart wakes
Record drain         QP goes idle
Other grant returns  QP goes idle (a return that trails the rewind)
==================== ===========================================================

``WAKE_RNR_EXPIRED`` clears the flag and then acts as in section 1.5. A
MODIFY into any state other than RTS and SQD clears it as well, because
``nr_rtx`` cancels the RNR timer on a move to SQ Error or Error. A QP that
was already on an SL list when it was parked can still be popped. Its grant
finds the RNR-wait flag of ``nr_req`` and is returned at once with
``GRANT_RNR_WAIT``, so nothing is sent, and the return parks it as above.

1.5 Wakes
---------

``WAKE_CREDIT`` and ``WAKE_WINDOW`` queue a QP waiting for them and set the
matching wake flag of a QP that still holds its grant, so a wake that arrives
before the return is kept. ``WAKE_RNR_EXPIRED`` queues a QP parked for its
RNR backoff. In any other phase it sets the RNR wake flag, and it also queues
an idle QP in RTS and a QP waiting for credits or the window, because the
``GRANT_RNR_WAIT`` return it ends may still be ahead of it in ``nr_req``.
``WAKE_RESTART`` queues an idle or waiting QP on the restart list and sets
restart-pending on a granted one. ``WAKE_RECORD`` is global. It drains as
many QPs from the record wait list as the list held at that moment, one per
cycle, and each is queued again. A refusal can be reported after the record wake that follows it, so a
record refusal within 1,023 cycles of a record wake queues the QP at once.

1.6 Deficit round robin and grants
----------------------------------

A round-robin arbiter pops the head of one SL list per cycle among the SLs
that have a QP listed and no debt. A grant carries the slot, the producer
index and the SL's whole ``SL_QUANTUM``. ``nr_req`` accepts messages while the
quantum is positive, so the last message of a grant can overrun it. When the
grant is returned in RTS, the overrun is added to the SL's debt, and an SL in
debt is not popped.

Debts are paid in rounds. A round ends in the first cycle in which every SL
that has a QP listed or a grant out is in debt or has been popped since the
round began. At the end of a round every SL in debt that was not popped in
it pays one quantum off its debt. The payment that clears a debt leaves the
rest of the quantum as a credit against the next overrun, and an SL with
nothing listed or granted at a round end loses its credit. An SL whose only QP holds a grant therefore
keeps its place in the round while its list is empty, and the other SLs pay
no debt until that grant returns.

The grants out of each SL are counted from the pop. A pop that ends in the
calendar or as a stopped QP is taken back in stage 2 of the grant pipeline,
and a return is taken off four cycles after it leaves the update pipeline,
when its debt and its append have landed. The SL of each grant is kept by
slot, because a MODIFY can move the QP to another SL while it holds the
grant. Without these delays an SL would look idle for a few cycles at every
pop and return, and the rounds that end in those cycles would pay the other
SLs' debts for nothing.

The share rule is as follows. While a set of SLs stays backlogged (a QP
listed or granted at every round end), an SL whose grants do not overlap is
either popped or pays one quantum in every round. Over *n* rounds the bytes
granted to it differ from *n* times its quantum by less than one quantum plus
one message, so its share of the granted bytes tends to its quantum divided by
the sum of the quanta of the backlogged SLs. An SL with several QPs can be
popped more than once in a round, before the returns charge the overruns, and
each extra grant out at once can take up to one more quantum. An SL with a
quantum of 0 has its debt cleared at the next round end, and each of its
grants carries one message.

A QP with a restart pending is queued on an eighteenth list, the restart
list, which is popped ahead of the SL lists and outside the round robin
(DR-30). Such a grant carries the quantum of the QP's SL, its overrun is
charged to that SL as a debt, and it is not counted among the SL's grants
out. A QP in SQ Error or Error is queued on the same list, and its flush
grants are not paced and charge no debt, so a flush never waits for the
debt of its SL.

A QP that is already on an SL list when a MODIFY moves it to SQ Error or
Error cannot be unlinked from it. The MODIFY marks the slot instead and
counts the mark against the SL of the slice, and an SL with a marked QP
listed is popped even while it is in debt. Other QPs popped from it in
that time are granted and charged as usual, so their overruns add to the
debt. The mark is cleared and the count drops when the slot is popped from
any list. A MODIFY that meets the pop of its own slot in the same cycle
sets no mark, because the QP is then already on its way to its grant. A QP that a MODIFY moved to another SL while it was on a list is not
granted from the old list. Stage 2 of the grant pipeline compares the SL
copy with the list it was popped from and puts the QP in the calendar at
the next bucket instead, and the due event appends it to the list of its
new SL (DR-32). The path change itself, from a MODIFY or a path migration,
reaches the slice as a MODIFY with the AV mask bit, which writes the SL and
rate code of the slice and of its copy.

The grant pipeline has two stages after the pop and never stalls. A pop is
made only while the 4-entry grant output queue has room for every grant in
flight, counted from registered occupancy, so ``grant_ready`` reaches nothing
but that queue. Stage 1 reads the producer index, mode and rate code copy, the
start cycle of the slot's last grant and its charge, and computes the cycles
until the slot is eligible. Stage 2 grants the QP and records the current
cycle as its start, puts it in the calendar, or drops a stopped QP to idle. A
copy written while its slot is in the pipeline is patched into the stage.

1.7 Pacing
----------

A QP whose rate code selects a nonzero ``RATE_TABLE`` entry (cycles per 64
bytes) is paced. Its grants carry ``paced`` and a quantum of one byte, so
each grant takes one packet of a Send or Write of several packets, or one
message of one packet (DR-27, see the ``nr_req`` datasheet). A return inside
a message carries ``msg_open`` and queues the QP again through its list and
the calendar. When a grant returns, the charge block computes its charge as
the entry times the bytes used, rounded up to 64 bytes, where the bytes used
are the grant's quantum less ``quantum_left``, which ``nr_req`` charges with
the payload of the packet. The overrun of a paced grant is
still counted against the SL quantum for the debt. The charge is saturated
below 2^30 cycles, and a FILL writes a charge of 0. A popped QP is eligible
once the start cycle of its last grant plus the charge has passed. A QP popped
before that is put in the calendar at ``(ahead >> ceil(log2(PACE_TICK))) + 1``
buckets, at most 63, and checked again when it comes due. A distance larger
than the charge means that the start cycle wrapped around after a long idle
time, and the QP is granted.

Each slot also has a passed bit, set once its next eligible cycle has gone
by, and the time is compared at a pop only while the bit is clear (DR-31).
A charge written at a return clears the bit, and a charge of 0 (a FILL, or a
QP that is not paced) sets it. A sweep reads the start and charge of one
slot in every cycle without a pop and sets the bit of a slot whose time has
passed. With a grant at most every second cycle on average (section 2) the
sweep visits every slot within about 4,096 cycles, far inside half the
counter period of 2^31 cycles, so a compare never wraps (reasoned). The bit
is not written back, so a refilled QP starts eligible. The calendar has ``Cfg.pace_buckets`` buckets of
``PACE_TICK`` cycles. Each bucket is a linked list, and a due bucket is
detached and walked one slot per cycle. Ticks that pass during a walk are
served afterwards in order.

The pacing rule and its tolerance are as follows. From the start of one grant
of a paced QP to the start of any later grant, the QP is granted no more bytes
than its rate allows, counted in payload rounded up to 64 bytes. Each grant
carries one packet, so in any window the payload of a paced QP on the wire
exceeds the rate times the window by at most one packet (the PMTU), plus the
bytes that a difference in requester latency between the first and the last
packet moves into the window. Headers are not charged. A flush grant is not
paced, and a go-back-N resend is not paced (see the ``nr_req`` datasheet).

2 RAMs and rates
================

The RAMs of the unit and their accesses per cycle are listed below.

=================== ============= ======= ==========================================
RAM                 Size          Ports   Accesses
=================== ============= ======= ==========================================
Slice               2,048 x 53    1r1w    1 read, 1 write per update event
Index, mode, rate   2,048 x 28    1r1w    1 write per update, 1 read per pop
and SL copy
Grant SL            2,048 x 5     1r1w    1 write per grant, 1 read per return
Grant start         2,048 x 32    1r1w    1 write per grant, 1 read per pop or
                                          sweep step
Grant charge        2,048 x 32    1r1w    1 write per return or FILL, 1 read
                                          per pop or sweep step
List links          2,048 x 11    1r1w    1 write per append, 1 read per pop
Flush mark SL       2,048 x 4     1r1w    1 write per mark, 1 read per pop
Calendar links      2,048 x 11    1r1w    1 write per insert, 1 read per due slot
=================== ============= ======= ==========================================

The sustained rate of the unit is one grant per cycle from the grant
pipeline and one event per cycle in the update pipeline. A grant costs one
return event, and a doorbell one more, so with one WQE per grant the update
pipeline limits the unit to one grant every two cycles, within the rate of
one 64-byte packet every three cycles. These rates follow from the pipeline
structure and were not measured at the top level.

The RAM writes never share a port, so the only conflict is that a record
drain and a grant share the list read port and alternate.

3 Timing structure
==================

Synthesis of commit ``04e9f8d`` before placement misses the 2,500 ps clock
by 1,091.3 ps at 3,832 endpoints, and its failing paths have not been
analysed. The grant pipeline has no stall, so that ``grant_ready`` does not
reach the slot phase flops. ``grant_ready`` drives only the output queue, and
the pop is decided from registered occupancy, the list counts, the SL debt
flags and the arbiter state. The charge multiply (16 by 24 bits) is split
into two partial products and a sum over three stages beside the update
pipeline. At a round end every SL debt takes a 34-bit subtract followed by a
34-bit add in one cycle, and the round end itself is a 16-input AND of
registered flags.

The hold bits come from two flops per slot for the phase, one flop per slot
that is set while the phase is not idle, and one flop per slot for a
doorbell hit or FILL still between its handshake and the end of the update
pipeline. That flop is set by the handshake and cleared when the event
leaves stage 2, unless another tracked event of the slot is still in the
input queues, which costs four slot compares per queue. Each writer of these
flops addresses one slot by its index, so no logic runs over all 2,048 slots
in a cycle and ``hold`` is the OR of two flop vectors. The passed bits of
section 1.7 are one more flop per slot, read by index in stage 1 of the
grant pipeline, and the flush marks of section 1.6 are another, read by
index at the pop and at the MODIFY. Synthesis of this structure has not finished.

4 Measured
==========

The unit was run alone in a testbench that is not part of the repository, at
the reduced build (64 slots), before the RNR park, the restart list and the
passed bit were added. Its requester model takes every grant, returns it 500
cycles later (20 for the paced case) with the fetch index and
``quantum_left`` of whole messages, and holds returns while more than 128 KB
of accepted messages wait for a port that drains 19 bytes per cycle. The
share is that of the bytes accepted while both SLs still had work. The
results are listed below.

=================================== ==========================================
Case                                Result
=================================== ==========================================
One QP on SL 1 (quantum 4 KB) and   Share of SL 2: 0.736 (0.75 expected)
one on SL 2 (12 KB), 64 KB messages
16 QPs on each of those SLs         Share of SL 2: 0.733
Rate code 13 (26 cycles per 64 B),  One message per grant. Shortest time
2 KB messages, 8 KB quantum         between grants 885 cycles against a
                                    charge of 832
=================================== ==========================================

The top-level tests below were run on the build with per-packet pacing,
with ``+test=name +seed=n`` and the arguments of their line in the suite,
followed by the packet check. The figures come from the test's own report.

================================ ============================================
Test                             Result
================================ ============================================
``static_rate_pacing`` seed 1    Passes: 2.395 bytes per cycle over 55,425
                                 cycles against 2.462 for rate code 13 with
                                 four 32 KB Writes (3.248 with pacing per
                                 message)
``dr27_paced_message`` seeds 1   Pass: the drain follows the 69th packet (Write
and 2                            Last), nothing leaves in SQD, and the 4 KB
                                 Write follows in RTS. 1.061 and 1.063 bytes
                                 per cycle against limits of 4.571 and 6.400
                                 (rate codes 7 and 5), because each packet
                                 waits for two host reads of its WQE, the
                                 first 64 bytes and the SGE tail (section 5)
``static_rate_pacing`` seed 2    Fails its rate check only: 5.604 bytes per
with ``+link_drop_per_mille=50`` cycle against 2.000 for rate code 16,
(not a suite line)               because each go-back-N resend sends the
                                 rest of the open message at port rate
                                 (section 5). Every CQE and page compares
``static_rate_pacing`` seed 1    Passes with the same figure. Only ACKs were
with 20 per mille drops,         dropped, and every paced packet asks for
duplicates and delays            an ACK, so the next ACK covers the loss
(not a suite line)
``drr_sl_shares``                Passes: share 0.799
``dr28_rnr_park``                Passes (doorbells in three backoffs, and a
                                 paced QP whose next message waits in the
                                 calendar at the NAK)
``perf_nak_restart``             Passes: 629 cycles against 680
``perf_write_4k``                Fails its target: 67.71 % of bus capacity
                                 against 92
``perf_small_writes``            Fails its target: 7.00 cycles per packet
                                 against 3
``sqd_drain``                    Passes
``window_wait_flush``,           Pass with the flush of a QP in SQ Error or
``window_hold_flush`` and        Error granted ahead of the SL lists, and a
``credit_wait_flush`` seeds 1    listed QP's SL popped past its debt.
and 6                            Without that grant ``window_wait_flush``
                                 and ``credit_wait_flush`` fail (the held
                                 WR is never flushed and no flush done is
                                 raised in 50,000 cycles), while
                                 ``window_hold_flush`` passes
``rnr_retry``,                   Pass
``rnr_infinite_modify_error``,
``rnr_flush_in_flight``,
``rnr_exhausted_in_flight``,
``dr23_rnr_duplicate_nak``,
``dr23_rnr_sequence_nak``,
``rnr_psn_wrap``,
``flush_done_order``,
``write_basic``,
``path_migration``,
``fence_after_read``,
``dr01_doorbell_during_grant``,
``send_write_sweep`` seeds 1
and 2, ``loss_random`` seed 1
================================ ============================================

5 Open points
=============

* The grant quantum charged for a refusal (``GRANT_RD_LIMIT``,
  ``GRANT_NO_RECORD``, ``GRANT_PSN_WINDOW``) includes the messages accepted
  after the refused one, which ``nr_req`` fetches again. The charge is then
  larger than the bytes sent.
* A QP that waits in the calendar when it is moved to SQ Error or Error is
  granted only when its bucket comes due, at most 63 ticks of ``PACE_TICK``
  later, because a calendar bucket cannot be unlinked either.
* A QP marked for its flush on an SL list is counted against the SL of its
  slice. If a MODIFY moved the QP to another SL while it was listed, the
  count exempts the new SL, and the old list is popped only once its debt
  is paid. The count drops two cycles after the pop, so an SL can be popped
  up to twice more past its debt after the marked QP leaves it.
* ``LOOKUP_BUSY`` and ``LOOKUP_INVALID`` answers drop the doorbell.
* A paced packet is charged its payload rounded up to 64 bytes plus one
  64-byte block for its headers. That covers the headers of a middle packet
  over IPv4 without VLAN (58 bytes) and is 14 bytes short over IPv6, so an
  IPv6 QP at PMTU 256 can exceed its rate by about 4 % (reasoned).
* Each grant of a paced QP costs one WQE read from host memory (see the
  ``nr_req`` datasheet), so a paced QP sends at most about one packet per
  host-read round trip whatever its rate. With reads returning after 480
  cycles that is about 7 bytes a cycle at PMTU 4096 and 2 at PMTU 1024
  (reasoned). A WQE with more than one SGE needs a second read for its SGE
  tail, and ``dr27_paced_message`` (PMTU 1024, two SGEs) measures 1.06 bytes
  a cycle. Resuming from the record in ``nr_rtx``, as the architecture
  describes, would remove the WQE reads and is not built.
* A go-back-N restart inside a paced message resends the message from the
  restart PSN to its end at port rate, so under loss a paced QP exceeds its
  rate (see the table of section 4). Stopping the resend at the last packet
  sent needs the restart walk to end inside a record, which is not built.
* The mode copy read by the grant pipeline is written from the slice row
  at a MODIFY, so the ``nr_sched_update`` output to the grant stage patch
  depends on the slice read.
* A QP already queued on an SL list when it is parked is still granted once,
  and ``nr_req`` returns that grant at once because of its own RNR-wait flag.
* A restart wake for a QP that is queued on an SL list leaves it there, so
  only idle, waiting and granted QPs reach the restart list.
* A round waits for the return of every grant of an SL that is out of debt.
  When such an SL has one QP with a long grant turnaround, an SL in debt pays
  one quantum per turnaround even while the port has room.
