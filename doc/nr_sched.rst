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
``nr_sched``          Doorbell queue, input queues, update pipeline, slot phases,
                      holds
``nr_sched_grant``    Ready lists, SL round robin, grant pipeline, quantum and
                      rate tables, pacing state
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
Queued     On a ready list or in the pacing calendar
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

1.2 Update pipeline
-------------------

Every change to a slot's scheduler slice passes through one two-stage
pipeline, with the write of stage 1 forwarded to the next event on the same
slot. The slice holds the producer index, the last returned fetch index, SL,
static rate code, state, the restart-pending flag, the credit, window and RNR
wake flags and the wait kind. The events, in priority order, are the following.

============ =====================================================================
Event        Work
============ =====================================================================
Slice op     FILL queues the QP when ``sq_pi`` differs from ``sq_ci``. MODIFY
             applies the state and the path (SL, rate). READ returns ``sq_pi``.
Return       Grant return from ``nr_req`` (see 1.3)
Wake         Wake from ``nr_rtx`` (see 1.4)
Doorbell     Keep the newer producer index (counted from the last fetch
             index, since lookups of one QP can return out of order). Queue an
             idle QP with work.
Record drain QP taken from the record wait list after a record wake
Pace due     QP whose calendar bucket came due goes back to its ready list
============ =====================================================================

A QP is queued only from the idle, granted or waiting phase, and the update
pipeline never changes the phase of a queued QP. The grant side changes only
queued slots to granted, and granted slots it still holds back to queued or
idle, so the two writers never meet on one slot.

1.3 Grant returns
-----------------

A return records the fetch index and clears the credit and window wake flags.
The RNR wake flag is cleared only by a ``GRANT_RNR_WAIT`` return. In RTS the
QP is queued again as follows (DR-01, DR-02 and DR-22).

==================== ===========================================================
Reason               Outcome
==================== ===========================================================
``GRANT_SQ_EMPTY``,  Queued when the producer index differs from the fetch
``GRANT_QUANTUM``,   index or restart-pending is set, idle otherwise
``GRANT_RESTARTING``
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
queued while its producer index differs from the fetch index, so ``nr_req``
can flush every posted WQE. In SQD a ``GRANT_RNR_WAIT`` return parks the QP
as in RTS, because the backoff outlasts the state. In any other state the QP
goes idle.

A MODIFY into SQ Error or Error queues an idle QP even when its producer
index equals the last returned fetch index, and so does a MODIFY into RTS of
an idle QP whose RNR wake flag is set. An RNR rewind that found no live
grant moves the fetch index of ``nr_req`` back without a return, so only a
grant in flush mode can tell whether WQEs remain.

1.4 Wakes
---------

``WAKE_CREDIT`` and ``WAKE_WINDOW`` queue a QP waiting for them and set the
matching wake flag of a QP that still holds its grant, so a wake that arrives
before the return is kept. ``WAKE_RNR_EXPIRED`` queues a QP parked for its
RNR backoff. In any other phase it sets the RNR wake flag, and it also queues
an idle QP in RTS and a QP waiting for credits or the window, because the
``GRANT_RNR_WAIT`` return it ends may still be ahead of it in ``nr_req``. ``WAKE_RESTART`` queues an idle or waiting QP and
sets restart-pending on a granted one. ``WAKE_RECORD`` is global. It drains
as many QPs from the record wait list as the list held at that moment, one
per cycle, and each is queued again. A refusal can be reported after the
record wake that follows it, so a record refusal within 1,023 cycles of a
record wake queues the QP at once.

1.5 Grants and round robin
--------------------------

A round-robin arbiter picks one non-empty SL list per cycle and pops its head.
Each list keeps its head and second entry in flops, and the link RAM read for
the entry after the second is issued with the pop, so one list can be popped
every cycle. The grant pipeline then reads the slot's producer index and
pacing state (stage 0), looks up the rate table and compares the time (stage
1), multiplies the charge (stage 2) and grants, defers or drops (stage 3).

A grant carries the slot, the producer index and the SL's quantum from
``SL_QUANTUM`` (bytes, one word per SL). Each SL gets one grant per round,
so the SLs share bytes in the ratio of their quanta when their QPs use the
whole quantum. A QP in a state other than RTS, SQ Error or Error is dropped
at stage 3.

1.6 Pacing
----------

A QP whose rate code selects a nonzero ``RATE_TABLE`` entry (cycles per 64
bytes) is paced. A grant sets its next eligible time to the current cycle
plus the entry times the quantum in 64-byte units (at most 2,047 units). A QP
popped before its time is put in the calendar at
``(ahead >> ceil(log2(PACE_TICK))) + 1`` buckets, at most 63, and checked
again when it comes due. The calendar has ``Cfg.pace_buckets`` buckets of
``PACE_TICK`` cycles. Each bucket is a linked list, and a due bucket is
detached and walked one slot per cycle. Ticks that pass during a walk are
served afterwards in order. A time more than 2^30 cycles ahead is treated as
left over from an earlier QP in the slot and is ignored.

2 RAMs and rates
================

The RAMs of the unit and their accesses per cycle are listed below.

=================== ============= ======= ==========================================
RAM                 Size          Ports   Accesses
=================== ============= ======= ==========================================
Slice               2,048 x 51    1r1w    1 read, 1 write per update event
Producer index copy 2,048 x 16    1r1w    1 write per update, 1 read per grant
Pacing state        2,048 x 40    1r1w    1 read per grant, 1 write per paced grant
                                          or configuration change
List links          2,048 x 11    1r1w    1 write per append, 1 read per pop
Calendar links      2,048 x 11    1r1w    1 write per insert, 1 read per due slot
=================== ============= ======= ==========================================

The sustained rate of the unit is one grant per cycle from the grant
pipeline and one event per cycle in the update pipeline. A grant costs one
return event, and a doorbell one more, so with one WQE per grant the update
pipeline limits the unit to one grant every two cycles, within the rate of
one 64-byte packet every three cycles. These rates follow from the pipeline
structure and were not measured at the top level.

The conflict stalls are the following.

* A configuration write to the pacing state (FILL, or a MODIFY of the state or
  path) holds the grant commit for one cycle.
* A slice op waits while the pacing configuration queue is full.
* A record drain and a grant share the list read port and alternate.

3 Measured
==========

The unit was run in a throwaway testbench with a requester model that holds
grants for 1 to 30 cycles and returns them with random fetch progress and
reasons, a lookup model with 2 to 10 cycles of latency, and wakes sent before
or after the return. With 23 QPs on three SLs, 400 doorbells, a MODIFY to
Error and one paced QP, every QP reached its last producer index, no QP held
two grants, every grant carried its SL's quantum, the paced QP was granted
no sooner than its charge allowed (3,103 cycles for a 3,072-byte quantum at
64 cycles per 64 bytes) and every hold bit was clear at the end. With 23
queued QPs on one SL, 23 grants were issued in 23 cycles.

4 Not built and open points
===========================

* A grant return carries no byte count, so the DRR charge and the pacing
  charge assume the whole quantum was used.
* A MODIFY to SQ Error or Error leaves a queued QP on its list. It is granted
  in flush mode when it reaches the head, which ``nr_req`` needs to flush the
  send queue.
* ``LOOKUP_BUSY`` and ``LOOKUP_INVALID`` answers drop the doorbell.
* The DRR share between SLs was not measured.
