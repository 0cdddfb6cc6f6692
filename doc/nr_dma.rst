=====================================
nr_dma: Host DMA Master
=====================================

1 Design
========

``nr_dma`` is the only AXI4 master of the engine. It takes reads, writes and
atomics from the units, issues them on ``m_axi_*`` (512-bit data, 64-byte
beats, INCR bursts), returns read data to each client in the order that
client asked for it, and returns a write completion when the write response
arrives. It has three parts:

* ``nr_dma_rd`` arbitrates the read clients, splits each read at 4 KB,
  reserves reorder-buffer space and issues AR.
* ``nr_dma_rob`` writes R beats into the reorder buffer, keeps the order per
  client and realigns the data for the client. Its ``nr_dma_rob_space``
  lends buffer blocks to the clients' rings.
* ``nr_dma_wr`` arbitrates the write clients and atomics, issues AW and
  builds the W beats.
* ``nr_dma_done`` turns B responses into write completions and pairs the R
  and B responses of atomics.
* ``nr_dma_epoch`` counts the translated bytes and accesses outstanding
  for ``DEREG_MR``.

R is registered once at the top (``nr_skid``) and split by ID between the
reorder buffer and the atomic results. ``nr_dma_align`` is the two-stage
byte shifter shared in form by both paths, and ``nr_dma_ram_fifo`` holds the
deep per-client read queues.

2 Read path
===========

2.1 Requests and IDs
--------------------

A read is an address of any alignment, a length of 1 to 4,096 bytes and a
tag. The bus carries ceil((addr mod 64 + len) / 64) beats from the
64-byte-aligned address below ``addr``. A read that crosses a 4 KB boundary
goes out as two bursts on the same ID, so its beats return in order. No
burst is longer than 64 beats, so the 256-beat limit is never reached.

Each client owns a run of read IDs and uses them in rotation. ID 63 is kept
for atomics. The shipped split of the 63 read IDs is as follows.

================== ===== ===== =====================================================
Client             IDs   First Reason
================== ===== ===== =====================================================
``DMA_RD_CTX``     2     0     16 context misses of 4 beats
``DMA_RD_CMD``     1     2     Alternate-path and ring reads of commands
``DMA_RD_MPT``     3     3     Page-table lines, 16 walks in flight
``DMA_RD_WQE``     22    6     One 64-byte WQE read per packet at target 2
``DMA_RD_GATHER``  22    28    Payload reads at targets 1 and 2
``DMA_RD_RESTART`` 3     50    Restart gathers, 32 in flight
``DMA_RD_RWQE``    3     53    Receive WQE reads
``DMA_RD_RDAT``    6     56    Responder Read payload (up to 4 KB each)
``DMA_RD_RING``    1     62    Read/Atomic ring reads
================== ===== ===== =====================================================

With fewer IDs (``Cfg.axi_ids``) every client keeps one ID and the rest are
shared out in proportion. An ID has at most 12 reads in flight and the order
queues of the WQE and gather clients hold 256 reads, so each of them can keep
256 reads outstanding. The restart order queue holds 32 reads, one for each
packet the retransmission lane of ``nr_req`` can have in its 8 KB buffer
(32 packets of 256 bytes), and its three IDs carry 36.

Every client but ``DMA_RD_RESTART`` moves to its next ID with each read. The
restart client stays on one ID until that ID is full, because the host
returns the reads of one ID in order. The first read of a walk is therefore
never overtaken on R by the reads that the walk issues after it.

2.2 Arbitration and reservation
-------------------------------

Each client request passes a two-entry skid buffer that also computes the
beat counts and the 4 KB split. A client is eligible when its request is
present, its ID has room, its order queue has room and its own ring in the
reorder buffer has room for all the request's beats. ``DMA_RD_RESTART`` wins
whenever it is eligible. The other clients share round robin. One read is
granted per cycle.

The reorder buffer holds ``Cfg.rob_bytes`` / 64 beats (768 in the shipped
build), lent out in blocks of 4 beats (192 blocks). Each client fills its own
ring of blocks. Space in a ring is allocated contiguously in the client's
grant order and freed in the same order as its beats are delivered. A block
goes back to the shared pool when its last beat is freed. When every read of
a ring has been delivered, the ring also gives back its part-used block and
starts again at a block boundary, so an idle ring holds no blocks.

Blocks are taken on demand. A ring grows only while the read waiting at the
head of its client's skid buffer needs more room than the ring has, so a ring
holds the beats of its admitted reads and the blocks gathered for its waiting
read, and nothing for reads that have not been asked for. The whole buffer
hands out one block per cycle. Restart reads take blocks first and the
other clients take them in round robin. The restart ring is the one
exception to growth on demand: it is kept filled to its reserve while idle,
so the first read of a restart is admitted without waiting for blocks.

Every client has a reserve that covers its largest read. The pool never
hands out a block that would leave it with fewer free blocks than the
reserves still owed to clients below them. A client below its reserve may
always take a block. A client at or above it takes one only while the pool
holds more blocks than the reserves owed. The shipped sizes are given in the
following table.

================== ============= =========== ==========
Client             Largest read  Reserve     Ring limit
================== ============= =========== ==========
``DMA_RD_CTX``     5 beats       2           16
``DMA_RD_CMD``     2 beats       1           2
``DMA_RD_MPT``     2 beats       1           4
``DMA_RD_WQE``     9 beats       3           64
``DMA_RD_GATHER``  65 beats      17 (shared) 192
``DMA_RD_RESTART`` 65 beats      17          64
``DMA_RD_RWQE``    9 beats       3           16
``DMA_RD_RDAT``    65 beats      17 (shared) 192
``DMA_RD_RING``    5 beats       2           2
================== ============= =========== ==========

Reserves and limits are in blocks. The reserves take 46 of the 192 blocks,
with the shared one counted once, so ``GATHER`` can hold up to 163 blocks
(652 beats) while ``RDAT`` is idle. A larger read than listed is caught by an
assertion, because the reserve would no longer guarantee progress. A build
whose reserves do not fit 4-beat blocks uses 2-beat blocks.

2.3 Progress rule
-----------------

A client whose consumer stops taking data keeps the blocks of its admitted
reads. The rule is therefore that no client ever waits for room that such a
client holds:

* A reserve is never lent to another client. A client that stops holds its
  own reserve and whatever it took above the reserves while the pool had
  blocks to spare, which its ring limit bounds. Every other client can still
  reach its own reserve, which covers its largest read once its earlier reads
  have been delivered.
* ``GATHER`` and ``RDAT`` share one reserve. Each of them reserves its own
  space downstream before it issues a read (the TX payload buffer of
  ``nr_req`` and the response payload buffer of ``nr_rdat``), so its data is
  always taken once the MAC accepts frames, and the blocks it holds always
  come back. The shared reserve is owed to one sharer at a time, the leader,
  and only the leader may draw on it, so the two never each hold part of a
  read while the pool is down to the reserves. The other sharer takes only
  blocks above the reserves. When the other sharer waits and the leader is
  idle or has had a read admitted meanwhile, the leader takes no more blocks
  until it holds no more than the other sharer, and the reserve then passes
  to the other sharer. The pass therefore never owes more blocks than the
  pool holds, and the two sharers take turns on the reserve.
* Write clients (context writeback, placement, CQE and ring writes) take no
  reorder-buffer space, so CQE writes never wait on a read client.

The cases that were worked through are given in the following table.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``nr_req`` stops taking WQE data while it waits for tracker records,
       which need ACKs, which need gather reads
     - ``WQE`` holds at most 64 blocks. ``GATHER`` still reaches the shared
       reserve, so packets keep leaving and records are freed
   * - ``GATHER`` and ``RDAT`` each gather blocks for a read while the pool
       is down to the reserves
     - Only the leader draws on the shared reserve, so its read is admitted
       and its blocks later come back to the other sharer
   * - ``RDAT`` starts while ``GATHER`` holds every block above the reserves
       and another client holds the rest (``WQE`` stopped at its ring limit)
     - ``GATHER`` takes no more blocks after its next admitted read. Its
       reads drain, the reserve passes to ``RDAT`` and ``RDAT`` is admitted
   * - A restart while ``GATHER`` holds every block above the reserves
     - The restart ring holds its reserve, so the read is admitted at once
   * - A context miss, page walk or ring read while every other client has
       stopped taking data
     - The client reaches its own reserve, which covers its largest read

2.4 Reorder buffer and delivery
-------------------------------

The buffer is two beats wide, as two one-port ``nr_ram_sp`` banks of 512
bits, with even slots in bank 0 and odd slots in bank 1. A read is placed by
its position in its client's ring, and a block table per client turns a
position into a buffer slot. Each R beat is written to its slot (ring
position of its ID's oldest read plus the beat count) one cycle after it is
accepted. Per-slot flags record arrival, error and delivery.

Delivery is per client. Each client works through its reads in request
order and reads one host beat per operation, so a client can take one beat
per cycle. An unaligned read first loads its host beat 0, then produces
output beat *k* from host beats *k* and *k* + 1 through the byte shifter. A
read of *n* output beats takes *n* operations when aligned and *n* + 1
otherwise. Bytes past ``len`` are zero and ``last`` marks beat
ceil(len / 64). A beat with an error response sets ``error`` on that output
beat and on every later beat of the read.

The reader picks one client per cycle by round robin among those whose next
beat has arrived and whose output queue has a credit. Output queues are five
entries for ``GATHER``, ``RESTART`` and ``RDAT`` and three for the others,
which covers the five-cycle credit loop. The path from a grant to the client
is four cycles (bank read, shifter word stage, shifter byte stage, queue).

2.5 Bank conflicts
------------------

The bus writer and the reader each need one bank access per beat. A burst
alternates banks, so both usually alternate. When they need the same bank in
one cycle the writer wins and the reader picks another client or waits. If
the reader was held back this way, it has priority in the next cycle and the
writer waits one cycle. R is then back-pressured for that cycle through the
skid buffer. This is the only conflict stall of the read path.

2.6 Read pacing
---------------

R returns one beat a cycle. Reads issued faster than that wait at the host,
and a restart read issued behind them waits for all of their beats. The
arbiter therefore keeps a backlog, the number of beats admitted and not yet
due on a schedule of one R beat a cycle from admission. Each admitted read
adds its bus beats and the backlog falls by one a cycle down to zero. A
``DMA_RD_GATHER`` read is eligible only while the backlog plus its own beats
is at most 65, one 4 KB read at any alignment, so a 4 KB gather read waits
until the reads ahead of it are due. ``DMA_RD_GATHER`` and ``DMA_RD_RDAT``
both wait while ``payload_hold`` is high. The other clients are never held
by the backlog but add to it, and ``DMA_RD_RESTART`` still wins the arbiter
whenever it is eligible.

``payload_hold`` is asserted by ``nr_req`` from the moment it takes a
restart from ``nr_rtx`` until the walk's first read reaches this unit, for
at most 64 cycles. The port is listed in the following table.

================ ========= ===================================================
Port             Direction Meaning
================ ========= ===================================================
``payload_hold`` in        Hold ``GATHER`` and ``RDAT`` reads at admission
================ ========= ===================================================

A restart read therefore finds ahead of it on R at most the rest of the
gather read admitted before the hold, less the cycles of the hold, plus the
reads of the other clients. ``RDAT`` is held but not paced, because pacing
its reads lowered ``perf_read_64k`` (section 8.5). The backlog never exceeds
the beats held in the reorder buffer, because R cannot return a beat before
its schedule, and the assertion ``backlog_bound`` checks this.
``paced_admission`` and ``held_admission`` check that no gather read is
admitted past the backlog and no payload read during a hold.

Pacing costs no steady-state throughput, because R cannot carry more than
the schedule allows. It moves the wait from the host to the skid buffer in
front of the arbiter, where the blocks of the waiting read are gathered in
the same cycles. Eligibility compares the registered backlog with 65 less
the registered beat count of the read, and the next backlog is one 10-bit
add behind the grant. Neither path has been timed.

3 Write path
============

3.1 Jobs
--------

A write is an address, 1 to 4,096 bytes and a tag, with its data either on
the client's ``wr_data`` channel (``from_rxb`` = 0) or in the RX buffer at
``rxb_addr`` (``from_rxb`` = 1). Write clients and the atomic port share one
round-robin arbiter. A granted job is queued for the W engine, its AW
entries are queued, its completion is queued for its client and, for an RX
buffer source, the read of ``len`` bytes at ``rxb_addr`` is sent on
``rxb_rd_req``. Every write client writes on its own AWID (its client index),
so the writes of one client complete in order and writes of one client to
one address are performed in order.

3.2 Data and strobes
--------------------

The W engine runs one job at a time at one beat per cycle and starts the
next job in the following cycle. It funnels source beats into bus beats by
the difference between the destination offset (``addr`` mod 64) and the
source offset (0 for client data, ``rxb_addr`` mod 64 for the RX buffer),
through the same two-stage shifter as the read path. ``WSTRB`` is the shifted
source keep: client ``keep`` bits (bytes with ``keep`` low are not written),
cut to ``len`` on the last source beat, or for the RX buffer the bytes from
``rxb_addr`` to ``rxb_addr + len - 1``. A write across a 4 KB boundary takes
two bursts, with ``WLAST`` at the end of each. W data leaves in AW order
through a five-entry queue covered by credits.

3.3 Completions
---------------

``BREADY`` is always high. A B response on a client ID completes the oldest
write of that client. For a split write the first response is held and the
completion goes out with the second. ``wr_done`` carries the tag one cycle
after the last response, with ``error`` set if either response was
``SLVERR`` or ``DECERR``. Each client may have 32 writes waiting for
completion.

A client that sources its writes from the RX buffer must know when the data
has left the buffer, which is long before the write response. The W engine
therefore pulses ``wr_read_valid`` of the client, with the write's tag on
``wr_read_tag``, one cycle after the last W engine step of a write, by
which time every source beat of the write has been taken. The pulses of one client come in issue order, one per write (atomics
give none), and a write's pulse always comes before its ``wr_done``. The
placement clients release their RX buffer rows on it (``nr_rtx`` datasheet,
section 2.3, ``nr_rsp`` datasheet, section 4.3).

4 Atomics
=========

An atomic is issued on ID 63 as a single beat with ``AWATOP``. The operands
are in host byte order, so each 64-bit value is placed little-endian in the
lanes of its address. The placement is as follows.

============= ========== ======== ==============================================
Operation     AWATOP     AWSIZE   W data
============= ========== ======== ==============================================
Fetch-and-add ``100000`` 8 bytes  Add value in the 8 lanes of ``addr``
Compare-swap  ``110001`` 16 bytes Compare value in the 8 lanes of ``addr``, swap
                                  value in the other half of the 16-byte window
============= ========== ======== ==============================================

``AWADDR`` is ``addr`` (8-byte aligned). The original value is taken from the
8 lanes of ``addr`` of the R beat on ID 63, and ``atomic_rsp`` is sent once
both that beat and the B response have arrived, in issue order, with
``error`` set if either reported an error. AXI does not allow a transaction
on the ID of an atomic that is still outstanding, so one atomic is on the bus
at a time. The next atomic is granted only after both the R beat and the B
response of the previous one have arrived. Up to eight results can wait for
the client.
The lane rule for a compare at the upper half of its window was taken from
the AMBA AXI5 atomic transaction rules as recalled by the designer, because
the reference search found no copy of the specification text.

5 Deregistration drain
======================

The unit counts the work of the clients that carry translated addresses,
per translation epoch. These are the ``GATHER``, ``RESTART`` and ``RDAT``
reads, the ``PLACE`` and ``RPLACE`` writes and the atomics. A translated
piece is counted in two steps, and ``epoch_busy[e]`` is high while either
step has anything left under value *e*.

The first step counts bytes per translation client. ``nr_mpt`` reports the
length of each answer as it enters the client's answer queue
(``xlat_answer``, ``xlat_answer_len``), and the bytes are added under the
current ``epoch``. The epoch of the answer comes back in the ``epoch`` field
of each request made from it. When the request is taken its length is
counted as used under that field, and an atomic counts as 8 bytes. Bytes
that a client drops without a request are reported on ``xlat_release``,
split by epoch, and are counted as used too. The value is held while its
given and used totals differ. Both totals are 24-bit counts that only grow,
and the used total is updated one cycle late, which only holds the value
longer.

The second step counts accesses per stream, from the cycle the request is
taken until its last read beat is taken by the client, its write completion
is sent, or its atomic response is taken. The access counts under the
``epoch`` field of its request. ``nr_mpt`` flips the epoch only while the
other value has nothing left, and each client issues its requests in the
order of its answers, so each stream holds at most one run of the previous
value ahead of the current one. Because each client's accesses finish in
order, a finish is charged to the previous value while that count is not
zero. Each of the six streams has a 10-bit count per value.

The clients without translation drive ``epoch`` to zero, and it is not used
for them.

6 RAMs and rates
================

The reorder buffer is the only RAM on the data path. Its accesses per cycle
against the rates are as follows.

=================== ======= ============================ ==========================
RAM                 Size    Accesses                     At full rate
=================== ======= ============================ ==========================
ROB bank 0          384x512 1 write (R) or 1 read        0.5 write + 0.5 read
ROB bank 1          384x512 1 write (R) or 1 read        0.5 write + 0.5 read
WQE, GATHER order   256x44  1 write + 1 read (1r1w)      1 per read each
RDAT order          64x44   1 write + 1 read (1r1w)      1 per read
=================== ======= ============================ ==========================

Other state is in flops: 768 x 3 slot flags, a 192-bit free-block map, block
tables of 680 entries of 8 bits, 63 ID queues of 12 entries of 16 bits, 9
previous-beat registers of 512 bits and the client output queues (33 entries
of 530 bits).

7 Counters
==========

The unit owns counters 44 to 47.

======= ====================================================================
Index   Counts
======= ====================================================================
44      R beats with ``RRESP`` ``SLVERR`` or ``DECERR``, atomics included
45      B responses with ``BRESP`` ``SLVERR`` or ``DECERR``, atomics included
46      AR bursts issued
47      AW bursts issued, atomics included
======= ====================================================================

8 Measured results
==================

A unit bench outside the repository drove every client at random against an
AXI memory model with 480 to 527 cycles of read latency, random interleaving
of R beats across IDs, random ready gaps and error responses on one address
range. It checked every read beat, tag, ``last`` and ``error`` against the
model's memory, every completion tag and error, every atomic result, the
final memory image and the counters, with all assertions on. It was run on
an older form of the unit, with a 638-beat shared region of the reorder
buffer, and no make target reproduces its figures. The results were as
follows.

=============================================== ===================================
Run                                             Result
=============================================== ===================================
Random traffic, seeds 1 to 3, 30,000 cycles     Pass
Random traffic with a reset in mid-traffic      Pass, every port idle during reset
4 KB aligned gathers, ideal slave               0.93 beats per cycle to the client
4 KB gathers, slave with 6% R gaps              0.88 beats per cycle
64-byte reads from WQE and GATHER, ideal slave  0.79 reads per cycle (2/3 needed)
4 KB writes from one client, ideal slave        1.00 W beats per cycle
Restart read, first beat after acceptance       At most 551 cycles (latency 480-527)
=============================================== ===================================

In that form the 4 KB gather rate was bound by the shared region, because
interleaved R beats delay the delivery of the oldest read of a client.

Lint (Verilator ``-Wall``, slang) is clean and Yosys finds no latch or
combinational loop at the shipped and reduced sizes.

8.1 Read path testbench
-----------------------

The testbench in ``dv/unit/nr_dma`` (``make test TEST=nr_dma SEED=n``) drives
the nine read clients at the shipped size and at the reduced
size (16 KB, 16 IDs) against an AXI slave with 480 to 520 cycles of read
latency that interleaves the beats of different IDs. Each client starts reads
of random length up to its largest read at random alignment, and each
client's ready is random. From cycle 20,000 to 40,000 the ``WQE`` client's
ready is held low while it keeps asking. Every beat, tag and ``last`` and the
AR counter are checked against the memory pattern, and every read must
finish by the end of the run. Every other client must finish reads while
``WQE`` is stopped: at least 10 for ``GATHER`` and ``RDAT``, 20 for the small
clients and 1 for ``RESTART``. The write side, atomics and error responses
are not driven by this bench. The results are given in the following table.

=============================================== ===================================
Run                                             Result
=============================================== ===================================
Seeds 1, 2 and 3, 90,000 cycles, assertions on  Pass at both sizes
Reads of each sharer while ``WQE`` is stopped   42 to 54 (shipped), 17 or 18
                                                (reduced), seeds 1 to 3
=============================================== ===================================

The bench also raises ``payload_hold`` now and then for 1 to 64 cycles, in
about 5,000 to 5,900 cycles of each run. With read pacing and these holds,
seeds 1 to 3 pass at both sizes (``dv/scripts/nr_run_suite.sh build nr_dma
n``), and the sharers finish 44 to 59 reads each while ``WQE`` is stopped at
the shipped size and 16 to 20 at the reduced size. The bench checks no
pacing figure of its own, so pacing is checked there only by the
assertions of section 2.6.

At the reduced size the two sharers take turns on the shared reserve, one
turn per host read or so. The turns are needed because a sharer that kept
the reserve while it held more blocks would let ``GATHER`` keep it, and
``RDAT`` would then finish no read while ``WQE`` is stopped.

8.2 Rates against the targets
-----------------------------

The stated targets need the following read rates from this unit. The
figures of the first bench of this section, measured on the older form of
the unit, are compared with them.

.. list-table::
   :header-rows: 1

   * - Target
     - Read rate needed
     - Figure of the first bench
   * - 64-byte Writes over 1,024 QPs, one packet every 3 cycles
     - Two 64-byte reads (WQE and payload) per 3 cycles, 0.67 reads per cycle
     - 0.79 reads per cycle
   * - RDMA Write at PMTU 4096 over 64 QPs, payload at 92% of bus capacity
     - Payload reads of 0.92 beats per cycle
     - 0.93 beats per cycle with an ideal slave, 0.88 with 6% R gaps

The 64-byte case has a margin of about 18%. The PMTU 4096 case has about 1%
with an ideal slave, and with gaps on R it falls short by about 4%. The
top-level figures are in section 8.3.

8.3 Gather admission at the top level
-------------------------------------

The test ``perf_write_4k`` seed 1 (``make test TEST=perf_write_4k SEED=1``)
measures the egress payload of RDMA Writes at PMTU 4096 over 64 QPs against
the target of 92 % of bus capacity. The flow probe of the testbench prints
handshake and occupancy counts for the measured window. The best figure,
70.50 %, was measured on the tree of commit ``3ce5783``, and the counts of
engine A in that run are given in the following table. Percentages are of
the cycles in the window. The same test gives 67.71 % on this tree (window
of 46,975 cycles), whose probe counts are not given here.

.. list-table::
   :header-rows: 1

   * - Figure
     - Tree of commit ``3ce5783``
   * - Egress payload, % of bus capacity
     - 70.50
   * - Probe window, cycles
     - 19,986 to 64,018
   * - ``dma_rd_req gather`` transfer, blocked, idle
     - 1.09, 6.98, 91.93
   * - ``m_axi_ar`` transfer, idle (never held)
     - 1.23, 98.77
   * - ``m_axi_r`` transfer
     - 70.05
   * - ``dma_rd_data gather`` transfer (never held)
     - 70.38
   * - ``dma_rd_data wqe`` blocked
     - 84.66
   * - ``xlat_rsp gather`` blocked (answer waiting for ``nr_req``)
     - 39.37
   * - ``tx_req_desc`` blocked
     - 12.55
   * - ``tx_req_data`` transfer
     - 70.42
   * - ``m_axis_tx`` transfer
     - 71.62
   * - Host read beats in flight (AR to R), average and peak
     - 425.06, 611
   * - Beats in the reorder buffer waiting for delivery, average and peak
     - 116.96, 400
   * - Beats in the ``nr_req`` payload buffer, average and peak
     - 57.86, 117

The gather read waits for admission in 7.0 % of the cycles, which is mostly
the 17 cycles in which the blocks of each read are taken.

The limit is the stage in front of ``nr_dma``. ``nr_req`` presents a gather
read in only 8.1 % of the cycles, while the gather answers of ``nr_mpt`` wait
to be taken in 39.4 % of them. The stage whose input is blocked while its
output idles is therefore the read cutter of ``nr_req_gather`` in ``nr_req``.
It takes an answer only while its read-info queue has room and, for the
first read of a packet, while its 48 KB TX payload buffer has room for the
whole packet. No counters were added inside ``nr_req``, so which of the two
conditions holds it is inferred, not measured. A packet's rows stay reserved
for the host read, the wait in the reorder buffer and the wait in the TX
buffer, about 425 + 117 + 58 = 600 beats on average at 70.5 %, or about 850
cycles per beat. Of those, about 607 cycles are from AR to R and about 167
are spent in the reorder buffer waiting for earlier gather reads, because
the host model returns due bursts of different IDs in random order and a
client's data is delivered in request order (22 gather IDs). At the same
hold times, 92 % needs about 780 beats reserved in the TX buffer and about
710 beats of reorder space for gather reads (reasoned), against 768 and 652.
Shortening the reorder wait, for example by spreading gather reads over
fewer IDs, would relieve both buffers. That is not built or measured.

8.4 Restart reads
-----------------

A restart walk of ``nr_req`` resends through the retransmission lane, which
reserves its buffer rows for a packet before it asks for the packet's
payload. The restart client has an order queue of 32 entries and three IDs,
so every packet that fits the lane buffer can have its read in flight. With
an order queue of four entries a walk would send about four packets per
host read round trip, whatever the lane buffer held.

The read-path testbench checks this with a burst at the end of each run.
With every other client idle, the restart client asks for reads of 256 bytes
back to back, and every one of them must be on AR before the first returns.
The reduced size has one restart ID. A four-entry queue fails this check
with 4 reads on AR. The results are given in the following table.

=============================================== ===============
Run (``make test TEST=nr_dma``)                 Result
=============================================== ===============
Shipped size, 32 reads, seeds 1 to 3            32 on AR, pass
Reduced size, 12 reads, seeds 1 to 3            12 on AR, pass
=============================================== ===============

8.5 Restart read behind payload reads
-------------------------------------

``perf_nak_window`` (``make test TEST=perf_nak_window SEED=n``) sends one
160 KB Write at PMTU 4096 from one SGE, loses one packet and measures from
the NAK's last beat on ``s_axis_rx`` to the first beat of the resent packet
on ``m_axis_tx``, against 680 cycles. Before pacing, the request lane issued
its 4 KB gather reads about 17 cycles apart, as fast as their blocks were
taken, so up to eight of them (512 beats) were queued at the host when the
NAK arrived. The restart read of the lost packet returned behind all of
them, and behind the restart read of the next packet when the host chose
that one first. The figures of engine A before and after this revision are
given in the following table, in cycles from the NAK.

==== ============ ========== ============= ========== =============
Seed Lost packet  NAK held   Before        After      Payload reads
                                                      before the NAK
==== ============ ========== ============= ========== =============
1    31           5          617           617        0
2    28           6          617           617        1
3    17           34         680           617        7
4    31           30         617           617        0
5    39           61         617           617        0
6    17           41         679           617        7
7    17           23         865           617        7
8    17           22         631           617        7
9    17           13         895           617        7
10   21           7          679           650        4
11   24           13         617           641        7
12   34           35         617           617        0
13   17           36         753           617        7
14   17           41         738           617        7
15   28           56         617           617        0
16   17           51         704           617        7
==== ============ ========== ============= ========== =============

The last column counts the payload reads issued in the 480 cycles before
the NAK after this revision. The case in which the NAK is held until the
request lane has issued eight full-page reads of later packets within one
host read time (``+window_lost_packet=17 +window_nak_after_reads=8``) gives
630 cycles on seeds 1 to 16. Seed 9 with the 17th packet lost and
``+window_nak_hold`` from 0 to 63 gives 617 to 619 cycles, and with the
lost packet from 18 to 39 and holds of 0, 21 and 42 cycles it gives 617 to
658 cycles (130 runs, all within the bound).

The worst figure, 650 cycles on seed 10, comes from a gather read issued on
AR 18 cycles after the NAK, before ``nr_req`` had taken the restart, so the
hold did not cover it (inferred from the port timing, the hold itself was
not probed). The restart read, issued 31 cycles later, found 33 of its beats
still ahead of it and returned from 562 cycles on. Seed 11 rose from 617 to
641 cycles the same way. Before pacing, its gather reads had all returned
before the NAK, because they had been issued in one burst earlier.

The largest figure of the sweep, 658 cycles (18th packet lost, no hold),
has a gather read on AR 26 cycles after the NAK and the restart read 23
cycles later, so the hold begins less than 23 cycles before the restart
read. A restart read can therefore find up to about 45 beats ahead of it,
which puts the bound at about 662 cycles for a single QP (reasoned from
the sweep, not proved).

The flow probe of ``perf_nak_window`` seed 9 for engine A, from one host
read time before the NAK to the resent packet, gives the following figures,
as percentages of the cycles of the window (1,360 cycles before, 1,072
after).

=============================================== ============ ============
Figure                                          Before       After
=============================================== ============ ============
``m_axi_ar`` transfer, idle                     1.32, 98.68  1.59, 98.41
``m_axi_r`` transfer                            80.51        77.52
``dma_rd_req gather`` blocked                   42.35        56.90
``dma_rd_data gather`` transfer                 56.25        71.08
``dma_rd_data restart`` transfer                5.29         6.53
Host read beats ahead of R, average and peak    117.32, 366  33.00, 112
Host read beats in flight, average and peak     474.66, 692  417.51, 551
Beats in the reorder buffer, average and peak   126.67, 327  6.49, 9
=============================================== ============ ============

Before, up to 366 beats were queued at the host and the restart read waited
behind them. After, the gather request waits at the port of this unit, and
no more than one gather read is ahead of R when the restart read is issued.

The eight-reads case gave 673 to 1,119 cycles before this revision and
missed the bound on 12 of seeds 1 to 16. On seed 13 the gate of the test
never opened, because only five later reads fell within one host read
time. After it, every seed gives 630 cycles.

The other figures of the README were measured on the same build with the
suite lines of their tests, against the figures of the build before. They
are given in the following table.

=============================================== ============ ============
Test, seed 1                                    Before       After
=============================================== ============ ============
``perf_write_4k``, % of bus capacity            67.71        71.60
``perf_read_64k``, % of bus capacity            93.86        93.86
``perf_small_writes``, cycles per packet        7.10         7.10
``perf_nak_restart``, cycles                    633          633
``perf_resend_burst``, cycles                   750          750
=============================================== ============ ============

Pacing raised ``perf_write_4k``, because the gather reads no longer wait in
the reorder buffer for earlier reads that the host returned later. The flow
probe of engine A for the build before (cycles 19,474 to 66,322) and after
(cycles 19,730 to 63,506) gives the following figures, as percentages of the
cycles in the window.

=============================================== ============ ============
Figure                                          Before       After
=============================================== ============ ============
``m_axi_ar`` transfer, idle                     1.26, 98.74  1.33, 98.67
``m_axi_r`` transfer                            67.75        71.67
``dma_rd_req gather`` blocked                   7.08         46.36
``xlat_rsp gather`` blocked                     35.08        46.36
``tx_req_desc`` blocked                         9.43         5.50
Host read beats in flight, average and peak     417.94, 633  368.29, 514
Beats in the reorder buffer, average and peak   117.30, 413  18.42, 39
``nr_req`` payload beats, average and peak      53.99, 119   54.14, 84
Host read beats ahead of R, average and peak    not probed   23.44, 64
=============================================== ============ ============

The gather read now waits at the port of this unit for its place on R
instead of at the host, and the reorder wait of about 117 beats per read is
gone. R is still idle in 28 % of the cycles while a gather read waits at the
port in 46 % of them, so ``nr_req`` presents its reads in bursts with gaps
between them. Which stage in ``nr_req`` makes the gaps was not analysed.

With ``RDAT`` paced like ``GATHER`` and a gather read admitted only at a
backlog of zero, ``perf_read_64k`` gave 93.85 % and ``perf_small_writes``
7.11 cycles per packet, so ``RDAT`` is only held and a gather read may be
admitted while the backlog plus its beats stays within 65.

9 Limits
========

* The reduced configuration (16,384 bytes) also uses blocks of 4 beats, and
  its reserves take 46 of its 64 blocks.
* A client that holds ``rd_data_ready`` low keeps its own blocks. It can
  still take blocks beyond its reserve from the pool before it stops, up to
  its ring limit, which lowers what the other clients get above their
  reserves.
* The shared reserve of ``GATHER`` and ``RDAT`` relies on both clients
  taking their data (section 2.3). A sharer that held ``rd_data_ready`` low
  for good while the other waits would stop the other.
* A ring grows by one block per cycle and only for a waiting read, so a
  65-beat read waits in the skid buffer for 17 cycles while its blocks are
  taken, even when the pool has room. ``nr_rdat`` reserves response-buffer
  space before it asks for a read, so the admission wait lengthens each
  reservation. Growing a ring ahead by one largest read while its client has
  reads in flight would remove that wait, and is not built.
* The bus writer looks up the block table of the beat's client in the cycle
  the beat is accepted, behind the ID queue mux and a 10-bit add. This path
  has not been timed.
* The byte count of section 5 needs every translated byte to be either
  requested or released by its client. A byte that is neither holds
  ``epoch_busy`` high for good, and the next ``DEREG_MR`` does not complete.
  An assertion catches a client that uses more bytes than it was given,
  but no check finds a byte that is never used.
* The 13-bit beat counts and the 52-bit next-page address are computed in
  front of the input skid buffers, in the client's cycle.
* The B responses of the bench return in order. Reordering of B across IDs
  was not exercised.
* The pacing schedule assumes that R returns one beat every cycle. Gaps on
  R and the R beats of atomics are not counted, so the queue at the host
  can then exceed the backlog.
* ``GATHER`` reads wait while the reads of the unpaced clients alone keep
  the backlog above 65 less their size, for example ``WQE`` reads of 9
  beats every cycle. No test drives that case.
* ``RDAT`` reads are not paced. A burst of responder reads issued before a
  restart is taken still queues at the host ahead of the restart read.
* The hold starts when ``nr_req`` takes the restart from ``nr_rtx``, after
  the NAK has passed ``nr_pkt`` and ``nr_rtx``, so a gather read admitted in
  that time can still be ahead of the restart read by up to 65 beats less
  the hold (section 8.5).
