=====================================
nr_ctx: QP Context Cache
=====================================

1 Design
========

``nr_ctx`` maps a local QPN to one of ``Cfg.num_slots`` cache slots and keeps
the slots loaded from the 512-byte context images in host memory. The slots
form sets of ``Cfg.ctx_ways`` ways (256 sets of 8 in the shipped build, 8 sets
of 8 in the reduced build). The set index is the low bits of the 16-bit local
QPN and the tag is the rest, and slot = set x ways + way. The context itself
lives in the slices of the six owning units. ``nr_ctx`` holds only tags, LRU
order and the state of loads and writebacks, and reaches the slices through
the slice bus.

A QPN whose bits 23:16 are not zero, and QPN 0 and 1, are invalid. An RX
packet for one of them, or with an opcode outside the RC request and response
sets, is dropped and counted. Doorbell lookups and commands for QPN 0 or 1 are
answered with ``LOOKUP_INVALID``.

Every lookup goes through one pipeline, one operation per cycle:

* RX descriptors from ``nr_pkt``. Requests (opcodes 0x00 to 0x0c, 0x13, 0x14,
  0x16, 0x17) leave on ``rx_req`` to ``nr_rsp``, responses (0x0d to 0x12) on
  ``rx_rsp`` to ``nr_rtx``, each with its slot.
* RQ doorbells from ``nr_cmd`` (``rq_db`` port or ``CTXCMD_RQ_DB``). They leave
  on ``rx_req`` as ``RX_RQ_DB``, ordered with the packets of the QP.
* SQ doorbell lookups from ``nr_sched``.
* Context commands from ``nr_cmd``.
* Loads of deferred doorbells from the pending-doorbell map.

A miss takes one of ``Cfg.ctx_misses`` miss entries and a victim way. The
victim is written back, the image is read at ``csr.ctx_base + QPN * 512``
(256 bytes, four beats), every slice is loaded with one FILL, and the requests
that waited on the entry are replayed.

While ``rst_n`` is low no port takes or offers a transfer. The tag RAM and the
pending-doorbell map hold no reset, so after reset every tag row and every map
row is written empty (one row per cycle, 256 cycles in both builds) before the
first lookup issues. Inputs that arrive meanwhile wait in the input buffers.

2 Interface
===========

2.1 Ports
---------

The unit has the following ports besides ``clk``, ``rst_n`` and ``csr``
(only ``csr.ctx_base`` is used).

=========================  ===  ===============================================
Port                       Dir  Use
=========================  ===  ===============================================
``rx_request``             in   Parsed RX request descriptor from ``nr_pkt``
``rx_answer``              in   Parsed RX answer descriptor (Read response,
                                ACK, atomic acknowledge) from ``nr_pkt``
``rx_req``, ``rx_rsp``     out  Descriptor with its slot, to ``nr_rsp`` and ``nr_rtx``
``rxb_free``               out  RX buffer span of a dropped packet
``answers_dropped``        out  Free-running 16-bit count of dropped answers, for
                                the ACK expiry hold in ``nr_rtx``
``db_lookup``              in   SQ doorbell (QPN, producer index)
``db_lookup_rsp``          out  Status, slot, QPN and producer index
``rq_db``                  in   RQ doorbell (QPN, producer index)
``ctx_cmd``                in   Context command, one at a time
``ctx_cmd_rsp``            out  Status, slot and, for QUERY, the merged image
``slice_req``              out  FILL, MODIFY, READ or FREE to all six owners
``slice_rsp``              in   One answer per READ from each owner
``hold``                   in   Per-unit pin bits, one per slot
``dma_rd_*``               out  Context image reads (client ``DMA_RD_CTX``)
``dma_wr_*``               out  Writebacks and producer-index writes (``DMA_WR_CTX``)
``uevent``                 out  Host error outcomes to ``nr_cmd`` (``UEV_CTX_RD_ERR``,
                                ``UEV_CTX_WR_ERR``)
``counters``               out  Counter words 16 to 23
=========================  ===  ===============================================

2.2 Lookup results
------------------

The outcome of a lookup depends on its source, as listed below. A QP "waits"
while it has a miss entry that is not yet filled, or parked requests that
have not been replayed.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Source
     - Resident or waiting QP
     - Missing QP
   * - RX packet
     - Forwarded with its slot, or parked behind earlier parked descriptors of
       the QP (dropped if the park queue is full).
     - Fetched and parked. Dropped when no miss entry, no park entry or no
       unpinned way is free.
   * - RQ doorbell
     - Forwarded or parked like a packet.
     - ``rq_pi`` written into the host image (2 bytes at image byte 204). No
       fetch.
   * - SQ doorbell
     - ``LOOKUP_HIT``, after the fill when the QP waits. Deferred when the
       QP's way is free of requester work and no other way of the set is
       (section 3.5).
     - Fetched, then ``LOOKUP_HIT``. If the set has no way for requester work,
       ``sq_pi`` is written into the host image (2 bytes at byte 192), the QP
       is marked in the pending-doorbell map and ``LOOKUP_DEFERRED`` returns.
   * - CREATE
     - FILL from the command image when the slot is unpinned, else BUSY.
     - Way allocated without a fetch and filled from the command image, else
       BUSY.
   * - MODIFY, QUERY
     - Slice MODIFY with the command's mask, or READ and the merged image.
       Waits behind a load.
     - Fetched, then as for a resident QP. BUSY if no way or miss entry is
       free.
   * - DESTROY
     - FREE and tag cleared. BUSY while any unit holds the slot or it has a
       miss entry.
     - ``LOOKUP_HIT`` with slot 0. The pending-doorbell bit is cleared.

Doorbell answers of one QPN leave in the order of their lookups. Answers of
different QPNs may pass each other, because a hit is answered while an
earlier miss waits for its fill, so ``nr_sched`` matches answers by the QPN
they carry. Descriptors of one QP leave in arrival order on each of
``rx_req`` and ``rx_rsp``. Requests and responses wait in separate input
lanes, so a response may pass an earlier request and the reverse, also
within one QP. The two kinds go to different units and share no context
field. Once a descriptor has been looked up, a response parks behind a
parked request of its QP like any other descriptor.

2.3 Counters
------------

The counters are 32 bits, wrap and are cleared by reset. Their indexes within
the block's range (global index 16 + n) are as follows.

=====  ======================================================================
n      Event
=====  ======================================================================
0      RX packet dropped: invalid QPN or opcode, or RQ doorbell for QPN 0 or 1
1      RX packet dropped: no free miss entry, or waiting on a load that failed
2      RX packet dropped: park queue full
3      RX packet dropped: every way of the set pinned
4      Context fetch (a miss that reads the host image)
5      Writeback completed
6      SQ doorbell deferred
7      Command answered ``LOOKUP_BUSY``
=====  ======================================================================

Every answer (opcodes 0x0D to 0x12) dropped with counter 0, 1, 2 or 3 also
advances ``answers_dropped`` at the decision stage. An answer that was
parked counts once, at the replay that drops it.

3 Structure and pipeline
========================

3.1 Lookup pipeline
-------------------

The pipeline has three stages. The tag RAM is read in the issue stage and
written by the decision, once per operation.

========  ======================================================================
Stage     Work
========  ======================================================================
Issue     Pick one operation in this order: parked RX replay, abort of a
          failed miss entry, command, doorbell replay, new doorbell, new RQ
          doorbell, map load, new RX descriptor (the request and response
          lanes take turns). An operation that may leave
          on an output queue is picked only while that queue has a place
          for it (section 5.1). Read the tag row of its set (valid bits,
          tags, stuck bits and LRU age matrix of all ways).
Read      Forward the last tag write if it was to the same set. Compare the tag
          with all ways in parallel. Gather per way the holds of the six units,
          the miss entries, the hand-over windows and the command pin. Compare
          the QPN with every miss entry.
Decision  Fold in the effect of the decision made in the previous cycle on the
          same set (its row, its way and its new miss entry). Choose the victim,
          decide the outcome, write the tag row and update the queues.
========  ======================================================================

The stages are split over the following modules.

====================  =========================================================
Module                Function
====================  =========================================================
``nr_ctx``            Tag RAM, stage registers, miss entries, park queue and
                      doorbell wait queue
``nr_ctx_issue``      Input buffers and RX lanes, the issue choice and the
                      issued operation, the places reserved for doorbells
                      and the tag RAM clear after reset
``nr_ctx_decision``   Decision stage: resources, abort of failed entries, new
                      row and write log, event FIFO and counters
``nr_ctx_view``       Read stage and the view of the set at the decision:
                      hits, pins, miss entry match, victim and requester room
``nr_ctx_decide``     Combinational outcome of the decision (dispatch, park,
                      drop, allocate, writer job, map update, command answer
                      and counter events)
``nr_ctx_out``        Output queues toward the units, their reserved places
                      and the drop queue
``nr_ctx_host``       Fetch, writer, pending-doorbell map and command engine
``nr_ctx_pkg``        Lookup kinds and output lanes, LRU index and priority
                      helpers shared by the modules above
====================  =========================================================

The victim is a free way of the set if one is unpinned, otherwise the least
recently used unpinned way, found from the 28-bit age matrix by a parallel
compare. A way is pinned while any unit holds its slot, while a miss entry
owns it, while a descriptor or doorbell answer for it is queued toward a unit
or was handed over in the last two cycles, and while a command works on it.
Every lookup that reaches a slot makes it most recently used.

3.2 Miss handling and ordering
------------------------------

A miss entry records the QPN, the slot, the number of waiters parked on it,
and whether the victim has been read out. The entry lives until it is filled,
its waiters have been replayed and three more cycles have passed. The extra
cycles cover a unit that raises its hold from the FILL itself (for example
``nr_sched`` for a loaded producer index).

The writer serves one job at a time in decision order: victim writebacks,
producer-index writes and QUERY reads. A writeback sends READ on the slice
bus, ORs the six answers, and writes 256 bytes with the write strobes of
bytes 128 to 191 low, so the alternate path in the host image is never
overwritten. Because all host writes leave in decision order, a
producer-index write can never be overtaken by an older writeback of the same
QP.

Every host write holds a tracking entry (``Cfg.ctx_misses`` + 4 entries) from
the decision until its write response. A fetch waits while any tracking entry
holds its QPN, so a read never passes a write of the same image. A FILL waits
until the READ of its victim has been sent and the victim's writeback has its
write response, so the victim's state is read out before the slot is loaded
and can be put back if the writeback fails (section 3.6). The image waits in
the assembly buffer meanwhile.

3.3 Parked requests
-------------------

RX descriptors and RQ doorbells that wait are stored in the park queue
(``Cfg.park_depth`` entries, payload in a RAM). The queue replays in order,
one per cycle, once the miss entry of its oldest descriptor is filled, and
replays go ahead of every new operation. A later descriptor of a QP that
still has parked descriptors parks behind them. RQ doorbells are never
dropped. Each one reserves a park entry when it is issued, and is issued only
while two entries are free beyond the reservations. Doorbell lookups that
wait use a separate queue of four entries, reserved the same way, and a
command waits in the command engine.

3.4 Pending doorbells
---------------------

The pending-doorbell map holds one bit per local QPN (65,536 bits) in a
256 x 256 single-port RAM. A row holds 256 QPNs of one set, and a 256-bit
summary in flops marks the rows that may hold a bit. A map write is a
read-modify-write of two cycles. A deferred doorbell sets the bit, and any
load of the QP clears it.

When no map write is pending, the loader steps through the sets one per cycle.
It tries a set that has a marked row, a way no unit holds, and two ways free
of requester-side holds. It reads the lowest marked row of the set, takes the
lowest QPN in it and issues a load through the pipeline. The load obeys the
same rules as a doorbell miss, and its fetch follows the producer-index write
through the tracking entries. The FILL carries the deferred ``sq_pi``. A load
that finds the QP resident wakes it instead, when the QP's way already holds
requester work or the set has room for more (section 3.5). The wake is an
unasked ``LOOKUP_HIT`` with ``wake`` set, and ``nr_sched`` treats it as a
doorbell that repeats the producer index in its slice. A load that finds a
miss entry of the QP does nothing and is retried on a later pass, and so is a
load found while a clear was queued, so a QP destroyed in the meantime is not
loaded.

3.5 Requester reservation
-------------------------

Requester work never takes the last way of a set that is free of requester
work. A way counts as taken by requester work while ``nr_sched``,
``nr_req``, ``nr_rtx`` or ``nr_tmr`` holds it, while a doorbell answer or
response descriptor for it is on its way to that unit, or while a doorbell or
map load has a miss entry on it. The remaining way serves inbound requests,
whose holds end without the peer engine, so two engines whose sets are pinned
by their own requester work still accept each other's requests.

A doorbell or map load that misses is deferred when the set has fewer than
two such ways. A doorbell that hits a resident QP is checked the same way
when the QP's own way is free of requester work, because answering it would
take that way. Such a doorbell is answered ``LOOKUP_DEFERRED`` and marks the
pending-doorbell map, and its ``sq_pi`` is kept in the tag row instead of
host memory, because the QP's ``nr_sched`` slice still holds the older index
and would overwrite the host copy at the next writeback. The row holds one
such stale way per set, which is enough because a stale way is itself free of
requester work, so no second way of the set can be deferred while it lasts.
The stale way is resolved in one of three ways:

* A later doorbell that finds room is answered ``LOOKUP_HIT`` with its own
  index and clears the record.
* The map load of the QP finds room and answers ``nr_sched`` with
  ``LOOKUP_HIT`` and the kept index, unasked.
* The way is chosen as a victim. Its writeback puts the kept index into
  bytes 192 and 193 of the image, the map bit stays set, and the QP is loaded
  later like any deferred doorbell.

``DESTROY`` and a ``MODIFY`` to Reset of a resident QP clear its map bit and
its record.

A load for inbound work (an RX descriptor that misses) or for a ``MODIFY`` or
``QUERY`` can bring a deferred producer index in from the host image. When
the map row of its QPN is marked, the FILL is sent with ``sq_deferred`` set.
``nr_sched`` then stores the index in its slice without queueing the QP, so
the way stays free of requester work, and the index goes back to host memory
with the slice if the way is evicted. The decision marks the QP's map bit
instead of clearing it, and the loader wakes the QP once the set has room.
The test is on the map row, so some QPs without a deferred doorbell are
loaded this way too, and their wake finds nothing to send.

3.6 Host errors
---------------

A miss entry whose load fails is marked failed. The load fails when any beat
of the image read returns an error, or when its victim's writeback gets an
error response. A failed entry counts as filled, so its parked descriptors,
doorbells and command replay at once and are dropped instead of dispatched.
A replayed packet is dropped and counted in counter 1 and a replayed doorbell
is answered ``LOOKUP_INVALID``. A replayed command is answered with
``host_error`` set when the image read failed. When only the victim's
writeback failed the command's own image is good, so the command is issued
again as a new lookup and takes another way if one is free. New lookups of
the QP park on the entry as long as it lives.

The entry retires through an abort, an operation of its own in the lookup
pipeline. The abort is issued once the entry has no waiters, its victim has
been read out and written back, and its image has returned. Only one abort is
in the pipeline at a time, and one that finds new waiters at the decision does
nothing and is issued again.

=====================  ======================================================
Failure                Abort
=====================  ======================================================
Image read error       The way is freed and ``UEV_CTX_RD_ERR`` is raised with
                       the QPN. A later lookup fetches the image again.
Writeback error        The victim's tag is written back into the way and the
                       way is marked stuck, and ``UEV_CTX_WR_ERR`` is raised
                       with the victim's QPN. The slices still hold the
                       victim's state, because the FILL never happened.
=====================  ======================================================

A stuck way is pinned until reset, so the QP stays resident and is never
written back again. While the failed writeback is outstanding its tracking
entry is kept as poisoned. A lookup of the victim's QPN meanwhile gets no new
way (packets are dropped, commands answer ``LOOKUP_BUSY`` and doorbells are
deferred), and a fetch of that QPN already queued reads the image but fails
without an event. The victim's tag is put back only when no other miss entry
holds its QPN, so the QP is never in two ways.

4 Storage and rates
===================

The state is held as follows. Accesses are per cycle, against one lookup per
cycle.

=================  ==========================  ==========  =========================
Storage            Size (shipped)              Kind        Accesses per cycle
=================  ==========================  ==========  =========================
Tag rows           256 x 108 bits              1r1w RAM    1 read (issue), 1 write
                                                           (decision)
Park payload       64 x 589 bits               1r1w RAM    1 write (park), 1 read
                                                           (replay)
Pending map        256 x 256 bits              1-port RAM  1 read or 1 write
Map summary        256 bits                    flops       read and written with map
Miss entries       16 entries                  flops       CAM on QPN and on set
Write tracking     20 QPNs                     flops       CAM on the fetch head
Doorbell wait      4 entries                   flops       1 push, 1 pop
RX lanes           2 x 4 descriptors           flops       1 push, 1 pop
Output queues      4 entries + 2 delay each    flops       CAM on set
Fill image         256 bytes                   flops       one image in assembly
Writeback image    256 bytes                   flops       one job at a time
=================  ==========================  ==========  =========================

An RX descriptor is taken every cycle in which no replay, command, doorbell or
map load issues, the decision stage moves and its output queue has a place.
Each output queue holds four entries. A place is held for the two cycles from
issue to the decision, and a unit that takes one descriptor per cycle keeps
one more in the queue, so four places sustain one lookup per cycle. A fetch
costs one host read of four beats. Up to ``Cfg.ctx_misses`` fetches are in
flight, and reads return in order, so one assembly buffer serves them all. A writeback occupies the
writer for the READ round trip of the slowest owner plus four beats.

For the 64-byte Write target (one packet every 3 cycles over 1,024 resident
QPs), each engine looks up at most one request or response packet and one
SQ doorbell per packet it handles. At the requester that is the doorbell and
the ACK of each packet, and at the responder the request, so at most two
lookups every 3 cycles on one engine, and three if an engine sends and
receives at that rate at once. The pipeline takes one lookup per cycle when
every lookup hits, which covers both. The 1,024 QPs fit in the 2,048 slots
with QPNs spread over the sets (with consecutive QPNs, four to a set), so
after the first pass there are no misses and no writebacks. A new RX
descriptor loses one cycle to each doorbell issued ahead of it, which the
three-cycle spacing absorbs. These rates are calculated from the pipeline
rules above and have not been measured (the top-level test
``perf_small_writes`` does not finish in its time limit).

5 Conflict stalls
=================

The following conditions hold an operation back.

* An operation that may leave on ``rx_req``, ``rx_rsp`` or the doorbell
  answer queue issues only while the queue has a place beyond those held by
  the operations in the read and decision stages. RX descriptors, replays of
  parked descriptors and RQ doorbells (also as commands) take a place on the
  queue of their opcode, and doorbells and map loads one on the answer
  queue. ``nr_pkt`` offers requests on ``rx_request`` and answers on
  ``rx_answer``, each from a queue of its own, and each port feeds a lane
  of four entries. A response that waits for ``rx_rsp`` therefore holds
  back only the responses behind it, and a request that waits for
  ``rx_req`` only the requests behind it. When both lanes can issue they
  take turns.
* A parked descriptor at the head of the park queue waits for a place on
  the output queue of its kind and holds back the parked descriptors
  behind it, of either kind.
* The decision stage stalls while the writer queue, the tracking entries, the
  map queue, the fetch queue or the drop queue has no room, and an abort
  while the event FIFO is full.
* A new RX descriptor waits one cycle whenever another operation issues.
* A new doorbell waits while its wait queue and the doorbells in the pipeline
  fill four places. An RQ doorbell waits while fewer than two park entries are
  free beyond the reservations.
* A replay waits until the miss entry of the oldest parked descriptor is
  filled, so a slow fill delays replays of later-filled QPs behind it.
* A fetch waits for the write response of any host write of its QPN.
* A FILL waits for its victim READ and the victim's write response. Slice
  requests wait until all six owners
  are ready, and READs go ahead of FILLs, which go ahead of command
  operations.
* Map writes take two cycles each and go ahead of the loader.
* Nothing issues during the 256 cycles of the RAM clear after reset.

5.1 Wait cycles through the pipeline
------------------------------------

Every operation passes the decision stage in order, so an operation that waits
there holds back all the operations behind it. A place on the output queue is
therefore reserved at issue, and the decision stage waits only on resources
of the unit itself and on host memory. The waits are listed below with what
ends them.

=================================  ==========================================
Wait                               Ended by
=================================  ==========================================
Place on ``rx_req`` (at issue)     ``nr_rsp`` taking a request
Place on ``rx_rsp`` (at issue)     ``nr_rtx`` taking a response
Place on the answer queue (issue)  ``nr_sched`` taking a doorbell answer
Writer job, tracking entry         Slice READ taken by all six owners, then
                                   the host write response
Fetch queue                        Host read
Drop queue                         ``nr_pkt`` taking the RX buffer span
Event FIFO (aborts only)           ``nr_cmd`` taking the unit event
Slice bus (command engine, fills)  Every owner's slice request FIFO
=================================  ==========================================

A stalled ``nr_rtx`` stops new responses and never new requests, because
the two kinds arrive on separate ports. Parked requests replay unless a
parked response is ahead of them.
Commands, doorbells and map loads still issue, so ``nr_cmd`` gets its
answer unless the command itself needs a slice bus cycle or a writer READ
while an owner has stopped taking slice requests. A command that is an RQ
doorbell also needs a place on ``rx_req``. Such a command waits as long as
the owner does.

A cycle of waits through the unit needs a consumer in the table that waits,
directly or through other units, on a command or doorbell answer of
``nr_ctx``. ``nr_rtx`` stops its pipeline while its event queue toward
``nr_cmd`` has fewer than 3 free places, and ``nr_rsp`` stops taking
``rx_req`` while its placement queue, which drains through its own events,
is full. ``nr_cmd`` takes one unit event per cycle whatever its executor is
doing (nr_cmd unit document, section 3.3), so the executor can wait on a
context command without holding back either unit. The slice request FIFOs
were checked only as far as their ready signals, which are the FIFOs' own
push ready. What drains each owner's FIFO into its pipeline, and the paths
through ``nr_sched`` and ``nr_req``, were not examined.

5.2 Measured RX flow
--------------------

The flow probe of ``unkind_host_timing`` seed 3 with ``+recovery_messages=24
+mem_write_latency=1500 +soak_flow_cycle=90000`` (not a suite line) gives the
figures below over cycles 90,218 to 102,162, on the tree where the two RX
lanes were added. Blocked figures are percentages of the window's cycles.
The totals are for the whole run.

=====================================  ==========  ==========
Figure                                 Engine A    Engine B
=====================================  ==========  ==========
RX input (``rx``) blocked              97.71       99.24
``rx_req`` blocked                     80.88       99.35
``rx_rsp`` blocked                     20.76       1.41
Requests taken by ``nr_rsp``           214         78
Responses taken by ``nr_rtx``          63          13
COUNTERS[14] at the end                2,076       1,653
=====================================  ==========  ==========

The run passes, with its last CQE at cycle 243,567 and 109 restarts counted
by the testbench. In this run the unit that stops taking descriptors is
``nr_rsp``, not ``nr_rtx``. ``nr_rsp`` of engine B waits for ``nr_rdat`` to
take its response operations (``rsp_op`` blocked in 96.65 % of the window),
so the request lane stays full and the next request from ``nr_pkt`` holds
the RX port with the responses behind it. Four places per lane cover short
holds only. A hold that outlasts four more descriptors of the held kind
still stops the other kind at the port, because ``nr_pkt`` offers both kinds
on one queue.

6 Verification
==============

The unit testbench (``dv/unit/nr_ctx``) runs the reduced and the shipped
build side by side from one seed. Each instance has a host memory stub with
random read latency and write responses in any order, six slice-owner stubs
that store the filled images, answer each READ with their own fields after a
random delay and change their own fields as work arrives, and stub units that
take descriptors and doorbell answers with random backpressure and hold their
slots for random times (some of them long enough to pin whole sets). The
``nr_sched`` stub also holds a slot that is woken, or whose FILL brings a
deferred doorbell without ``sq_deferred``, as the unit does. The model
keeps the current image of every QP, written from the stimulus alone.

Two directed phases run first, and a reset in mid-traffic is applied halfway
through the random phase. In one set, seven doorbells are answered and
held by ``nr_sched``, the eighth is deferred, an inbound request for a ninth
QP of the set is still delivered, and the deferred QP is loaded with its
producer index once the holds end. In another set, eight requests are held by
``nr_rsp``, a request for a ninth QP is dropped, a doorbell is deferred and a
QUERY answers BUSY. In two more sets, eight QPs are loaded by requests and
seven of them are given doorbells held by ``nr_sched``. Two doorbells of the
eighth are deferred. In the first set the holds end and the second index
must reach the slice through the map load, and in the second a request for
a ninth QP is delivered first, so the index must survive the eighth QP's
eviction. In two more sets, seven doorbells are held by ``nr_sched`` and the
eighth is deferred for a missing QP, and then an inbound request for that
QP must be delivered with a FILL that has ``sq_deferred`` set, and its way
must come free when the request's hold ends. In the first set the holds end
and the QP must be woken. In the second a request for a tenth QP evicts it
first, and the loader must load it again. Either way ``nr_sched`` must get
the deferred index. In a last set, ``nr_rtx`` stops taking responses, six
responses of one QP are sent and then a request of another QP, which must
be delivered within 400 cycles while ``nr_rtx`` still waits. The same is
done with ``nr_rsp`` stopped, six requests and one response. Then 30,000
cycles of random traffic follow (RX requests
and responses, invalid QPNs and opcodes, SQ and RQ doorbells, CREATE, MODIFY,
QUERY and DESTROY), and the bench waits until everything has drained. Half
of the RX packets follow the previous packet's QP, so that several packets of
one QP wait on the same fill. The stimulus offers one RX descriptor at a
time, on ``rx_answer`` or ``rx_request`` by its opcode, so the two ports are
never offered a descriptor in the same cycle. Seeds 1 to 3 pass with the two
ports.

At the reset, the model drops everything in flight and takes the host images
as the state of every QP. While the reset is held, no port may offer or take a
transfer. A doorbell presented during the reset must be taken in the first
cycle after it and answered.

The following are checked.

========================================  ====================================================
Property                                  Check
========================================  ====================================================
Pinned slot never a victim                No FILL, writeback READ or FREE of a slot that any
                                          stub holds or that has work queued toward a unit
No lost or reordered descriptor           Every descriptor is delivered or freed exactly once,
                                          in arrival order per QP and channel, to a slot that
                                          holds its QP. Invalid ones are always dropped.
State kept across evictions               Every FILL matches the model image on every owned
                                          field and the alternate path. At the end every QP in
                                          the host or in a slice matches the model.
Fetch after writeback                     No context read while a write to the same image is
                                          open in host memory
Alternate path                            No host write has a strobe on image bytes 128 to 191
Requester reservation                     Directed phases above, and assertions on every
                                          requester allocation and doorbell hit
Doorbells                                 One answer per lookup, in order per QPN. Every
                                          producer-index write was rung, and there are no
                                          more of them than deferred answers, because a
                                          resident QP's deferral writes none.
Counters                                  Invalid drops, total drops, fetches, writebacks,
                                          deferred doorbells and BUSY answers match the bench
                                          (counted from the last reset)
Dropped answers                           ``answers_dropped`` equals the answers among the
                                          freed descriptors at the end (counted from the last
                                          reset)
Reset                                     No transfer while in reset, doorbell taken in the
                                          first cycle after it
Host errors                               A QUERY whose image read fails (error on the second
                                          beat) is answered with ``host_error``, raises one
                                          ``UEV_CTX_RD_ERR``, leaves the QP out of the cache
                                          and a second QUERY loads it. Eight QUERYs evict a
                                          QP whose writeback fails: all eight succeed, one
                                          ``UEV_CTX_WR_ERR`` names the QP and its old slot,
                                          and a DESTROY of it answers BUSY. No other
                                          ``uevent`` or ``host_error`` answer appears
========================================  ====================================================

Seeds 1 to 3 pass with the simulator options of the project's test target,
each run taking about two minutes on a loaded host. With a copy of the RTL
that never sets ``sq_deferred``, seed 1 fails in both inbound-deferred phases
and in both builds, and with a copy that ignores the image read error, the
image error check fails on seed 1. As a check of the bench, four one-line faults
were built with the RTL assertions compiled out, and each was caught by the
bench on seeds 1 and 2: no requester reservation (directed phase), strobes
high on the alternate path (host memory stub), fetch not held behind writes
(host memory stub), and new descriptors passing parked ones (ordering check).

7 Not built and open points
===========================

* A parked response that waits for ``rx_rsp`` holds back the parked
  requests behind it, and the reverse.
* Timing at 400 MHz has been checked before placement only, where no path
  fails (physical design flow document, section 8). The decision stage holds
  the row forward, the victim choice, the outcome decode and the queue
  updates in one cycle and is the likely critical path after placement.
* The unit testbench runs each host error case once per seed, with no
  traffic around it. Packets and doorbells parked on a failed load are run
  only by the top-level tests ``ctx_fetch_error`` and ``ctx_writeback_error``.
* When both the image read and the victim's writeback of one entry fail, only
  the device fatal event is raised.
* An RQ doorbell parked on a failed load is dropped like a packet, and a
  doorbell answered ``LOOKUP_INVALID`` for that reason is lost.
* A failed producer-index write is not reported.
* The QUERY READ of a QP and the writeback READ of the same QP cannot be
  told apart on the slice bus, so the testbench does not check pins on such a
  READ.
* A DESTROY of a QP already chosen as a victim answers HIT while its
  writeback is still on its way to host memory.
* The loader finds candidate sets by polling, one set per idle cycle, so a
  deferred doorbell can wait up to one pass over the sets after a way frees.
* An inbound request dropped because every way of its set is pinned gets no
  claim on the next way to come free, so the request of another QP can take
  it first. The peer's retries are the only recovery.
* A ``MODIFY`` of a QP whose FILL kept its index back makes ``nr_sched``
  look at the QP again, and ``nr_sched`` queues it if the index is ahead,
  without the requester reservation.
* The loader always takes the lowest marked QPN of a row, so while that QP
  has a miss entry or cannot be woken the other marked QPs of the row wait.
