==========================================
nr_req: WQE Fetch, Gather and Segmentation
==========================================

1 Design
========

``nr_req`` turns grants from ``nr_sched`` into request packets. It reads WQEs
from the send queue, writes one tracker record per WQE into ``nr_rtx``,
gathers the payload through ``nr_mpt`` and ``nr_dma``, segments each message
at the path MTU and hands finished packets to ``nr_pkt``. A restart from
``nr_rtx`` is served by a second copy of the gather and lane logic that
drives the retransmission lane.

The unit is built from the modules below.

===================== ===========================================================
Module                Role
===================== ===========================================================
``nr_req``            Input queues, WQE batch queues, sub-block wiring
``nr_req_pipe``       Slice pipeline first stage (event select, slice
                      read), record request count
``nr_req_decide``     Slice pipeline second stage (decision, write back,
                      pushes)
``nr_req_flags``      Per-slot grant, record request, restart, RNR-wait and
                      message flags, holds
``nr_req_rec``        Record headers and SGEs to ``nr_rtx``, record responses,
                      refusals, grant continuations and grant returns
``nr_req_fetch``      WQE address generation, read chains, WQE reads in
                      flight, parsing, the multi-SGE park
``nr_req_lanes``      Request and retransmission lanes, epoch copies, error
                      queues, restart engine
``nr_req_restart``    Record walk of a restart, SGE search, resend setup,
                      walks in the lane
``nr_req_gather``     SGE walk, translation, piece cutting, payload reads,
                      packing
``nr_req_txbuf``      TX payload buffer, packet issue and payload out of one
                      transmit lane
``nr_req_seg``        Message to packet segmentation (opcodes, PSNs, AckReq)
``nr_req_ram_fifo``   Deep FIFO on a RAM with a prefetch buffer
``nr_req_pkg``        Record request kinds, pipeline events, failure
                      reports and WQE batch sizing
``nr_sq_slice``       Slice RAM with write forwarding, shared with ``nr_sched``
===================== ===========================================================

1.1 Slice pipeline
------------------

Every change to a slot's requester slice passes through one two-stage
pipeline. Stage 0 (``nr_req_pipe``) picks one event and reads the slice RAM,
and stage 1 (``nr_req_decide``) decides, writes the slice back and pushes the
results. A write is forwarded to the next
event when it names the same slot. The events, in priority order, are the
following.

============ =====================================================================
Event        Work
============ =====================================================================
Slice op     FILL, MODIFY, READ, FREE from ``nr_ctx``
Refusal      Roll the fetch index and next PSN back to a refused WQE, return the
             grant with the matching reason
Restart      Go-back-N: bump the epoch, park a live grant, start the restart
             engine. RNR rewind: see 1.7
Error        Failed gather (see 1.9): bump the epoch, move the slice to Error,
             write the error record, return the grant
Resume       Restart finished: clear restarting, start a parked grant
WQE          Allocate one parsed WQE: record header, SGEs, PSNs, fetch index
Grant        New grant: first WQE read batch, or an immediate return (empty
             queue, stopped QP, RNR wait)
============ =====================================================================

WQE and grant events alternate when both wait. A WQE event may be taken
while its slot has record requests outstanding, under the rules of 1.3. A
grant, restart, error or state change waits until the slot has none, and
slice ops other than a state change never wait.

1.2 Grants and WQE reads
------------------------

WQEs are read in batches. With a 64-byte stride a batch holds up to 8
consecutive WQEs, and with a larger stride it holds one WQE, of which only
the first 64 bytes are read. Batches end on multiples of the batch size, so
only the first batch of a chain can be short, no batch crosses the ring end,
and no batch passes the granted producer index. The WQE address is
``sq_base + (index mod depth) * (64 << sq_log_stride)``, formed over two
stages with the 64-bit add split at bit 32. The read reaches ``nr_dma`` on
``DMA_RD_WQE``, and up to 176 batches are in flight in the order FIFO of
``nr_req_fetch``.

A grant starts a chain of two batches at the fetch index. ``nr_req_fetch``
issues the second batch of a chain right behind the first, without waiting
for data. The slice keeps the index where the reads of the live grant end
(``read_index``). Whenever the slice pipeline allocates the last WQE of a
batch and the grant goes on, it starts the next chain at ``read_index``. That
chain has two batches while fewer than 192 WQEs minus two batches are read
ahead of the fetch index, and one batch otherwise. No chain starts when
``read_index`` has reached the granted producer index, when 192 WQEs are
already read ahead, or when the quantum left, counted in 64-byte WQEs and
rounded up, is no more than the WQEs already read ahead. Rounded down, a grant
with less than 64 bytes of quantum left and nothing in flight would neither
end nor read further. The window of reads of a grant therefore grows
by one batch for every batch allocated until it holds 192 WQEs, and a QP with
many queued WQEs keeps about 24 batch reads in flight.

A WQE is allocated only when its epoch, grant sequence and index match the
slice and the grant is live. Reads of an older epoch (restart, RNR rewind,
state change), of an ended grant, or past a refusal are dropped as they
arrive, so every read fetched past a rewind or a stop is discarded, and
the WQEs are read again by the next grant.

Each returned beat is parsed (control, remote, atomic and first SGE). A WQE
with more than one SGE parks its first beat and reads the remaining
``16 * (num_sge - 1)`` bytes at WQE address + 64. The length is summed as the
tail beats arrive, and the rest of its batch is dropped. When the slice
pipeline allocates the WQE from the tail, it starts a new chain right behind
it, and the reads of the old chain are dropped on arrival because their
indices no longer match. The park holds one WQE. A multi-SGE WQE that finds
it taken ends its grant with ``GRANT_QUANTUM`` at that WQE and is read again
on the next grant, because waiting could deadlock behind its own tail read.

1.3 Records
-----------

Each allocated WQE produces a record header on ``rec_alloc`` and its SGEs on
``sge_wr`` (one per cycle, last on the final one). The header carries the
first PSN (the slice's next PSN) and the PSN count: ``ceil(len / PMTU)`` with a
minimum of one for Send, Write and Read, and one for an atomic. It also
carries the WQE's fence flag, and ``nr_rtx`` refuses a fenced record with
``REC_NO_CREDIT`` while any Read or Atomic of the QP is outstanding. The
fence therefore shares the Read/Atomic limit's grant return and wake, and
``nr_sched`` needs no reason of its own for it. The slice's
next PSN and fetch index advance when the header is written, so the WQEs of
one QP are sent to ``nr_rtx`` back to back without waiting for responses.

A slot can have up to eight record requests outstanding (``ReqPerSlot``). A
WQE waits for the slot's outstanding requests to be answered in these cases:

* one of them is a Read, an Atomic or a WR with the fence flag, whose credit
  refusal must not be passed by a later request;
* the WQE could end the grant (a multi-SGE WQE that found the park taken, a
  WQE read error, or a message count that would reach the limit of 1.10);
* a state change, restart or failure report of the slot is queued;
* the slot has a refusal that the slice pipeline has not yet rolled back.

``nr_rtx`` answers record requests in the order it receives them. After it
refuses a request of a slot, it must refuse every later request of that slot
until a request arrives whose first PSN is the refused request's first PSN,
which is the refused WQE sent again. ``nr_req`` relies on this rule. The
first refusal of a run flips the slot's run bit and rolls the slice back to
the refused WQE. Each request carries the run bit of its slot when it was
sent, so the responses to the later requests of the old run are recognised
and only their staged SGEs are dropped. The assertion
``later_request_refused`` fails when ``nr_rtx`` accepts such a request.

The response maps as follows.

=================== ===================== ====================================
Response            Grant return          Action
=================== ===================== ====================================
``REC_OK``          none, or at the end   Message to the request lane
``REC_NO_CREDIT``   ``GRANT_RD_LIMIT``    Roll back, WQE read again later
``REC_NO_RECORD``   ``GRANT_NO_RECORD``   Roll back, WQE read again later
``REC_PSN_WINDOW``  ``GRANT_PSN_WINDOW``  Roll back, WQE read again later
``REC_STOPPED``     ``GRANT_STOPPED``     Roll back, WQE read again later
=================== ===================== ====================================

The quantum is charged in the slice pipeline when a WQE is allocated, at
least 64 bytes per WQE (``quantum_left`` in the slice). The WQE that uses it
up ends the grant and bumps the grant sequence, so the reads of the grant
that are still in flight are dropped. The grant is returned with
``GRANT_SQ_EMPTY`` when the granted producer index is reached, with
``GRANT_QUANTUM`` when the quantum is used, and with ``GRANT_STOPPED`` when
the slice leaves RTS. The fetch index returned is the first WQE without a
record. Record responses only return grants and never start reads.

1.4 Segmentation and payload
----------------------------

A committed message enters the request lane. ``nr_req_seg`` emits its packets
in order with the opcodes of the IBA (first, middle, last or only, with or
without immediate). PSNs run modulo 2^24 and wrap freely inside a message.
RETH (``va``, ``rkey``, ``dma_len``) is filled for the first or only Write
packet and the Read request, ImmDt for the last or only packet with
immediate, and SE for the last or only packet of a solicited Send or Write
with Immediate. AckReq is set on the last packet of every message and on
every ``ACKREQ_PERIOD``-th packet counted from the start of the message, none
when the register is 0. A
zero-length Send or Write is one only packet without payload. A Read is one
request packet without payload, and an atomic carries the AtomicETH fields.

The gather walks the message's SGEs, asks ``nr_mpt`` for each SGE of nonzero
length (``XLAT_GATHER``, lkey, the QP's PD, no access bits, since reading
local memory needs no right) and cuts the returned pieces at packet
boundaries. Each cut becomes one ``DMA_RD_GATHER`` read. A piece never
crosses 4 KB, so the cut address needs only a 12-bit add. The rows of a
packet in the TX payload buffer are reserved when its first read is issued.

The packer shifts every returned beat up by the bytes already in the
accumulator (stage 1, a 1,024-bit shift by 0 to 63 bytes) and merges it
(stage 2). A packet starts on a buffer row, so rows are written whole and the
RAM needs no write mask. A packet end that spills into a second beat takes
one extra cycle.

1.5 Transmit lane
-----------------

A packet waits in a candidate register while the epoch RAM is read for its
slot. It is offered to ``nr_pkt`` only when its payload is complete, and a
descriptor once offered stays offered. A packet whose epoch is stale, or one
that carries a translation error, is dropped and its rows skipped. The
retransmission lane also reads the slot's oldest unacknowledged PSN, which
``nr_rtx`` reports on ``una`` with every slice write, from a table beside its
epoch copy, and drops a packet whose PSN lies before it in the same way. A
resend message therefore loses the packets that an acknowledge covered while
it waited behind the host reads of earlier messages, and its first packet
sent continues the message at its own PSN. A message dropped this way
reports no translation error, and its retirement is counted for the walk as
usual. The assertion ``resend_unacknowledged`` checks that no resend is
offered at a PSN before the one read for its slot. The
payload is read two beats at a time and sent straight from the RAM output,
whose data holds until the next read. The read of the next row is issued in
the cycle the last beat of the current row leaves and takes the RAM port
ahead of a waiting row write, so once a frame has started every remaining
beat is offered in consecutive cycles. The assertion ``frame_without_gap``
checks this rule.

Each lane drives its own whole-packet promise to ``nr_pkt``
(``tx_req_data_whole`` for the request lane, ``tx_rtx_data_whole`` for the
retransmission lane). Rows are counted in one running sequence as they are
written into the RAM and as the packets that own them leave the candidate
register. The promise is high while a packet is being delivered and the
written count has reached that packet's last row, so every remaining beat is
in the RAM and is read at one beat per cycle as described above. A packet's
rows usually reach the RAM before its descriptor is taken, but the last row
can still wait behind the port for a few cycles, and a frame does not start
in those cycles. The assertions ``row_read_after_write`` and
``whole_held`` check that no row is read before it is written and that a
promise, once given, holds to the packet's last beat.

A ``sent`` report (slot, PSN, AckReq) goes to ``nr_rtx``
for every descriptor handed over. The retransmission lane wins the port when
both lanes have a report, except that a request-lane report already offered
and stalled keeps the port until ``nr_rtx`` takes it, so an offered report
never changes under a stall.

A request-lane descriptor that is offered when a restart of its slot bumps
the epoch stays offered and is sent, and the restart resends that packet as
well. ``nr_pkt`` serves the retransmission lane first, so the resend's copy
could leave ahead of it. While such a stale offer waits, the request lane
raises ``stale_offer`` one cycle late, and the retransmission lane starts no
new offer (``offer_hold``). A retransmission descriptor already offered stays
offered. With the retransmission lane idle, ``nr_pkt`` takes the request
lane behind ACK frames and at most one response frame, so the hold delays a
resend by about two frames at most. Later packets of the slot are dropped as
stale, so a resend never waits behind them. The assertion ``offer_held``
checks that no new offer starts during a hold.

1.6 Restart
-----------

A restart (slot, record, PSN) waits until the slot has no record request
outstanding, bumps the slot's epoch (dropping every packet of the slot still
in the request lane) and parks a live grant. The restart engine then reads
the record with ``rec_rd``, receives its SGEs on ``rec_sge`` and computes the
byte offset ``(psn - first_psn) << (7 + pmtu)``. The SGE holding the offset is
found by comparing the offset with all SGE end offsets at once, and the first
SGE sent starts inside it. A Read is reissued from the restart PSN with its
address advanced and its length reduced by the offset. The engine follows
``next`` through every later record and sends them whole on the
retransmission lane (``XLAT_RESTART``, ``DMA_RD_RESTART``).

A record that ``nr_rtx`` reads back as retired (``retired``) was popped by an
acknowledge after the restart was decided. It sends no message and its SGEs
are dropped, as for a flush record, but its successor is still read, so the
walk goes on to the records that remain and ends as usual. A restart whose
records have all retired resends nothing.

A later record needs no search. Its message and commit are pushed as soon as
its header arrives, and its SGEs pass from ``rec_sge`` straight to the staged
SGEs of the lane, or are dropped for a Read or an atomic. The next ``rec_rd``
is raised after the commit, while those SGEs may still be arriving, and
``nr_rtx`` takes it once its record reader is idle. SGEs can therefore reach
the lane after the commit of their message, which is safe because the lane
takes the SGEs of a message only after its commit, in push order. The
assertions ``forward_outside_first`` and ``header_after_sges`` check that no
SGE is forwarded inside the first record and that no header arrives before
the SGEs of the record before it.

Once the walk has pushed its last message, the engine is free for the next
restart, and the walk waits in a table of eight entries until the lane has
retired all of its messages. The
lane reports each retired message with its slot, and a slot has at most one
walk in the table, so the count is kept per entry. A finished walk resumes
the parked grant of its slot in the slice pipeline. Restarts of different
QPs therefore have their host reads in flight side by side. The engine takes
a restart when it is idle and a table entry is free.

A walk can outlast the restart that follows it, for example when an ACK
timeout expires during a long resend. A restart or rewind of a slot whose
walk has not yet been resumed therefore waits, so the parked grant is
returned or started first and the next restart parks any grant that arrives
during its own walk. A restart that waits this way holds the restart queue,
so restarts of other QPs queue behind it. A grant that is returned by the
event that accepted it (empty queue or stopped QP) does not count as live, so
a later restart parks and returns only a grant that ``nr_sched`` has
outstanding. An event that returns a parked grant (a gather or translation
error of the walk, a state change) also clears the park, so the resume of the
walk only ends the restart and the grant is returned once. The assertion
``resume_of_live_grant`` checks that a resume never finds a parked grant that
was already returned.

From the cycle a restart is taken from ``nr_rtx`` until ``nr_dma`` takes a
restart read or a walk is resumed, ``restart_read_wait`` is asserted, and
``nr_dma`` holds the payload reads of the request lane and of ``nr_rdat`` at
admission (``nr_dma`` datasheet, section 2.6). The first restart read then
finds the host read channel nearly free. A restart that issues no read (a
Read request, or one the slice pipeline drops) would otherwise hold them for
good, so the wait ends after 64 cycles. A restart taken while an earlier
walk is still reading ends its wait at that walk's next read. The
assertions ``restart_wait_bound`` and ``restart_wait_start`` check the limit
and the start. The port is listed in the following table.

========================= ========= ==========================================
Port                      Direction Meaning
========================= ========= ==========================================
``restart_read_wait``     out       A restart waits for its first payload read
========================= ========= ==========================================

1.7 RNR rewind
--------------

An RNR NAK releases the tracker records of the NAKed message and of every
later one, so ``nr_rtx`` sends a restart of kind ``RESTART_REWIND`` that
carries the SQ index (``wqe_index``) and first PSN (``psn``) of the NAKed
message. Like a go-back-N restart it waits until the slot has no record
request outstanding, so a refusal is rolled back before the rewind. It then
bumps the epoch, which drops every packet of the slot still in the request
lane and every WQE read still in flight, and sets the slice's fetch index
and next PSN to the saved values. The restart engine is not used.

A live grant is returned at once with ``GRANT_RNR_WAIT`` and the saved index.
Without a live grant the slot's RNR-wait flag is set (in RTS or SQD), and the
next grant of the slot is returned with ``GRANT_RNR_WAIT`` by the event that
accepts it, which clears the flag. ``nr_sched`` holds the QP until the RNR
timer expires, so the WQEs are read again from host memory from the saved
index only after the backoff. A move to SQ Error, Error or Reset clears the
flag, and the flush then reads from the saved index.

1.8 Paced grants
----------------

A grant with ``paced`` set takes one packet (DR-27). A Read, an atomic and a
message of one packet are taken whole, as in any grant. A Send or Write of
several packets is split, and the slice keeps it open between grants with
the fields below.

============= ==============================================================
Field         Meaning
============= ==============================================================
``msg_open``  A message of the slot has packets left to send. Its WQE is
              at ``fetch_index``
``msg_first`` First PSN of the open message
``msg_end``   PSN after its last packet
``next_psn``  PSN of its next packet
============= ==============================================================

The grant reads one WQE (a batch of one). The first packet of a message
writes the record for the whole message, with all its PSNs and SGEs, and
sends one packet. The grant then ends with ``GRANT_QUANTUM`` and
``msg_open`` set in the return, and ``fetch_index`` stays at the message.
Each later grant reads the WQE again and, with ``msg_open`` set, makes no
record request. It pushes one packet into the request lane at byte offset
``(next_psn - msg_first) << (7 + pmtu)``, in the order of the pending
record requests of other slots, so the packets of different grants still
leave in grant order. The packet that reaches ``msg_end`` closes the
message, moves ``fetch_index`` past it and returns the grant with
``msg_open`` clear. No epoch is bumped. The quantum is charged with the
packet's payload, at least 64 bytes, so ``nr_sched`` charges the pacing
time per packet.

A resumed packet reaches the gather with the whole SGE list of its WQE. The
SGE walk keeps the byte position of each SGE and trims it to the packet's
bytes, turning the SGEs outside the packet into empty ones. The trim takes
three cycles per SGE and is used only by a single-packet push. Every paced
packet carries AckReq, so the ACK timer of ``nr_rtx`` is cancelled between
packets. A packet pushed alone retires its lane entry as a message does,
and a gather failure in it raises the failure report at once.

The open message is closed by the following events.

===================== =========================================================
Event                 Action on an open message
===================== =========================================================
Go-back-N restart     The restart walk resends the message from the restart PSN
                      to ``msg_end`` at port rate. ``fetch_index`` moves past
                      the message and ``next_psn`` to ``msg_end``
RNR rewind            Closed. The fetch index and next PSN are the rewound
                      ones, and the message is sent from its start after the
                      backoff
Refusal               Closed. Only the first packet makes a request, so the
                      refused request is the one that opened the message
Move to SQ Error,     ``fetch_index`` moves past the message, because its
Error or a failure    record completes with the flush or the error record
Move to SQD           None. The QP is granted until the message closes
===================== =========================================================

1.9 Flush and errors
--------------------

A MODIFY to SQ Error or Error bumps the epoch and returns a live grant with
``GRANT_STOPPED``. ``nr_sched`` then grants the QP while WQEs remain, and a
grant on a stopped slice reads WQEs from the fetch index to the granted
producer index in flush mode, with the read chains of 1.2 and no quantum.
Each becomes a record with ``flush`` set, no SGEs, no PSNs and ``status`` set
to ``WC_WR_FLUSH_ERR``, so every posted WQE completes in order through
``nr_rtx``. The flush done event is held in ``nr_cmd`` until the last of
these completions below the producer index of the move has been written.

A gather can fail in three ways: the lkey check or the translation fails
(``nr_mpt`` answers with an error, which covers a failed page-table read),
or a payload read returns ``SLVERR`` or ``DECERR``. A translation error turns
the rest of the message into skipped bytes. A read error marks only the
packet it hit, so the transmit lane drops that packet and every later packet
of the same message. The last packet of the message then raises a failure
report (slot, epoch, PSN, wr_id, WQE index and opcode) into an eight-entry
queue per lane. In the slice pipeline the report bumps the epoch, moves the
slice to Error, returns a live grant with ``GRANT_STOPPED`` and writes an
error record. The table below gives the fields of the error records.

============== ============================== ==============================
Field          Failed gather                  Unreadable WQE
============== ============================== ==============================
``flush``      1                              1
``status``     ``WC_LOC_PROT_ERR``            ``WC_LOC_QP_OP_ERR``
``wr_id``      wr_id of the failed WR         0 (never read)
``wqe_index``  SQ index of the failed WR      SQ index of the WQE
``opcode``     WQE opcode of the failed WR    0
``signaled``   1                              1
``first_psn``  PSN of the message's last      next PSN of the slice
               packet
``num_psn``,   0                              0
``num_sge``
============== ============================== ==============================

The failed WR already holds a tracker record, because its record was
written before its gather started. ``nr_rtx`` must retire that record
without a completion of its own and complete the WR once, from the error
record, which names it by ``wqe_index`` and by a PSN inside its range. A
report from an older epoch is dropped, because a restart or rewind since
then resends the message and a new failure reports again. A report can
also be taken after ``nr_rtx`` has halted the QP or released its records on
an RNR NAK, before the move to Error or the rewind reaches the slice. Its
error record is still written, and ``nr_rtx`` then leaves the failed WR to
the flush (see the ``nr_rtx`` datasheet, section 2.1). A slice already
in SQ Error or Error writes no error record. An error record, whether of a
failed gather or of an unreadable WQE, is written only while the slot has
no record request outstanding and no refusal waiting to be rolled back,
because ``nr_rtx`` does not refuse it behind a refused request. The
assertion ``error_record_alone`` checks this. WQEs after the failed one are
flushed as above once ``nr_cmd`` moves the QP to Error.

A host error response on a WQE read (``SLVERR`` or ``DECERR`` on any of its
beats) ends the grant with ``GRANT_STOPPED``, bumps the epoch, moves the
slice to Error and writes the error record of the table above. The fetch
index moves past the WQE, so the flush that follows starts with the next
one. The rest of the read batch is dropped.

1.10 Holds
----------

A slot is held while it has a grant (accepted or parked), a record request
outstanding, a refusal not yet rolled back, a restart in progress, the
RNR-wait flag, or messages in the request lane. The message count is eight
bits per slot. A WQE that finds 240 messages of its QP in flight ends the
grant with ``GRANT_QUANTUM`` and is read again later. Record requests
outstanding count toward that limit.

2 RAMs and rates
================

The RAMs of the unit and their accesses per cycle are listed below. Every RAM
over 4,096 bits is behind ``nr_ram_1r1w`` or ``nr_ram_sp``.

====================== ================ ======= =====================================
RAM                    Size             Ports   Accesses
====================== ================ ======= =====================================
Slice                  2,048 x 321      1r1w    1 read, 1 write per event
Epoch (two copies)     2,048 x 4        1r1w    1 write per epoch change, 1 read
                                                per cycle for each lane
Unacknowledged PSN     2,048 x 24       1r1w    1 write per ``nr_rtx`` slice
                                                write, 1 read per cycle for the
                                                retransmission lane
WQE batches in flight  176 x 172        1r1w    1 write per read, 1 read per batch
Batch queue            256 x 172        1r1w    1 write per chain, 1 read per chain
Record requests        16 x 582         1r1w    1 write per WQE, 1 read per response
Staged SGEs            128 x 128        1r1w    1 write, 1 read per SGE
Packets                256 x 478        1r1w    1 write, 1 read per packet
Read cuts              192 x 15         1r1w    1 write, 1 read per payload read
TX payload buffer      384 x 1,024      sp      1 row write per 2 beats packed,
                                                1 row read per 2 beats sent
Retransmission lane    64 x 1,024       sp      as above, 8 KB
====================== ================ ======= =====================================

The slice pipeline takes one event per cycle. A 64-byte Write costs two
events (grant and WQE) when each QP has one WQE per grant, and one event per
WQE otherwise, so the pipeline sustains one 64-byte Write every two cycles
across many QPs and one every cycle for a QP with queued WQEs. Record
responses are queued on arrival in a 16-entry queue, one entry for each
request that can be outstanding, so ``nr_rtx`` never waits for
``rec_alloc_rsp_ready``. The queue drains into the request lane as the lane
has room. Section 3 gives the rates. The TX payload buffer has one port. A
row read is needed at most every other cycle and takes priority, and row
writes use the cycles between, so both streams run at one beat per cycle.

The conflict stalls are the following.

* A WQE that must wait for its slot's outstanding requests (1.3) holds the
  parsed-WQE register, and with it every later WQE, until they are answered.
* A state change, restart or translation error waits until the slot has no
  record request outstanding.
* Sixteen record requests can be outstanding across all slots. A WQE waits
  while fewer than three entries are free.
* A restart waits for the restart engine, which walks one restart at a time,
  for a free walk entry, and for the resume of an earlier walk of its slot.
* A grant or resume waits while the batch queue to ``nr_req_fetch`` holds 31
  chains or more, and a WQE waits while it holds 255 or more. The data of
  the 176 batches that can be in flight starts at most 176 chains, so WQE
  events never wait for the queue while the fetch waits for ``nr_dma`` to
  take reads, and the WQE data in ``nr_dma`` always drains (reasoned).
* A row write waits one cycle when a row read takes the port.

3 Rates
=======

The rates below follow from the pipeline. Host reads are taken to return
after 480 cycles.

======================================================= ==================== ======================
Case                                                    Target               Rate by design
======================================================= ==================== ======================
64-byte Writes over many QPs, one WQE per grant         1 packet / 3 cycles  1 packet / 2 cycles
                                                                             (slice pipeline)
One QP with many queued 64-byte Writes (64-byte stride) 1 packet / 3 cycles  about 1 packet / 7
                                                                             cycles (8 KB quantum)
======================================================= ==================== ======================

Within a grant one QP has up to 192 WQEs read ahead, about 2.7 cycles per
WQE at a host read of 480 cycles plus about 40 cycles of issue and parse. A
grant that ends by its quantum drops the reads it still has in flight, and
the next grant starts a new window of two batches. With the default quantum
of 8 KB a QP alone sends 128 Writes per grant and waits one host read between
grants, about 7 cycles per Write as far as ``nr_req`` sets the pace
(reasoned). Many QPs hide that wait behind each other. The lane limit of 240 messages per QP and the eight record
requests per slot are not the limit for a QP alone (reasoned).

The measured rates are given below. All runs use the top-level testbench
built by ``make top`` and seed 1. They were taken on trees older than this
one, on a form of the unit without the rounding of the quantum left in the
read decision of 1.2 and with a batch queue shorter than 256 entries. The
suite runs every test named here on this tree.

``perf_small_writes`` with ``+perf_qps=1 +perf_messages=250`` gives 16.0
cycles per packet against the target of one packet every 3 cycles. It sends
250 Writes, so its window of 2,989 cycles for the middle 187 packets is
shorter than the 20,000 cycles the test asks for, and the test stops at
that check before it prints its figure. The figure is the window divided by
its packets. Its flow probe (cycles 6,418 to 9,234) places the limit in
``nr_rtx``: ``rec_alloc`` is refused in 37.7 % of the cycles and ``sge_wr``
in 43.0 %, and WQE data waits for ``nr_req`` in 31.9 %. The pipeline of
``nr_rtx`` keeps two operations of one slot three cycles apart, and every
Write of the QP needs an allocation, a sent report and an ACK of that slot.
The form over 64 QPs is given in the ``nr_mpt`` datasheet (section 8.2).

Restarts of many QPs are run by ``rnr_record_starvation`` (seed 1, suite
line), in which 1,024 QPs resume after RNR backoff with up to eight walks in
the retransmission lane. Its 1,024 CQEs were written from cycle 404,107 to
517,886, about 111 cycles each, and the Write beside the QPs in backoff
completed after 2,693 cycles (bound 20,000).

The pace of one walk is measured by ``perf_resend_burst`` (seed 1), in which
32 one-packet Writes of 256 bytes with one SGE each are resent after a
sequence-error NAK (``make test TEST=perf_resend_burst``). A cycle trace of
the restart path of engine A gives the figures below. The walk reads 40
records, and the first takes 11 cycles. The figures of the first three rows
are those of the records after it.

====================================================== ===============
Quantity                                               Result
====================================================== ===============
Cycles between ``rec_rd`` transfers                    6
Cycles between restart reads taken by ``nr_dma``       6
Cycles between resent packets on ``tx_rtx_desc``       6
First resent packet after the NAK, cycles              562
32nd resent packet after the NAK, cycles (bound 866)   750
====================================================== ===============

A record costs the six cycles of the record reader of ``nr_rtx`` (three for
the header and three for the SGE), which is the port rate for frames of 256
bytes. ``perf_nak_restart`` (seed 1) measures 633 cycles against 680. That
test sends one-packet Writes, so no gather read of a later packet is in
flight when the NAK arrives. With a 160 KB Write at PMTU 4096 the request
lane keeps up to eight 4 KB gather reads of later packets in flight. The
host read channel carries one beat a cycle, so ``nr_dma`` admits them no
faster than the channel returns them and holds them from a restart until
its first read (``nr_dma`` datasheet, sections 2.6 and 8.5). The restart
read then finds at most the rest of one gather read ahead of it. The lane
itself is not limited, and ``perf_nak_window`` measures 617 to 650 cycles
over seeds 1 to 16.

Flush mode is run by ``flush_done_order`` (seed 1, PMTU 1024, ten WRs below
the producer index at the move, fourteen posted after). The move is
submitted at cycle 6,151, the ten flush CQEs below the producer index are
written before the event is read at cycle 7,801, and the fourteen later WRs
complete by cycle 9,228.

Paced grants (1.8) are run by ``static_rate_pacing`` and
``dr27_paced_message`` (seed 1, see the ``nr_sched`` datasheet for their
figures).

4 Not built and open points
===========================

* Reads still in flight when a grant ends by its quantum are dropped, so a QP
  alone starts its window of reads again at every grant.
* A multi-SGE WQE costs two host reads in a row, its tail and the WQEs behind
  it, because the reads of those WQEs that were in flight are dropped and read
  again after the tail.
* A ``num_sge`` above 16 is not rejected.
* An RNR rewind that finds no live grant, in a state other than RTS or SQD, moves the fetch index back without telling
  ``nr_sched``. A flush already under way from the old index can then
  complete later WRs before the rewound ones.
* A go-back-N restart inside a paced message resends the rest of the
  message at port rate, not only the packets already sent, so a loss lets
  one burst of up to one message exceed the static rate.
* Every packet of a paced message costs one more 64-byte host read of its
  WQE, and, for a WQE with more than one SGE, a read of its tail.
* A second restart or rewind of a QP waits for the resume of its first walk
  and holds the restart queue meanwhile, so restarts of other QPs wait too.
* A restart walk reads at best one record every six cycles for one SGE, and
  three cycles more for every further SGE, which is the pace of the record
  reader of ``nr_rtx``. A resend of one-packet messages shorter than 256
  bytes therefore runs below the port rate. The first record of a walk takes
  11 cycles, because it waits for its SGEs before the offset search.
* A Read request in the retransmission lane keeps the PSN, address and
  length that its walk gave it. Responses of that Read taken while the
  request waits in the lane are asked for again, because the oldest
  unacknowledged PSN stays at the first PSN of a Read until it retires and
  the lane drops nothing of it. The peer answers them as duplicates, which
  the tracker ignores. Moving the request to the read progress of its slot
  as it leaves would need that progress from ``nr_rtx`` beside the oldest
  unacknowledged PSN.
* The hold on new resend offers (1.5) stops the whole retransmission lane, so
  a stale request-lane offer of one QP also delays the resends of other QPs,
  by about two frames at most. It takes effect about three cycles after the
  epoch change that makes the offer stale. A resend of the same slot cannot be
  offered that soon, because its walk reads the record first, but no assertion
  checks the order of the two copies. Only the restart check of the testbench,
  at the transmit port, would see them leave out of order.
* The epoch and oldest unacknowledged PSN reads are one cycle old, so a
  packet read in the cycle of an epoch change or an acknowledge can still
  leave, and a descriptor already offered is sent even if an acknowledge
  covers it before ``nr_pkt`` takes it.
