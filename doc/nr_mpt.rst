=========================================
nr_mpt: Memory Keys and Translation
=========================================

1 Design
========

``nr_mpt`` holds the memory key table on chip and turns a (key, PD, access,
VA, length) request into physical pieces. It has three parts. ``nr_mpt``
takes the client requests and the ``REG_MR`` and ``DEREG_MR`` commands, reads
the key table and checks the key. ``nr_mpt_xlat`` cuts checked requests into
pieces, looks each piece up in the translation cache, parks requests that
miss and replays them when their walk returns. ``nr_mpt_walk`` reads the
page-table lines through ``DMA_RD_MPT`` and feeds the entries of a returned
line into the cache one per cycle.

A piece never crosses a 4 KB boundary, and therefore never a page, since
pages are 4 KB, 2 MB or 1 GB. A 70,000-byte request yields 18 or 19 pieces.
The physical address of a piece is the page-table entry of its page with the
low bits replaced by the offset in the page. The page index counts from the
region's base VA rounded down to the page size.

2 Key table and commands
========================

The table has ``Cfg.num_keys`` rows (4,096) in one ``nr_ram_sp``, indexed by
``key[31:8]`` modulo the table size. A row is the ``nr_mr_entry_t`` image and
an 8-bit generation count. The valid bits are kept in flops, one per key, so
that reset clears the table without a sweep of the RAM. Commands run one at
a time and use the table port for two cycles, during which no request
enters. A command starts only on the handshake of ``mr_cmd_valid`` and
``mr_cmd_ready``. ``mr_cmd_ready`` is high while no command runs, from the
second cycle after reset. The outcomes of the commands are as follows.

============================= ===================================================
Command                       Outcome
============================= ===================================================
``REG_MR``, row invalid       Row written with the variant ``key[7:0]``, valid
                              set and the generation incremented. ``mr_done``
                              with ``error`` = 0
``REG_MR``, row valid         Nothing changes. ``error`` = 1
``DEREG_MR``, valid, variant  Valid cleared and generation incremented, then
matches                       the command waits as section 5 describes.
                              ``error`` = 0
``DEREG_MR``, otherwise       Nothing changes. ``error`` = 1
============================= ===================================================

3 Translation
=============

3.1 Key check
-------------

One request per cycle enters from a replay, from ``XLAT_RESTART`` or from
the other clients in round robin, in that order of priority. Restart
requests pass replays so that a retransmission never waits. Every accepted
request owns an entry (section 4) until its last piece. The check takes two
stages after the table read and gives the first failing status in this
order: ``BAD_KEY`` (row invalid or variant differs), ``BAD_PD``,
``BAD_BOUNDS`` (``va`` below the base or ``va + len`` above base plus length,
in 65-bit arithmetic), ``BAD_ACCESS`` (a requested access bit not granted).
A failed request returns one response with its status and ``last`` = 1, and
a request of length 0 that passes returns one ``XLAT_OK`` response of length
0.

3.2 Cutter and cache
--------------------

The cutter takes one checked request at a time and issues one piece per
cycle. Each piece reads one set of the translation cache, which has
``Cfg.xlat_entries`` entries (1,024) in ``Cfg.xlat_ways`` ways (4), each way
an ``nr_ram_1r1w`` of 256 rows. The set is the low 8 bits of the page index
XOR the low 8 bits of the key index. The tag is the key index, the key's
generation and the upper page-index bits, so a deregistered key's entries
never match again. Valid bits and a round-robin victim pointer per set are
flops, cleared by reset.

A hit answers the piece one cycle after the lookup. A miss stops the cutter
for one cycle, parks the request from the missed piece and lets the next
request start. Pieces already answered stay answered.

A walk reads the 64-byte line of the page table that holds the missed page,
but only the entries of pages that belong to the region. A line that holds
the region's last page is read up to that page's entry (8 to 64 bytes), and
only the entries read are installed. The entries after a region's end belong
to no translation of its key, and installing them would evict the
translations of other keys from their sets.

3.3 Output
----------

Each client has a four-entry response queue and four credits. The cutter
issues a piece only while the client of the request at its head has a
credit. When it has none, the request parks from its next piece with no walk
and no dependency, and the cutter goes on with the next request. A parked
entry is replayed only while its client has a credit. A client that stops
taking responses therefore stops only its own requests, and the requests of
other clients pass its parked ones.

Every client keeps a reserve of ``Cfg.mpt_misses / NUM_XLAT`` entries,
rounded down (3 at the shipped size, none when ``Cfg.mpt_misses`` is below
5). A client takes a new entry only while more entries are free than the
other clients still need to fill their reserves. Its further requests wait
at its input, so clients that keep sending while they take no responses
cannot take the entries that the other clients need.

4 Misses, order and replays
===========================

There are 2 x ``Cfg.mpt_misses`` entries (32). A request that misses writes
its context (client, slot, tag, key, PD, access, remaining VA and length)
into a 32-entry ``nr_ram_1r1w`` and waits for a walk of the line of page
entries at ``pt_base + (page & ~7) * 8`` (section 3.2). A miss on a line
that another entry is already walking waits for that walk, so one walk
serves every waiter. At most ``Cfg.mpt_misses`` (16) walks are in flight. A
returned line is installed one entry per cycle, at most eight, and the
waiting entries then become ready.

Each client sees its answers in the order given in the following table.
The pieces of one request always return in address order.

================ ========================== ===========================================
Client           Answer order               Reason
================ ========================== ===========================================
``GATHER``       Request order              The lane packs payload in packet order
``RESTART``      Request order              As ``GATHER``
``PLACE``        Request order per slot     Answers are matched to requests by tag
``RPLACE``       Request order              One placement walk takes the answers
``RDAT``         None across requests       Pieces are kept per tag (8-tag window)
================ ========================== ===========================================

A new request that must follow a parked entry parks behind it with a
dependency mask. Its first piece still reads the cache in the cycle it
parks. If that piece misses, the walk for its line starts at once, so the
misses of an in-order client overlap and up to ``Cfg.mpt_misses`` walks are
in flight for one client. An entry is replayed, oldest ready first, when its
walk is done and every entry in its mask has finished. A replay goes through
the key check again, so a request parked across a ``DEREG_MR`` of its key
ends with ``BAD_KEY``. Requests of other clients, placement requests of
other slots and every other Read request pass parked ones. A miss of a
gather request still holds back the later gather answers of every QP until
its walk returns, but the walks of those later requests run meanwhile.

A page-table read that returns an error completes the walk with no install,
and the waiting requests replay and answer ``BAD_PTE``.

5 Deregistration
================

``DEREG_MR`` first clears the row and its valid bit, so any request or
replay that reads the table after that fails with ``BAD_KEY``. The command
then waits while any entry under the key index has a walk queued or in
flight, or holds a request that passed the key check before the
deregistration and has neither finished nor parked. Such requests are found
in the translation queue, the cutter and the lookup stage. Nothing can pass
the check under the key during the wait, so these entry flags are enough
and no request slips between the check and the invalidation.

Walks in flight under the key index are marked dropped while the command
waits. A dropped walk installs nothing, and its waiting requests replay and
end with ``BAD_KEY``. A miss under the key index during the wait, also the
first-piece lookup of a request that parks behind another, starts no walk. The request parks, replays at once and ends with ``BAD_KEY``. Hits of
requests that passed the check before the deregistration are still answered
with the old registration, before ``mr_done``.

When none of these remain, the unit flips its translation epoch
(``dma_epoch``) and then waits until ``dma_epoch_busy`` shows nothing left
under the previous value. Every answer carries the epoch that is current
when it enters its client's answer queue (``epoch`` of the answer), and the
unit reports each answer's length to ``nr_dma`` on ``dma_answer`` and
``dma_answer_len`` in that cycle. The last answer under the key enters its
queue before the flip, so it carries the previous value. The client returns
the epoch in each host request made from the answer, and reports the bytes
of an answer that it drops without a host access. ``nr_dma`` keeps the
bytes of each epoch from the answer until they are taken in a request or
dropped, and then the access until it completes at ``m_axi`` (section 5 of
the ``nr_dma`` datasheet). The command therefore waits for every host access
translated under the key before the invalidation, including one that its
client still held at the flip. It also waits for the accesses translated
under every other key before the flip, which only delays the command. The
flip itself waits for the previous value to drain, so the two values never
mix.

The clients keep the epoch as follows.

============== ======================================= ===========================
Client         Host request that carries the epoch     Bytes reported as dropped
============== ======================================= ===========================
``GATHER``     Each gather read cut from the answer    A stale answer of a
                                                       message that already failed
``RESTART``    Each gather read cut from the answer    As ``GATHER``
``PLACE``      The placement write of the answer       An answer of a poisoned
                                                       placement entry
``RPLACE``     The placement write of the answer       None, every answer taken
                                                       is written
``RDAT``       Each response payload read, or the      The answers of a tag that
               atomic of the answer                    is dropped or failed
============== ======================================= ===========================

The command completes, with ``mr_done``, only then. From then on no
page-table read under the key index is in flight and none can start under
the old registration. Translations cached under the old generation cannot
match again.

6 RAMs and rates
================

The RAMs and their accesses per cycle are as follows.

================== =========== ============================ =====================
RAM                Size        Accesses per cycle           At one piece a cycle
================== =========== ============================ =====================
Key table          4096 x 247  1 (request, or command)      1 read per request
Cache ways (4)     256 x 116   1 read (lookup), 1 write     1 read, fills only
                               (fill) each
Parked contexts    32 x 186    1 read (replay), 1 write     On misses only
                               (park)
================== =========== ============================ =====================

The cache read port serves one lookup per cycle, for a piece that is cut or
for the first piece of a request that parks behind another. A lookup in the
same cycle as a fill of the same set sees the old contents and may miss,
which costs a second walk of a line that is being installed.

7 Counters
==========

The unit owns counters 48 to 51.

======= ==============================================================
Index   Counts
======= ==============================================================
48      Page-table reads issued (translation misses after merging)
49      Key errors (``BAD_KEY``, ``BAD_PD``, ``BAD_BOUNDS``, ``BAD_ACCESS``)
50      Responses returned, pieces and error responses
51      Page-table reads that returned an error
======= ==============================================================

8 Measured results
==================

The unit testbench (``dv/unit/nr_mpt``, run by ``make test TEST=nr_mpt``)
drives the shipped configuration against a model of the key table and the
page tables. Page-table reads return in request order after 480 to 520
cycles. The model cuts every request into its pieces independently of the
RTL and checks each answer's slot, tag, status, address, length and last
flag in the order of the table in section 4 (request order for
``GATHER``, ``RESTART`` and ``RPLACE``, per slot for ``PLACE`` and per tag
for ``RDAT``). It runs three phases.

* Resident keys: 1,024 keys of one 64-byte region each, key indices in
  order, one gather request per key per pass, four passes with answers
  always taken. No page-table read may follow the first pass.
* Cold misses: 16 new keys, one gather request each, back to back. At least
  8 page-table reads must be in flight at once.
* Random: 48 keys with 4 KB, 2 MB and 1 GB pages and random bases and
  lengths (one of them with a page table that returns errors), 6,000
  requests spread over the five clients and four slots, one in eight
  broken in its key variant, PD, bounds or rights, with random stalls of
  answers and page-table requests.

The bench does not run ``DEREG_MR`` or a reset in mid-traffic, which the
formal harness below and the top-level tests cover. Its results on the
tree of commit ``de18c41`` are as follows.

=========================================== ================================
Figure, seed 1                              Result
=========================================== ================================
Page-table reads after the first pass       0 (resident keys, three passes)
Cycles per translation, resident passes     1.01
Page-table reads in flight at most (cold)   16
Cycles to answer the 16 cold misses         626
Random phase                                Pass
Result                                      PASS
=========================================== ================================

Seeds 2 to 6 give the same resident and cold figures to within 13 cycles. A
copy of the RTL in which every client takes its answers without order fails
the random phase at its first answer out of request order, so the order
checks are live.

The formal harness of the unit (the ``nr_mpt`` tasks of ``make formal``)
reads only the ports of ``nr_mpt`` and gives the results below. A marked request names the key of a ``DEREG_MR`` taken two or
more cycles before it, and must not be answered with ``XLAT_OK``. A successful
``DEREG_MR`` must follow an epoch flip and a cycle with no access left under
the old value, with ``dma_epoch_busy`` free at every cycle. Its Verilator run
drives two clients, four keys and reset pulses in mid-traffic.

============================================== ================================
Run                                            Result
============================================== ================================
Bounded proof, 14 cycles, four properties      Pass
Cover, 14 cycles                               Answer to a marked request at
                                               cycle 11, completed ``DEREG_MR``
                                               at cycle 13
Harness in Verilator, 200,000 cycles           Pass
============================================== ================================

Lint (Verilator ``-Wall``, slang) is clean, and ``make elab`` (the reduced
configuration) finds no latch, combinational loop, undriven or multiply
driven net.

The top-level tests below exercise the unit. They run in the suite with
the arguments of their suite lines, and their results are as follows.

=================================================== ==========================
Test, seed 1 unless named                           Result
=================================================== ==========================
``write_basic``, ``write_unaligned_pages``          Pass
``send_write_sweep`` seeds 1 and 2                  Pass
``read_basic``                                      Pass
``key_checks``, ``lkey_error``                      Pass
``remote_access_error``, ``page_table_error``       Pass
``dereg_in_flight``, ``dereg_during_walk``          Pass
``dereg_queued_writes``, ``dereg_reuse_va``         Pass
=================================================== ==========================

In ``dereg_queued_writes`` the write address channel of engine B is held
closed, so B's placement answers wait in the answer queue and in the
placement write queue while ``DEREG_MR`` runs. A run of it on a tree older
than this one, with display lines added at ``nr_top``, showed the epoch flip
at cycle 13,264 and six placement writes under the key taken by ``nr_dma``
from cycle 15,933 to 15,974 with the old value in their ``epoch`` field.
``mr_done`` followed at cycle 16,155, after their write responses.

The answer credits of section 3.3 keep the read-response placement client
from holding its answers while the shared cutter waits for it with every
other client behind, which stopped ``loss_random`` seed 6 without them.

8.1 Rates against the targets
-----------------------------

The 64-byte Write target (one packet every 3 cycles over 1,024 QPs, each QP
with its own region) asks each engine for one translation every 3 cycles on
its side (a gather lkey at the requester, a placement rkey at the
responder), so about 1,024 translations are live at once against the 1,024
entries of the cache. The set is the low page bits XOR the key index. With
key indices given out in order and one page per region, the 1,024 keys fall
four to a set, and after the first pass every translation hits. The resident
phase of the unit testbench measures exactly this case (section 8): no
page-table read after the first pass and 1.01 cycles a translation, about
three times the rate needed. With key indices or pages placed at random,
four ways hold a set's keys only where no more than four fall into it, and
the expected miss rate under the round-robin access of the target is about
one half. Each miss costs a 480-cycle page-table read, and 16 misses in
flight give at most one translation per 30 cycles, well under the target.
These last figures are reasoned, not measured. The target therefore rests on
the driver handing out key indices in order.

A walk installs only the entries of the region's own pages. A walk that
installed all eight entries of its line for a one-page region would write
pages 0 to 7 of the key into the sets of the key index XOR 0 to 7. The eight
keys of an aligned group of eight indices would then write 64 entries into
the same eight sets of four ways and evict each other, so translations
loaded in the warm-up of ``perf_small_writes`` would miss again in its
measured rounds.

8.2 Small Writes at the top level
---------------------------------

``perf_small_writes`` was run with ``+perf_qps=64 +perf_messages=100``
(seed 1) on the top-level testbench built by ``make top``, with the other
plusargs of its suite line, on the tree of commit ``de18c41``. The flow
probe of the test gives the figures below for its steady window, for
engine A unless engine B is named. A refused interface has its valid high
and its ready low.

=============================================== ============
Figure                                          Result
=============================================== ============
Cycles per packet (6,400 packets, target 3)     7.00
Window of the figure, cycles                    33,603
``XLAT_GATHER`` requests refused                0.00 %
Gather translations taken and unanswered, mean  0.86
Page-table reads in the window, A and B         0, 0
Page-table reads in flight, mean and peak       0.00, 0
Record allocations refused by ``nr_rtx``        85.72 %
SGE writes refused by ``nr_rtx``                85.72 %
Sent reports refused by ``nr_rtx``              85.72 %
ACKs from ``nr_ctx`` refused by ``nr_rtx``      85.72 %
WQE read data waiting for ``nr_req``            85.72 %
WQE read requests refused by ``nr_dma``         58.97 %
``m_axis_tx`` beats                             42.85 %
=============================================== ============

Every gather hits and the gather port is never refused, so ``nr_mpt`` does
not limit the test. The limiting stage is ``nr_rtx``. Its four inputs in
this test (record allocation and SGE write from ``nr_req``, the sent report,
and the ACK from ``nr_ctx``) are each refused in 85.72 % of the cycles and
each pass one operation every 7 cycles, 0.57 operations a cycle in all. The
WQE data already returned waits for ``nr_req``, whose intake is held by the
refused record allocations, so the WQE fetch of ``nr_req`` is not the limit
in this run (inferred from the counts, ``nr_rtx`` itself was not probed).
The target needs about 1.33 such operations a cycle (reasoned). The suite
form of the test, over 1,024 QPs, misses the target by the same limit.

9 Limits
========

* A slot that keeps sending while it has a parked request parks every new
  request behind it, and each of those passes the key check twice, so that
  slot runs at about half rate until its queue drains.
* The gather, restart and read-response placement clients take answers in
  request order, so a miss of one QP holds the later answers of every QP of
  that client for one walk. The walks of the later requests run meanwhile,
  but only for the first piece of each parked request. Later pieces of a
  parked request start their walks on its replay.
* ``xlat_thrash`` (suite form) made about 70 CQEs per 50,000 cycles with
  the RTL of commit ``de18c41``, against about 190 with the RTL before it in
  runs of both on the same host, although the unit testbench with a
  thrashing set of 2,048 regions answers about six times faster with it.
  The cause was not found. The suite form passes on this tree, and its rate
  has not been measured here.
* A walk reads 8 to 64 bytes, the entries of the region's pages in one line.
  A line is still read whole when the region goes on past it, and a page
  that is walked again while its line is being installed takes a second way
  of its set.
* The range check does a 65-bit add in the first check stage and 64-bit
  compares and a subtract in the second, one 64-bit operation per stage
  rather than the two stages the clock budget allows for them.
* The generation count is 8 bits. A translation that stays cached across 256
  registrations of the same key index would match again.
* ``DEREG_MR`` waits for every access translated before its epoch flip,
  under any key, so a command issued under heavy traffic takes as long as
  the slowest piece already translated.
* The drain relies on every client either issuing or reporting as dropped
  each answer it takes. A client path that drops an answer and does not
  report it would keep ``dma_epoch_busy`` high, and the next ``DEREG_MR``
  would never complete. The table of section 5 lists the drops that were
  found by reading the clients. An atomic is counted as 8 bytes, so an
  atomic whose 8 bytes were split over two pages would not drain.
* A page-table read error fails the translation with ``XLAT_BAD_PTE``, and
  each client maps it to its own access error. The clients' mappings have
  not been checked.
* A ``DEREG_MR`` waits behind the checked requests of its key. A request
  that parks for want of a credit does not count, so the command is slowed
  only while such a request sits between the check and the cutter.
* A request parked across a ``DEREG_MR`` is checked again on its replay. If
  the key index is registered again before that replay, the request is
  checked against the new registration.
* Reset in mid-traffic is covered only by the formal harness run.
