================================
nr_rdat: Responses, Read, Atomic
================================

1. Design
=========

``nr_rdat`` sends every response obligation that ``nr_rsp`` passes on
``rsp_op``, keeping the responses of each QP in PSN order, and executes
incoming RDMA Reads and Atomics. A Read of any length, up to 2^31 bytes, is
translated, read from host memory and sent one response packet at a time,
so it never needs buffer room for more than its next packet. The unit is
built from the blocks below.

==================  ==========================================================
Block               Function
==================  ==========================================================
``nr_rdat``         Takes the obligations, runs the ACK lane, keeps the
                    per-slot flags and raises QP errors toward ``nr_rsp``
``nr_rdat_exec``    Execution stage: limit and ordering checks, duplicate
                    handling, allocation of pool entries
``nr_rdat_respq``   Response queue of obligations waiting for execution
``nr_rdat_limit``   Tail RAM of the Read/Atomic limit and the count ahead
``nr_rdat_intake``  Reads and Atomics waiting for the fetch stage in arrival
                    order, and the index that finds one for a duplicate
``nr_rdat_read``    Joins the fetch stage, the payload buffer and the lane
``nr_rdat_fetch``   Per-packet translation, buffer reservation, host reads
                    and atomics
``nr_rdat_pack``    Packs read data into the response payload buffer
``nr_rdat_lane``    Turns the oldest pool entry not yet sent into packets and
                    payload beats, and hands ring entries to ``nr_rdat_ring``
``nr_rdat_pool``    Read/Atomic entry pool of ``Cfg.rdat_entries`` entries
                    (256 in the shipped build)
``nr_rdat_ring``    Writes the QP's Read/Atomic ring and reads it back for
                    duplicate Atomics
``nr_rdat_replay``  Table of duplicate Atomics waiting for their ring read,
                    and their values kept by pool entry
==================  ==========================================================

2. Ordering
===========

An ACK or NAK of a QP that has nothing queued goes straight to the ACK lane.
Every other obligation enters the 8-entry response queue, and everything
behind a queued obligation of the same QP follows it there. Queued ACKs and
NAKs leave on the response lane as packets without payload, so they stay
behind the QP's read responses.

The ACK lane has a pending register in front of its output register. A new
ACK of the QP in the pending register replaces it with its later PSN and MSN,
so consecutive ACKs of a QP coalesce while the lane is stalled. The output
register is never changed while it is valid. NAKs are never merged.

A queued response of a QP is offered only while no ACK of the same QP waits
on the ACK lane. A QP stays queued until the last response of its last pool
entry, payload beats included, has been handed to ``nr_pkt`` and nothing of
the QP is in the response queue or in execution. Note that the ACK lane can
still pass a read response that ``nr_pkt`` holds but has not yet started.

3. Execution
============

3.1 Steps
---------

The execution stage takes one obligation at a time from the response queue
and turns it into one pool entry. For a Read or an Atomic it does the
following.

#. A QP stopped by an earlier NAK gets nothing more. Its obligations take a
   pool entry that sends no packet, and an ACK or NAK that would go straight
   to the ACK lane is dropped.
#. A new Read or Atomic is checked against ``max_dest_rd_atomic`` (section
   3.3).
#. It takes a pool entry and is queued for the fetch stage (section 3.4).

The stage does not wait for the QP's payload writes. ``nr_rsp`` passes a Read
or Atomic only after every earlier payload write of its QP has its write
response (the ``nr_rsp`` datasheet, section 4.2), so the obligation may reach
host memory as soon as it is taken. An assertion in ``nr_rsp_place`` checks
this order where the obligation is passed. A wait here for all placed writes
of the slot would deadlock, because the Writes and Sends of the slot that
follow the Read retire in order behind its next ACK, and that ACK needs room
in the response queue that the waiting Read holds full.

3.2 Entry pool
--------------

Every obligation that leaves execution takes a pool entry, in order. The
entries sit in a one-read one-write RAM, and the response lane works on the
oldest entry not yet sent, which is read one cycle ahead. An entry is freed,
in allocation order, once its last response has been handed to the lane's
descriptor register and, for a new Read or Atomic that wrote its ring entry,
once that write has its response. A full pool holds the execution stage.

With the response lane stopped, the unit therefore takes exactly
``Cfg.rdat_entries`` + 10 obligations of one QP that has a one-packet Read
at its head: the descriptor register of the lane, the pool, the obligation
in execution and the response queue.

3.3 Read/Atomic limit
---------------------

``nr_rsp`` numbers the new Reads and Atomics of each QP modulo 32 and passes
the number as ``ring_index``, with ``max_dest_rd_atomic``. The tail RAM of
this unit holds, per slot, the number of the oldest new Read or Atomic whose
last response has not left. The execution stage reads it when it takes an
obligation, and the count ahead is the obligation's number less the tail.
A count at or above ``max_dest_rd_atomic`` is answered with a NAK invalid
request at the request PSN. The QP is then stopped and a ``UEV_QP_ERROR``
event is sent on ``qp_error``, which ``nr_rsp`` raises on its ``uevent``
port, so the command unit moves the QP to Error.

Ring writes still open are not counted, because a requester within its limit
may already have seen the last response and sent the next request. FILL
loads the tail from ``dyn.ring_head`` and a MODIFY to Reset clears it, both
as ``nr_rsp`` does for its own count. An entry that retires while its QP is
failed or cancelled does not write the tail. A stopped QP is released by
FILL, FREE or the move from Reset to Init.

3.4 Fetch
---------

A Read or Atomic that takes a pool entry is written into the intake RAM at
its pool index and its index is queued in arrival order, so execution never
waits on the fetch stage. The order queue is a ring as deep as the pool. Its
read position only moves on as entries are taken, and it can be set back
to an entry taken earlier for a restart (section 3.7). A position is not
written again while its pool entry is held, so it never fills and a
position stays readable for as long as a restart can return to it. The
intake RAM keeps the translation fields, the end PSN, the ring number and
the order position of each entry, and a key RAM beside it keeps the fields
that identify a Read (section 3.7).

The fetch stage takes the Reads and Atomics in pool order. It cuts a Read
at its path MTU and asks ``nr_mpt`` (``XLAT_RDAT``) for one translation per
response packet, with ``ACC_REMOTE_READ``, the packet's VA and its length.
An Atomic takes one translation of 8 bytes with ``ACC_REMOTE_ATOMIC``. A
packet is never longer than 4,096 bytes, so its translation returns at most
two pieces, and no host read spans two response packets.

Each translation carries a tag of an 8-entry window, and the pieces are
kept per tag, because ``nr_mpt`` lets the pieces of other slots pass a
request that missed. ``read_xlat_rsp_ready`` is always high. Tags are
issued in request order once complete. A read packet first reserves all the
buffer rows it needs, ``ceil(len / 128)``, and then issues one
``DMA_RD_RDAT`` read per piece. An Atomic issues one request on the atomic
channel, compare-and-swap for opcode 0x13 and fetch-and-add for 0x14. Each
issued tag leaves a record for the lane: the packet's length and rows, or a
failed translation, with the fetch epoch of section 3.7. An entry that is
cut or whose QP failed is closed by a record without a packet, and a
zero-length Read gets one record of length 0.

Reservations are taken in packet order and freed in the same order by the
lane, one row as each row is read out, or all of a packet's rows when it is
discarded after its data has arrived. Every reserved packet is complete once
its host reads return, so the oldest reservation always leaves and no set
of partial packets can hold the buffer (review case DR-24).

3.5 Packing and segmentation
----------------------------

Read data arrives realigned per piece. The packer joins the pieces of one
response packet into a byte stream that starts on a buffer row, in four
stages: take a beat, shift it by the bytes already held (a 1024-bit shift
split into a word stage and a byte stage), merge and emit. After the last
beat of a packet it leaves one idle cycle so that a spill beat can be
emitted. Two beats make a row, and a packet's last row may hold one. A
packet is reported done, with any host error seen on its beats, when its
last row is in the RAM.

The lane offers a read response only when the packet is done. Packets carry
PSN ``psn + k``, opcode first, middle, last or only, the ACK syndrome and
the Read's MSN. A zero-length Read gets one read response only without
payload. The payload beats follow the descriptor once ``nr_pkt`` has taken
it. Rows are read into a four-beat queue while it has room for both beats of
a row, so once the first beat is offered every later beat of the packet is
offered in the next cycle, as ``nr_pkt`` needs to send a frame without gaps.
The lane states this on ``tx_rsp_data_whole``, which is high while a read
response is being delivered (rows left to read, a row read in flight or beats
in the queue). The promise holds for every read response, because one is
offered only when all its rows are written and the lane's row reads take the
buffer port ahead of the packer. The assertion ``beats_without_gap`` checks
that once the first beat of a packet is taken, its next beat is offered in
every cycle until the last.

An Atomic response (``OP_ATOMIC_ACK``) carries the original value in
``swap_add``. Operands and result pass through unchanged, because the
parsed wire fields and the host byte order both hold the integer value.

3.6 Errors inside a Read or Atomic
----------------------------------

A failed translation of packet ``k`` of a Read is answered with a NAK remote
access error at PSN ``psn + k``, after the ``k`` read responses before it. A
host error response on any beat of packet ``k`` is answered with a NAK
remote operational error at ``psn + k`` instead of the packet. An error on
the atomic channel, or a failed translation of an Atomic, is answered the
same way at the Atomic's PSN. In each case the QP is stopped, a
``UEV_QP_ERROR`` event is sent on ``qp_error``, and nothing more is sent for
the QP: packets of the failed entry whose host reads were already issued,
and every later entry of the QP already in the pool, are discarded once
their data has arrived. A Read or Atomic that ends in a NAK writes no ring
entry. A QP stopped for its Read/Atomic limit (section 3.3) still sends the
entries allocated before the limit NAK.

3.7 Duplicate Reads
-------------------

A duplicate Read is first looked up by its QP and end PSN, which it shares
with the Read it falls inside. Every Read queued for the fetch stage is
filed in a restart index of ``Cfg.rdat_entries`` words, addressed by the
slot and end PSN folded together, and the key RAM confirms the candidate.
When the candidate is still queued, belongs to the same QP, ends at the same
PSN and contains the duplicate's PSN, it is restarted in place: its intake
and pool entries are rewritten with the duplicate's PSN, response count, MSN
and RETH, and it keeps its ring number and its order position. The order
position kept in the pool entry is the one that a later cut at the head of
the pool returns the fetch stage to. The duplicate then takes a pool
entry that sends nothing. The restarted Read writes its ring entry from the
duplicate's PSN to its own last PSN. A later Read that folds to the same
index replaces the earlier one there, so a duplicate of the earlier Read is
then handled as below.

A duplicate Read whose PSN lies inside a Read that the fetch stage has
already taken, of the same QP and ending at the same PSN, is handled by what
the lane has handed on of that Read. The Read at the head of the pool is
compared with the duplicate directly. Any other such Read is the candidate
of the restart index, and it counts only while its pool index lies past the
lane's entry and before the next allocation and the pool entry there was
allocated for the fetch stage. The pool keeps one flag per entry for this.
The key words of an entry reused by an ACK, NAK, replay or dropped
obligation are those of the Read it held before, and such an entry can lie
inside the range while it waits for the lane. Without the flag, a duplicate
inside a Read that has already left would be taken for a duplicate of the
reused entry.

When no response of the Read at or after the duplicate's PSN has been handed
to the lane, the duplicate takes a pool entry that sends nothing and the
Read is left uncut. The Read's responses from the duplicate's PSN on then
leave once, in their place in pool order, with the data already read. Its
responses before that PSN that have not left yet still leave, and the
requester discards them because they lie before its expected PSN (the
``nr_rtx`` datasheet, section 2.2). The response at the duplicate's PSN can
be a middle or last response, which the Interface Specification, section
9.4, allows. This holds whether or not the fetch stage could return to the
Read, and also while another Read is cut. The lane keeps the offset, from
the head entry's PSN, of the next record it takes, and the head Read has
handed on a response at or after the duplicate's PSN when that offset lies
past the duplicate's. A Read behind the head has handed on nothing, so the
candidate of the restart index is always left uncut. The exception is a
head Read already cut at or before the duplicate's PSN, which stops short
of it, so the duplicate then runs in its own entry as the last case below
describes. Because nothing is read again, the head Read is left uncut by
the same rule when the fetch stage has not taken it yet and the restart
index has lost its word.

When the head Read has handed on a response at or after the duplicate's
PSN, the Read is cut at the duplicate's PSN, its
intake entry is rewritten from the duplicate's PSN and RETH, and the fetch
stage returns to its order position and takes it and every later entry
again. The fetch stage changes its epoch at the return, and every record
carries the epoch of its tag. The lane sends the cut Read's records of the
earlier epoch up to the cut and discards the rest of them, together with the
records of later entries fetched before the return, once their data has
arrived, which frees their buffer rows. The first record of the new epoch
opens a new response at the duplicate's PSN (first or only), and the Read
then runs to its end, ahead of every later entry. The duplicate takes a pool
entry that sends nothing, and the Read writes its ring entry once with its
whole PSN range.

The fetch stage waits for a translation request already on offer before it
returns, and takes no entry while a return is pending. The return is made
only when the cut Read lies no further back than the pool reaches and no
Atomic is among the entries that the fetch stage has taken from the cut
Read's order position on, because an Atomic must never be executed twice.
Otherwise the Read is only cut. The fetch stage closes it at the cut, and
the duplicate runs at once from its own PSN and RETH in a pool entry of its
own, behind every entry allocated before it. It takes no ring number, so it
does not count against the limit.

Two assertions guard the return. ``rewrite_position`` in ``nr_rdat_intake``
checks that every rewrite of an intake entry, in place or for a return,
carries the order position at which that entry was queued. ``atomic_once``
in ``nr_rdat_exec`` checks that the fetch stage never takes again an Atomic
whose translation has been requested. Two more guard a Read left uncut.
``keep_unsent`` in ``nr_rdat_exec`` checks, against the read responses that
the lane has sent from each pool entry, that such a Read has sent none at or
after the duplicate's PSN, and ``keep_alone`` checks that the duplicate
neither cuts nor restarts a Read as well.

One Read is cut at a time, and the cut is cleared when the lane finishes
that Read. A later duplicate inside the same Read keeps the earlier cut when
that cut lies before its own PSN, and runs in its own entry. A duplicate
inside another Read while a cut is set leaves that Read uncut, because the
cut Read is the head of the pool, and a Read under a cut is not restarted in
place.

Any other duplicate Read runs at once from its own PSN and RETH in a pool
entry of its own, behind every entry of the QP allocated before it. The lane
sends in pool order, so its responses leave after every earlier response of
the QP, and a Read reads no ring. A wait for the QP's entries to be freed
would give the same order on the wire, but the execution stage serves every
QP, so the wait would hold the obligations of every QP behind it (section
3.11).

3.8 Read/Atomic ring
--------------------

The ring holds 16 entries of ``nr_ring_entry_t`` at
``ctx_base + qpn * 512 + 256``. A new Read or Atomic writes entry
``ring_index`` modulo 16. When its last response is handed to the response
lane, its entry (first and last PSN, valid, the atomic flag and, for an
Atomic, the original value) is written as one 16-byte write. Up to four ring
writes are open at a time. A Read or Atomic that ends in a NAK writes no
entry.

A duplicate Atomic takes a pool entry (a replay) as soon as it reaches the
execution stage, and its ring read is left to the replay table of section
3.9. The ring read reads the whole ring (256 bytes) and compares the first
PSN of every valid atomic entry among the ``ring_count`` entries written
before ``ring_index``. Only that window counts, so an entry left by an
earlier QP with the same QPN, or written before a reset of this one, never
matches. A match is answered with ``OP_ATOMIC_ACK`` and the saved original
value, and nothing is executed again. No match is answered with a NAK
invalid request. Either answer leaves from the replay's pool entry, so it
follows every earlier response of the QP.

3.9 Replay table
----------------

The ring read of a duplicate Atomic must follow the write responses of the
ring writes of every new Read and Atomic of its QP allocated before it
(ordering rule 8). Entries are freed in pool order, and a new Read or
Atomic is freed only once its ring write has its response, so it is enough
to wait until the QP's last new Read or Atomic allocated before the
duplicate (the barrier entry) has been freed. A per-slot RAM, written with
the pool index of every new Read or Atomic, is read when the duplicate
enters execution. The replay then takes a table entry with its pool index,
the barrier index, its QPN, PSN, ``ring_index`` and ``ring_count``.

The entry waits for the barrier only while the slot's ring flag shows a new
Read or Atomic in the pool. That flag clears two cycles after the free, so
a free of the barrier in the cycle of the push or the cycle before counts as
already done. A waiting entry watches the pool's frees and stops waiting
when the barrier index is freed. The barrier index cannot be reused before
that free, because the pool allocates in order and the replay's own entry
lies behind it.

Entries that no longer wait take the ring read port in round-robin order,
one ring read at a time. The original value is written into a value RAM at
the replay's pool index, two flags of that pool entry record that the
result has arrived and whether the ring held a match, and the table entry
is released. The arrival flag is cleared when the pool entry is allocated.
The response lane reads the value RAM at its head entry while that entry is
a replay, and takes the value one cycle after a read that found the arrival
flag set. A replay is answered, or refused, only from its own result. A replay of a QP cancelled in the meantime sends nothing,
but the lane still waits for its value, because the entry must not be
reused before the value has been written.

The execution stage waits for a replay only while the table is full. The
response lane waits at a replay whose value has not arrived. When the lane
reaches it, every entry allocated before it has been handed on, so the wait
is at most the barrier's ring write, behind the ring writes queued ahead of
it, and one ring read, plus the ring reads of other replays ahead of it.

The table has ``ReplayDepth`` entries (32). In ``rx_room_read_resend``
seed 2 (plusargs of section 3.11) a temporary probe of a copy with 64
entries saw at most 17 replays in the table, and a copy with 8 entries held
the execution stage for room in 4,357 of the 18,000 cycles from cycle
125,000. The following assertions in ``nr_rdat_replay`` hold its rules.

========================  ====================================================
Assertion                 Rule
========================  ====================================================
``push_with_room``        A replay is pushed only into a free table entry
``push_not_ring``         A replay takes its own pool entry, and it is not a
                          new Read or Atomic
``alloc_not_pending``     No pool entry is allocated while a table entry
                          names it
``value_once``            A value is written once per allocation, by the
                          entry in its ring read
``lookup_after_barrier``  One cycle after a ring read starts, the slot's ring
                          flag is clear unless the slot has taken a new Read
                          or Atomic since the replay was pushed
``lookup_stable``         The search fields stay still during a ring read
========================  ====================================================

3.10 Cancelled QPs
------------------

A MODIFY to SQ Error, Error or Reset cancels the QP's Reads and Atomics.
The QP is stopped and failed as after a failed Read (section 3.6), but no
event is raised. From the cycle of the slice operation on, the fetch stage
closes the QP's entries without a translation and the lane discards their
packets. Host reads and atomics already issued complete, their data is
dropped and their buffer rows are freed, and no ring entry is written.
Obligations of the QP in the response queue and in execution are marked and
dropped. The descriptor already offered on each lane and the beats of a
response already started still leave.

A QP that has already answered a request with a fatal NAK keeps its work on
a move to SQ Error or Error, because the requester completes the requests
ahead of that NAK only with their responses. The NAK is either the limit
NAK of section 3.3 or a NAK invalid request, remote access error or remote
operational error accepted from ``nr_rsp``, and such a QP is moved to Error
by the command unit on the event that follows the NAK. A move to Reset
cancels the work in every case.

FILL, FREE and the move from Reset to Init start the slot afresh. Entries of
the slot that are still in the pool then stay cancelled, under a per-slot
flag that clears once the pool holds none of them. An obligation of the
slot that arrives meanwhile waits in execution, so the old entries never
run inside the new connection. The cancelled entries leave the pool in
pool order, so the slot is held, and DESTROY_QP waits, until the entries of
other QPs allocated before them have been sent.

3.11 Waits and the receive path
-------------------------------

The execution stage serves every QP, and ``nr_rsp`` passes the obligations
of all QPs on one port in order. An obligation that waits in the stage
therefore fills the response queue, and ``nr_rsp`` then takes no packet of
any QP, Writes and Sends included, until ``nr_pkt`` drops arriving packets
for RX buffer room. For this reason no duplicate waits in the stage for the
entries of its QP. A duplicate Read runs at once (section 3.7), and a
duplicate Atomic takes its pool entry at once and waits for its ring read
in the replay table (section 3.9). The stage waits only for a full pool,
intake or replay table, for room for a QP error event, and for the
cancelled entries of a restarted slot.

A wait of every duplicate for all entries of its QP would hold the stage in
most cycles under resends. With such waits, ``rx_room_lost_answers`` seed 8
(suite plusargs) kept the stage of engine b waiting in 9,711 of 12,000
cycles (cycles 112,000 to 124,000) and ended QP 0x000204 of engine a in
RETRY_EXC_ERR at cycle 186,123.

With the host read port busy, the QP's Reads ahead of a duplicate Atomic
take long to leave, so its replay waits long for its barrier, and the
replay table must be deep enough for that (section 3.9). In
``rx_room_read_resend`` seed 2 (``make test TEST=rx_room_read_resend
SEED=2`` with ``+drop_probe +room_pace_code=0 +room_sends=60
+room_send_bytes=16384 +room_write_latency=1100 +soak_flow_cycle=138000``,
the form of the test whose peer Sends are not paced) the flow probe of
engine b gives the figures below over cycles 138,078 to 150,034. Blocked,
idle and busy figures are percentages of the window's cycles.

==========================================  ====================
Figure                                      Engine B
==========================================  ====================
``rsp_op`` blocked                          0.13
``rx_req`` blocked                          0.71
``rx_request`` blocked                      0.00
``tx_rsp_desc`` idle                        84.90
``dma_rd_req`` of this unit blocked         83.74
``m_axi_r`` busy                            97.07
Host read beats (gather, restart, Reads)    3,518, 3,488, 3,605
==========================================  ====================

The receive path of engine b is no longer held. The host read data channel
is shared about equally by the gather of the engine's own Sends, their
resends and the Read responses, so a Read response advances at about a
third of 64 bytes a cycle and the lane is mostly idle.

The port watch of the test measures, for each copy of a Read request of
engine a (a request whose PSN lies inside one taken earlier for the same
QP), the cycles from its arrival at engine b's receive port to engine b's
first response at or after its PSN. The table below gives its figures in
the same run without ``+soak_flow_cycle``, for the design that cut a taken
Read for such a copy and for the present one (section 3.7). The runs end at
different cycles, and copies not answered by then are not counted.

==========================================  ==============  ==============
Figure                                      Cut             Left uncut
==========================================  ==============  ==============
Run ends (cycle)                            151,580         165,480
Read requests taken by engine b             165             236
Copies among them                           122             181
Copies answered                             84              139
Cycles to the first response, median        2,810           3,010
Cycles to the first response, maximum       8,351           14,293
==========================================  ==============  ==============

The test still ends a QP of engine a in RETRY_EXC_ERR (QP 0x000209, at
about cycle 165,480). Engine a drops for space both responses of a 2-packet Read of that QP,
which engine b sends at cycles 153,082 and 153,175. Every copy of the Read
request then finds the Read already sent, so it runs as a new Read in a
pool entry of its own behind every entry allocated before it (section 3.7).
From the first copy at cycle 153,824 to the failure, engine b sends 85 read
responses of earlier entries and 197 packets of its own Sends, but no
response for the copy, because responses leave in pool order over all QPs
at the rate of the shared host read data channel (section 7).

4. Storage and rates
====================

The following table lists the storage and its accesses per cycle.

==================  =====================  ===========  ==============================
Storage             Size                   Type         Accesses per cycle
==================  =====================  ===========  ==============================
Payload buffer      rspbuf_bytes / 128     1-port RAM,  One row read or one row
                    rows (320)             1024 bits    written
Entry pool          rdat_entries entries   1r1w RAM     One allocation, one head read
Tail                num_slots x 5 bits     1r1w RAM     One read per new Read or
                                                        Atomic, one write per retire
Fetched flags       rdat_entries bits      Flops        One write per allocation, one
                                                        read per duplicate Read
Last entry (two     num_slots x            1r1w RAM     Each written per allocation,
copies)             log2(rdat_entries)                  read per retire or per free
Last new Read or    num_slots x            1r1w RAM     Each written per new Read or
Atomic (two         log2(rdat_entries)                  Atomic, read per free or
copies)                                                 per duplicate Atomic
Replay table        32 replays             Flops        One push, one ring read
                                                        start, one value written
Replay values       rdat_entries x 64      1r1w RAM     One write per ring read,
                    bits                                one read per cycle at a
                                                        replay at the head
Arrival and found   2 x rdat_entries bits  Flops        Written per allocation and
flags                                                   per ring read
Response queue      8 obligations and      Flops        One push, one pop
                    cancel flags
Intake              rdat_entries x         1r1w RAM     One write per allocation or
                    fetch fields                        restart, one read per entry
Intake order        rdat_entries indices   Flops        One push, one read, a
                                                        return
Restart index       rdat_entries indices   1r1w RAM     One write per Read, one read
                                                        per duplicate Read
Keys                rdat_entries x 76      1r1w RAM     One write per allocation or
                    bits                                restart, one read per
                                                        duplicate Read
Translation window  8 packets, 2 pieces    Flops        One allocation, one piece
                    each                                written, one issue
Packet records      176 records            Flops        One push, one pop
Host reads open     176 pieces             Flops        One push, one pop
Rows to write       8 rows                 Flops        One push, one pop
Packets written     16 packets             Flops        One push, one pop
Ring write queue    4 entries              Flops        One push, one pop
Per-slot flags      8 x num_slots bits     Flops        Queued, ACK held, pool held,
                                                        ring held, stopped, failed,
                                                        cancelled, fatal NAK
==================  =====================  ===========  ==============================

The payload buffer holds 40 KB (``rspbuf_bytes``), two beats a row because
the ASAP7 macros have one port. A row read by the lane takes the port first.
While a frame streams, the lane reads a row at most every other cycle, so
the packer writes its rows, at most one every other cycle at the host read
rate, in the cycles between. A write waits at most two cycles, at the start
of a packet when the lane reads two rows back to back. The packer stops
taking read data while three rows wait to be written. The 40 KB cover the
time a row is held (the host read latency, the data arrival and the frame on
the wire) at PMTU 4096 for responses at the port rate.

The packet records and the queue of open host reads hold half the buffer
rows plus 16, which is 176 in the shipped build and never fewer than 64. At
PMTU 256 a packet takes two rows, so the buffer (160 packets, 40 KB) and
not these queues bounds the data in flight. A PMTU 256 frame carries 256
payload bytes in about 346 bytes on the wire, so the port rate is about 46
payload bytes a cycle, and a row is held for about 510 cycles. The 40 KB
allow about 80 bytes a cycle, so Reads at PMTU 256 run at the port rate.
With 64 records the bound was 16 KB, or about 32 bytes a cycle (70 % of
the port rate). These figures are computed from the latencies above and
were not measured.

The fetch stage issues at most one translation every two cycles, because
the 64-bit VA add is split over two cycles, and one host read a cycle. An
entry's release of the queued and pool-held flags reads the copy of the
slot's last entry one cycle after the event. An allocation of the same slot
in the read cycle blocks that release, and the later entry releases the flag
instead. A tail load from the slice port delays a retire by one cycle,
because both write the tail RAM. The fetch stage takes no new entry in the
cycle in which a duplicate Read is compared with its candidate, so that a
restart never races the read of the same entry. Every duplicate Read spends
three cycles in the lookup. A return for a restart holds the fetch stage
until a translation request on offer is taken. The response lane waits at a
replay until its value has been read from the ring (section 3.9), and a
replay is answered no earlier than the cycle after it reaches the head. These are the only stalls besides full queues, the pool, the replay
table, the translation window and the buffer.

5. Slice port
=============

The ring numbering and window live in the ``nr_rsp`` slice, which returns
``ring_head``, ``ring_tail`` and ``ring_count`` on READ. A READ here returns
an empty image one cycle later. The other operations act as follows.

==================================  ==========================================
Operation                           Action
==================================  ==========================================
FILL                                Loads the tail RAM from ``ring_head``,
                                    starts the slot afresh
FREE                                Starts the slot afresh
MODIFY to SQ Error or Error         Cancels the QP's work unless it has
                                    sent a fatal NAK (section 3.10)
MODIFY to Reset                     Cancels the QP's work, clears the tail
MODIFY to Init                      Starts the slot afresh
==================================  ==========================================

6. Verification
===============

The testbench ``nr_rdat_tb`` models translation (pieces cut at 4 KB,
answered after random delays with now and then a long one, pieces of other
slots passing a slow request), host reads with host errors on marked
blocks, atomics and the ring in host memory, with random backpressure on
every channel and a random Read/Atomic number loaded by FILL. It checks
every response, payload byte and ring entry against values computed from
this specification in the directed cases below. ``nr_rdat_reduced`` runs the
same testbench at the reduced configuration (8 KB payload buffer, 16 pool
entries), and ``nr_rdat_order`` runs the restart order case alone. After
each cancel case the testbench also checks that no buffer row is left
reserved and that every byte handed out by a good translation came back as
a host read, an atomic or a release. Throughout every case a monitor fails
any ring read issued while a ring write of the same QP has not had its
write response.

.. list-table::
   :header-rows: 1

   * - Case
     - Checks
   * - Pages
     - Three page-aligned Reads of 1, 2 and 1 pages to one QP, sent with the
       response lane stopped, are answered in full and in order.
   * - DR-24
     - Eight 64 KB Reads at PMTU 4096, each 0x40 past a 4 KB boundary, sent
       with the lane stopped for 2,000 cycles, all finish with every byte
       right.
   * - Read errors
     - A Read whose second page fails translation sends 16 packets and a
       NAK remote access error at the 17th PSN. A Read with a host error on
       its fourth packet sends three packets and a NAK remote operational
       error. Each raises one QP error, the Read and ACK queued behind the
       failed Read are dropped, and a Read of a third QP beside them is
       unaffected.
   * - Restart
     - A 40-packet Read whose PSNs wrap, slowed on the response lane, has
       sent ten packets when a duplicate for its last 32 packets arrives.
       The Read stops after the packets already offered, then sends those 32
       packets from the duplicate's address as a new response, a later ACK
       follows, and one ring entry with the whole range is written. A
       duplicate of the whole Read after it finished runs again in full.
   * - Taken duplicate
     - Two Reads of one QP wait with the lane stopped until the fetch stage
       has asked for the second one's last packet. A duplicate for the
       second Read's last five packets, naming another address, sends
       nothing and is never translated. The second Read sends its eight
       packets once as one response with its own data, the fetch stage does
       not return, a later ACK follows, and both Reads write their ring
       entries with their whole ranges.
   * - Taken duplicate beside a cut
     - Reads of two QPs are taken with the lane stopped. The first Read
       hands on its response at the PSN of a duplicate of it, which cuts it,
       and the fetch stage returns and takes both Reads again. With the lane
       stopped at the first Read's response fetched again, so that the cut
       stays set, a duplicate inside the second Read sends nothing and is
       never translated, and the second Read sends every packet once with
       its own data. The first Read sends its packets up to the cut and the
       rest from its duplicate's address as a new response.
   * - Restart order
     - Two Reads of one QP (32 and 8 packets) are fetched with the lane
       slowed. After twelve responses of the first, a duplicate restarts it
       ten packets in. Every response of the restarted Read leaves before
       the first response of the second Read, which follows in full.
   * - Limit
     - With a limit of 2, the third Read draws a NAK invalid request, one QP
       error is raised and the QP is moved to Error on it, the two Reads
       ahead of the NAK are answered, a later ACK and Read of the QP are
       dropped, another QP is unaffected, and a FILL releases the QP. With a
       limit of 1 and ring write responses delayed by 400 cycles, a Read
       sent after the previous one's last response is executed.
   * - Ring
     - A duplicate FetchAdd whose PSN matches stale entries outside the
       window (one of them at the slot the next Atomic uses) is refused. A
       new FetchAdd executes once, and its duplicate, sent right behind it,
       is answered with the saved value after the ring write has its
       response.
   * - Pool
     - With the response lane stopped, exactly ``Cfg.rdat_entries`` + 10
       obligations are taken, and all leave in order once the lane runs.
       The count ends after 1,000 cycles without a taken obligation, which
       is longer than the long translation delay of the testbench (up to
       499 cycles) and the host read behind it.
   * - Cancel by Error
     - A 64-packet Read, a Read, an Atomic and two ACKs of one QP are under
       way when the QP moves to Error. At most the response already offered
       leaves afterwards, no ring entry is written for the QP, and a Read of
       another QP beside it is answered in full.
   * - Cancel by Reset
     - A 48-packet Read and an ACK of one QP stand behind another QP's Read
       with the lane stopped. The QP moves to Reset and then Init, and the
       new connection sends a Read with a limit of one and an ACK. Nothing
       of the old Read leaves after the move beyond the response already
       offered, the new Read and ACK follow in full, and the new Read's ring
       entry is written at number 0.
   * - Error after a NAK
     - A 12-packet Read and a NAK remote access error of one QP are queued
       when the QP moves to Error. The Read is answered in full and the NAK
       follows it.
   * - Duplicate beside another QP
     - With ring write responses delayed by 3,000 cycles, a two-packet Read
       of one QP is answered, a duplicate of it follows, and then a Read of
       another QP. The other QP's response must arrive within 1,500 cycles
       of the duplicate, both answers of the first QP are checked, and the
       other QP's Read is answered in full.
   * - Duplicate Atomics beside another QP
     - With ring write responses delayed by 3,000 cycles, a two-packet Read
       and a FetchAdd of one QP are answered. One duplicate of the FetchAdd
       follows, then ten one-packet Reads of another QP, then nine more
       duplicates. The other QP's Reads must all be translated within 1,500
       cycles of the first duplicate, and at the shipped size the replay
       table must fill. Every duplicate is answered with the original
       value, the FetchAdd executes once, and the other QP's Reads are
       answered in full.
   * - Error with a replay waiting
     - With ring write responses delayed by 3,000 cycles, a FetchAdd is
       answered, its duplicate and a two-packet Read of another QP follow,
       and the QP moves to Error while the duplicate waits. The duplicate
       sends nothing after its one ring read, the other QP's Read is
       answered in full, and no QP error event is raised.
   * - Stale restart
     - A 4-packet Read is answered in full. With the lane stopped, a Read
       and ACKs of the same QP then fill the pool round until an ACK takes
       the first Read's pool entry, and a duplicate for the first Read's
       last three packets arrives. The second Read and the ACKs are
       answered, and the duplicate then runs in full from its own PSN and
       address.
   * - Patched Read
     - With the lane stopped behind a 64-packet Read at PMTU 1024, a queued
       8-packet Read of the same QP is restarted in place by a duplicate two
       packets in, and a FetchAdd of another QP is queued next. Once the
       long Read has left, the lane is stopped again until the FetchAdd has
       been issued, and a second duplicate, five packets into the first
       Read's range and naming another address, arrives with the patched
       Read at the head of the pool. The case runs with a two-packet Read of
       the other QP in place of the FetchAdd as well, and each of the two
       runs once with nothing of the patched Read handed on and once with
       the lane first handing on its response at the second duplicate's PSN.
       With nothing handed on, the second duplicate sends nothing and is
       never translated, the patched Read sends its six packets from the
       first duplicate's PSN and address, and the fetch stage does not
       return. With the response handed on, the patched Read sends its
       packets up to the cut and the rest follows as a new response from the
       second duplicate's PSN and address. The fetch stage then returns once
       behind the other QP's Read and not behind the FetchAdd. In every run
       the FetchAdd executes once and is answered with the original value,
       the other Read is answered once in full, a later ACK follows, and
       three ring entries are written.

Seeds 1 to 3 pass on all three configurations, with random initial
register values (``make test``). The testbench models no payload writes of
``nr_rsp``, so the deadlock of section 3.1 lies outside it. ``backpressure``
seed 2 (``make test TEST=backpressure SEED=2``) reaches that deadlock when
the stage waits for placed writes, and passes in the suite. Besides the
mutant rows of the unit, two faults were applied to copies of
``nr_rdat_replay`` to check the testbench (``nr_rdat`` seed 1). With the
barrier wait removed, ``lookup_after_barrier``, the ring-order monitor in
the duplicate Atomics case and the saved-value check of the ring case fail.
With a value offered before it has arrived, the saved-value checks of the
ring case and of the duplicate Atomics case fail. With the fetched flags of
section 3.7 left out of the candidate check, the stale restart case fails at
seeds 1 to 3 with the duplicate's three responses missing (255 responses
where 258 are expected), because the duplicate then leaves the ACK's entry
uncut and sends nothing itself, and ``taken_keep_target`` fails as well.
That fault was not run at the reduced size. No other fault has been applied
to a copy of the present design. Random traffic over many QPs is
not part of this testbench. The restart of a queued Read in place is run only in the
patched Read case. It also reaches this
unit in the top-level tests with Read resends (``read_duplicates``,
``read_sweep``, ``perf_read_64k``), where no probe has confirmed which
duplicates took it, and no top-level test is known to cut a patched Read at
the head of the pool.

The case of duplicate Atomics beside another QP fails when a duplicate
Atomic holds the execution stage until the new Reads and Atomics of its QP
have been freed (the other QP's Reads were translated 3,088 cycles after the
first duplicate in ``nr_rdat`` seed 1, and 3,098 in ``nr_rdat_reduced`` seed
1). The case of a duplicate beside
another QP fails when duplicates wait as section 3.11 describes (the other QP answered about 3,100 cycles after the
duplicate, seeds 1 and 2). The taken duplicate case, the patched Read case
with nothing handed on and the case of a taken duplicate beside a cut fail
at seed 1 on the design that cut such a Read, which sent the taken Read's
packets from the duplicate's PSN again as a new response from the
duplicate's address.

The top-level runs of the first table below reach the duplicate handling
of this unit and pass on the present design (``make test TEST=name
SEED=n``, with the suite plusargs of each line). ``perf_read_64k`` reports
93.86 % of bus capacity. ``rx_room_read_resend`` seeds 1 and 2 fail, seed 2
as section 3.11 describes.

.. list-table::
   :header-rows: 1

   * - Test
     - Seeds
   * - ``loss_random``
     - 1, 2, 3, 4, 8
   * - ``read_duplicates``, ``read_dup_order``, ``dup_read_patch_atomic``,
       ``atomic_dup_after_later``, ``read_cut_timeout``,
       ``read_cut_by_error``, ``read_nak_mid_response``,
       ``read_rsp_lost_nak``, ``fence_read_restart``,
       ``read_replay_room_drop``, ``atomic_replay_room_drop``,
       ``perf_read_64k``, ``read_basic``
     - 1

The runs of the second table passed before a duplicate inside a taken Read
was left uncut (section 3.7), and they have not been run since. Neither has
the ASAP7 macro build (``make top_asap7``), where the replay RAMs map onto
macros and ``atomics``, ``atomic_dup_after_later`` and
``atomic_answer_always_lost`` seed 1 passed before.

.. list-table::
   :header-rows: 1

   * - Test
     - Seeds
     - Extra plusargs
   * - ``rx_room_lost_answers``
     - 1, 2, 5, 8
     -
   * - ``rx_room_host_timing``
     - 1, 2, 5
     -
   * - ``unkind_host_timing``
     - 1
     -
   * - ``unkind_host_timing``
     - 3
     - ``+mem_write_latency=1500``
   * - ``loss_random``
     - 5, 6, 7
     -
   * - ``request_loss_replay``
     - 1, 3, 4
     -
   * - ``dup_read_patch_atomic``
     - 2, 10, 14
     -
   * - ``atomic_answer_lost``, ``atomic_ack_lost_nak``
     - 1, 2
     -
   * - ``atomic_answer_always_lost``
     - 1, 2, 3, 5
     -
   * - ``read_cut_by_reset``, ``read_depths``, ``read_sweep``, ``atomics``
     - 1
     -

7. Not built
============

* A duplicate Read whose Read lost its restart index word to a later Read,
  and is not at the head of the pool, is not restarted. It runs again in its
  own entry behind the QP's entries, so that Read's responses from the
  duplicate's PSN on are sent twice.
* A duplicate that cuts a Read the fetch stage cannot return to (an Atomic
  of any QP taken after that Read, or a restart of it already under way)
  runs in its own pool entry after every entry allocated before it, so the
  responses of later entries of the same QP leave before it, and its host
  reads start again. This happens only when the lane has already handed on
  a response of that Read at or after the duplicate's PSN.
* Responses leave in pool order over all QPs, so a Read whose translation
  misses holds up the responses of later Reads of other QPs, although their
  translations and host reads go ahead.
* An obligation of a restarted slot waits in the execution stage for the
  slot's cancelled entries to leave the pool, and the obligations of every
  other QP wait behind it.
* The response lane waits at a replay whose value has not arrived (section
  3.9), and because responses leave in pool order over all QPs, the
  responses of later entries of every QP wait with it.
* Ring reads are issued one at a time, so duplicate Atomics are answered
  at no more than one per ring read (about 500 cycles of host read latency
  in the testbench). More than 32 replays waiting for their ring reads
  hold the execution stage.
