======================
nr_pkt: packet path
======================

1. Design
=========

``nr_pkt`` builds RoCE v2 frames for the MAC from the descriptors of four
transmit lanes, and parses frames from the MAC into receive descriptors with
their payload held in the RX buffer. It also holds the path slice of every
cached QP and the GID and P_Key tables. Both directions run at one 64-byte beat
per cycle, and both compute the ICRC at that rate with a four-stage CRC
pipeline (two stages for the 512-bit XOR tree and the running register, two to
rewind the zero bytes of a short last beat).

The unit is split into the following submodules.

==========================  ===================================================
Module                      Function
==========================  ===================================================
``nr_pkt_slice``            Path slice RAM, slice-bus operations, TX lookups
``nr_pkt_tables``           GID and P_Key tables written through ``tbl_wr``
``nr_pkt_tx_hdr``           Lane arbitration and the five-stage header build
``nr_pkt_tx_asm``           Payload staging, shifter, ICRC, output skid buffer
``nr_pkt_rx_parse``         Input register, filters, header parse
``nr_pkt_rx_icrc``          ICRC check and end-of-frame results
``nr_pkt_rxbuf``            Payload realignment, row allocation, RAMs, reads
``nr_pkt_rxbuf_release``    Release queues and use-map clear
``nr_pkt_rx_commit``        Verdict, drop release, descriptor queues
``nr_pkt_rx_desc_fifo``     Descriptor queue RAM, prefetch and bypass
``nr_pkt_icrc_view``        Masked view of a beat for the ICRC
``nr_pkt_crc``              CRC-32 over 64-byte beats with a short last beat
``nr_pkt_shift``            Two-stage byte shifter across two beats
``nr_pkt_ext``              Extension headers carried by each RC opcode
==========================  ===================================================

2. Transmit path
================

2.1 Arbitration
---------------

The ACK/NAK lane has the highest priority, then the retransmission lane, and
the response and request lanes share the rest in round robin. Arbitration is
per packet. A descriptor is taken only when fewer than two packets wait
between the arbiter and the assembler and no more than eight beats are still
owed by them (counting 106 header bytes for a packet not yet built). A
retransmission therefore waits for at most the frame being assembled and one
more. The path slice RAM is shared with the slice bus, so no descriptor is
taken in a cycle in which a slice operation uses the RAM (section 5).

2.2 Header build
----------------

The header is built in five stages: issue and slice read, slice data, table
lookups and the UDP length, layout and lengths, then the header bytes, which
are written into a two-entry header queue. The fields are taken as follows.

==================  ==========================================================
Field               Source
==================  ==========================================================
Destination MAC     ``path.dmac``
Source MAC          ``csr.local_mac``, bits 47:40 sent first
802.1Q tag          Present when ``path.vlan_valid``, PCP and VID from the
                    path, DEI zero
IP version          IPv4 when the SGID at ``path.sgid_index`` has the form
                    ``::ffff:a.b.c.d``, otherwise IPv6
IPv4                TOS = ``tclass``, ID 0, DF set, TTL = ``hop_limit``,
                    addresses from the low four bytes of SGID and DGID
IPv6                Traffic class, flow label and hop limit from the path,
                    source SGID, destination ``path.dgid``
UDP source port     ``0xC000 | (x[13:0] ^ x[23:14])`` with
                    ``x = local QPN ^ destination QPN``
UDP checksum        0
BTH                 Opcode, SE and AckReq from the descriptor, MigReq set
                    when the path migration state is Migrated, PadCnt,
                    TVer 0, P_Key from the table at ``path.pkey_index``,
                    destination QPN from the slice, PSN from the descriptor
Extension headers   RETH, ImmDt or IETH, AETH, AtomicETH and AtomicAckETH as
                    the opcode requires (AtomicAckETH carries ``swap_add``).
                    ImmDt sends byte 0 of ``imm`` first
==================  ==========================================================

Table indices use their low bits (four bits for 16 entries). The IPv4 header
checksum is summed from the fields during the header build and folded while
the first beat passes the shifter, so it never waits on the payload.

2.3 Assembly and ICRC
---------------------

A fetch queue, written when a descriptor is taken, pulls each packet's payload
beats from its lane into a four-beat staging queue. The assembler starts a
frame by the rule of section 2.4 and then produces one beat per cycle. Payload beats are
shifted into place behind the header by a two-stage shifter, bytes past
``pay_len`` are zeroed to form the pad, and the header bytes are merged in.

The ICRC sees the same beats with the masked view applied: every byte before
the IP header except the last four is zero, those four are ones, and the IPv4
TOS, TTL and checksum (or the IPv6 traffic class, flow label and hop limit),
the UDP checksum and BTH byte 4 are forced to ones. The CRC register starts at
zero, which is equivalent to the usual all-ones start over eight bytes of ones.
The data waits four stages beside the CRC, and the ICRC is placed least
significant byte first. Because every header length is 2 modulo 4, the ICRC
spills two bytes into an extra beat when it starts at byte 62.

The whole assembly pipeline moves on the registered ready of the output skid
buffer, so ``m_axis_tx_tready`` reaches no wide enable. From an idle unit the
first beat of a frame leaves 15 cycles after its descriptor is offered.

2.4 Frames without gaps
-----------------------

The MAC has no underrun recovery, so ``m_axis_tx_tvalid`` must stay high
from the first beat of a frame to its last. A frame therefore starts only when
its header is built, the first three of its payload beats (or all of them, if
fewer) are staged, and either every payload beat is staged or the lane
promises the rest at one beat per cycle. Each payload lane gives that promise
on a signal of its own.

======================  ===========  ==============================================
Signal                  Lane         Driven by
======================  ===========  ==============================================
``tx_rtx_data_whole``   1            Retransmission lane of ``nr_req``
``tx_rsp_data_whole``   2            Response lane of ``nr_rdat``
``tx_req_data_whole``   3            Request lane of ``nr_req`` (TX payload buffer)
======================  ===========  ==============================================

A lane raises its signal only while every remaining beat of the packet at
the head of its data port is held in the lane's buffer and the lane will
present ``data_valid`` in every cycle in which ``data_ready`` is high, until
that packet's last beat has been taken. The signal stays high until then. A
lane whose buffer shares one RAM port between writes and reads must give the
reads priority while such a packet is being taken, because ``nr_pkt`` keeps
``data_ready`` high for the whole packet unless the MAC itself stalls. The
staged beats cover the one-cycle latency of the staging queue, so a lane that
keeps the promise never leaves the assembler without a beat.
``lane_kept_pace`` names the lane that breaks it, a few cycles before the gap
would reach the MAC, and ``tvalid_held_in_frame`` checks the MAC port itself.

2.5 Rates
---------

The header build takes one descriptor per cycle while fewer than two
packets wait for the assembler and no more than eight beats are owed. A
header is ready five cycles after its descriptor is taken, and the next
descriptor is taken one cycle after the assembler starts a frame. With two
packets waiting, the header build therefore sustains one frame every three
cycles, and frames of three or more beats follow each other without a gap.
The rates needed by the performance targets of the requirements are compared
with it below. They are derived from the pipeline above and have not been
measured.

==========================================  =====================  ====================
Case                                        Frames needed          Unit rate
==========================================  =====================  ====================
64-byte RDMA Writes, one packet every 3     One 3-beat frame       One frame every 3
cycles                                      every 3 cycles         cycles, no slack
RDMA Write at PMTU 4096                     One 65-beat frame      One beat per cycle,
                                            every 65 cycles        frames back to back
ACKs and one-beat frames                    Not specified          One every 3 cycles
==========================================  =====================  ====================

The first row has no slack: one extra cycle of header latency, or a slice
operation on the path slice RAM in the cycle of a lookup, costs a cycle of the
three.

3. Receive path
===============

3.1 Parse and filters
---------------------

``s_axis_rx_tready`` is a flop that goes high one cycle after reset and stays
high. It and ``m_axis_tx_tvalid`` are also gated by the synchronized reset,
a flop, so both are low from the first clock edge with ``rst_n`` low, and the
first frame beat
can be taken at the fourth clock edge after ``rst_n`` rises. The first beat gives the layout (tag, EtherType) and the IP length, from
which the end of the packet is known before its last beat. The header is
parsed from the first two beats over three stages. Each frame leaves three
records, in frame order: the parsed header, the end-of-frame result (bad
frame flag, truncation, ICRC) and the placement of its payload. The commit
stage joins them.

The checks are applied in the following order, and the first that fails
names the drop counter.

===  =====================  ==================================================
No.  Check                  Failing case
===  =====================  ==================================================
1    Bad frame              ``tuser`` on the last beat
2    Destination MAC        Not ``csr.local_mac``
3    RoCE v2 over IP        EtherType not IPv4/IPv6 (one optional tag), IPv4
                            version/IHL not 0x45, fragment, protocol not UDP,
                            IPv6 next header not UDP
4    Length                 Frame shorter than the IP length, UDP length not
                            matching, payload negative or over 4,096 bytes,
                            frame over 127 beats
5    IPv4 checksum          Header sum not 0xFFFF
6    Destination IP         No valid GID entry equal to it (IPv4 compared in
                            mapped form)
7    UDP port               Not 4791
8    BTH                    TVer not 0, or an opcode outside the RC set
9    ICRC                   CRC over the masked frame and ICRC not the residue
10   Space                  A buffer row was still in use (section 4)
11   Descriptor queue       A request without payload, or an answer outside
                            the answer area, finds its share full
                            (section 3.3)
===  =====================  ==================================================

Bytes after the IP length (Ethernet padding) are ignored. The UDP source port
and checksum are not checked.

3.2 Descriptor
--------------

A descriptor is written only after the frame's rows are in the RAM and every
check has passed. It carries the BTH fields, the extension fields decoded by
opcode (``va``, ``rkey`` and ``dma_len`` from RETH, ``va``, ``rkey``,
``swap_add`` and ``compare`` from AtomicETH, ``syndrome`` and ``msn`` from
AETH, the AtomicAckETH value in ``swap_add``, ImmDt or IETH in ``imm`` with
the first byte received in byte 0), the
source IP in mapped form for IPv4, ``ipv6``, the matched GID index,
``rxb_addr`` and ``pay_len`` (without pad and ICRC). Bit 17 of ``rxb_addr``
is set for a frame stored in the answer area (section 4.2). Consumers treat
``rxb_addr`` as an opaque address and may add offsets to it, which never
reach bit 17.

3.3 Descriptor queues
---------------------

Descriptors wait for ``nr_ctx`` in two queues. Answers to the engine's own
requests (RDMA Read responses, Acknowledge and Atomic Acknowledge, opcodes
0x0D to 0x12) leave on ``rx_answer``, and every other frame on
``rx_request``. Each queue keeps frame order, and neither waits on the
other, so an answer never waits behind a request that ``nr_ctx`` cannot
take.

A frame with payload holds at least one 128-byte row from its commit until a
consumer frees the row, and that is always after its descriptor has left its
queue. The request queue therefore has one entry per shared row, and a
request with payload is dropped only when the shared rows have no room for it
(check 10), never for the queue, however long ``rx_request_ready`` stays low.
Requests without payload (Read requests and atomics) get a share of their
own on top, a quarter of the shared row count.

The answer queue has one entry per row of the answer area (section 4.2), so
an answer stored there always finds an entry. Every other answer (ACKs,
atomic acknowledges and Read responses stored in the shared rows) counts
against a share on top, as large as the request share and the area row count
together. A frame that finds its share taken is dropped with check 11. One
share serves both kinds of answer, because shares of 128 for answers without
payload and 64 for Read responses, counted apart, dropped 396 answers with
check 11 in the runs of section 8 where the single share dropped 191. The
sizes are given in the following table.

==========================  =========================  =========================
Build                       Request queue              Answer queue
                            (rows + share = depth)     (area rows + share = depth)
==========================  =========================  =========================
Shipped (64 KB shared)      512 + 128 = 640            64 + 192 = 256
Reduced (8 KB shared)       64 + 16 = 80               64 + 80 = 144
==========================  =========================  =========================

Every answer written into the answer queue also advances
``answers_stored``, a free-running 16-bit count registered in ``nr_pkt``.
``nr_rtx`` holds an ACK expiry until as many answers have left the path
behind this queue, and ``nr_top`` adds one register on the way, so the count
reaches ``nr_rtx`` two cycles after the write.

A share is counted when a descriptor is written and when ``nr_ctx`` takes
one that belongs to it. The assertions ``payload_never_refused`` and
``area_never_refused`` check that a request with payload, and an answer in
the answer area, which passed every other check always find an entry.

Each descriptor is 563 bits, so the shipped request queue is a 640 by 563
RAM (about 44 KB) behind ``nr_ram_1r1w``, which the ASAP7 build tiles with
45 ``fakeregfile_128x64`` macros, and the answer queue takes 18 more. A
three-entry prefetch queue of flops sits between each RAM and its port. It
covers the RAM read latency, so a queue takes and gives one descriptor per
cycle. A descriptor that finds the RAM empty and no RAM read in flight is
written into the prefetch queue directly, so it reaches its port in the cycle
after its commit whenever the queue is short.

4. RX buffer
============

4.1 Shared rows
---------------

The shared rows hold ``Cfg.rxbuf_bytes`` in rows of 128 bytes (two beats),
behind one ``nr_ram_sp``. Payload is realigned to byte 0 of a beat and
written from the start of a row, so ``rxb_addr`` is always a multiple of 128
and a row never holds two packets. A use map holds one bit per row.

Rows are taken in order from a head pointer. Each row is checked in the map as
it is taken, and a frame that meets a row in use fails with the space reason.
Between frames the head steps over rows in use, one per cycle. A dropped frame
releases the rows it took. ``rxb_free`` releases ``ceil(len / 128)`` rows
from ``addr``, which must be a stored packet's ``rxb_addr``. Each free port
has a two-entry queue, so it is ready again at once. Releases from the commit
stage go first, and the three ports share the rest in turn, one release per
cycle.

4.2 Answer area
---------------

The answer area holds ``Cfg.rx_answer_bytes`` (8 KB, 64 rows, in both
builds) in a second ``nr_ram_sp``, with a head pointer and use map bits of
its own. It is not taken from the shared rows. An answer whose whole frame
fits in the run of free rows at the area head is stored in the area, and
every other answer and every request is stored in the shared rows as in
section 4.1. The choice is made at the frame's first row, from the row count
given by the IP length and a registered count of the free rows from the area
head, less the row the area took in the cycle before. Rows released in the
cycle before are counted one cycle later. An answer in the area therefore
takes only free rows and never fails for space (assertion
``area_claim_free``), and a request never takes an area row (assertion
``area_only_answers``). Between frames the area head steps over rows in use,
and a frame wraps from the last area row to the first.

The area is added to the shared rows rather than taken from them, because
with host reads of 480 cycles ``perf_write_4k`` needs all 64 KB for
requests and ``perf_read_64k`` needs all 64 KB for answers.

In ``rxb_addr`` the shared rows occupy bits 15:7 and the area rows bits 12:7
with bit 17 set. Bit 16 stays clear for the carry of a consumer's offset past
the end of the shared rows. Releases and reads decode the region from bit 17,
and a span wraps within its own region. 8 KB holds two answer frames at PMTU
4096 or eight at PMTU 1024. In the ASAP7 build the area RAM is tiled with 37
``fakeram7_64x28`` macros, the smallest footprint for 64 rows of 1,024 bits.

4.3 Room for answers
--------------------

The peer's requests can fill the shared rows and the request queue, but they
never take an area row or an answer queue entry. An answer with payload is
therefore dropped for room only when the answer area is too full for it,
which only the engine's own earlier answers can make it, and the shared rows
are full as well. An answer without payload is dropped only when the answer
share is full of answers that ``nr_ctx`` has not taken. Area rows are freed
when ``nr_rtx`` has placed a Read response, which depends on the host taking
the writes and not on the peer's requests, because ``nr_ctx`` takes answers
on their own port (nr_ctx datasheet, section 2.1). The answers in flight are
bounded by the engine's own outstanding Reads and atomics. A resend of a
Read therefore finds the area holding only answers of the engine's own that
still wait for placement.

4.4 RAM access
--------------

A read returns ``ceil((addr % 64 + len) / 64)`` beats as stored, with
``last`` on the final one. A read request is taken one cycle after the
previous request has issued its last row read.

The two RAMs share one access per cycle, so the rates are those of a single
RAM. The RAM accesses per cycle are as follows.

====================  =========================  ==============================
Access                Rate needed                Rule
====================  =========================  ==============================
Row write             One per two payload beats  Taken every cycle once two
                      (one per frame for frames  rows are queued, otherwise in
                      with under 65 bytes)       turn with reads
Row read              One per two read beats     In turn with writes
====================  =========================  ==============================

The write queue holds three rows and cannot overflow, because writes take
every cycle at two queued rows. Reads therefore stall only while frames with
small payloads arrive at more than one row every two cycles.

5. Path slice
=============

The slice RAM holds, per slot, the path line (without its reserved bits), the
destination QPN, the local QPN and the migration flag, 313 bits in all. FILL
writes the entry. MODIFY with ``ATTR_AV`` replaces the whole path line,
``ATTR_PKEY_INDEX`` and ``ATTR_TIMEOUT`` replace their fields,
``ATTR_DEST_QPN`` the destination QPN, and ``ATTR_PATH_MIG_STATE`` the
migration flag. A MODIFY of individual fields reads the entry and writes the
merge in the next cycle, because the macro has no write mask. A move to Reset
writes zeros. READ returns the path line and ``attr.dest_qpn`` one cycle after
the RAM read, with every other bit zero. FREE needs no access. Operations wait
in a two-entry queue, whose registered ready is ``slice_req_ready``.

The slice RAM takes one transmit lookup per packet and one or two accesses per
slice operation. A slice operation takes priority, so a transmit lookup
stalls for one cycle (two for a MODIFY) when they meet. The engine then
leaves the next cycle to transmit lookups, so slice operations use at most
two cycles in three and a run of them cannot hold transmission off.

6. Tables
=========

Each 32-bit write through ``tbl_wr`` lands at ``addr`` minus the table base.
The layouts are as follows.

====================  =================================================  ==========
Table                 Entry                                              Reset
====================  =================================================  ==========
``REG_GID_TABLE``     32 bytes per entry, ``Cfg.num_gids`` entries.      Invalid
                      Words 0 to 3 hold the GID, byte 0 (first on the
                      wire) in bits 7:0 of word 0. Bit 0 of word 4 is
                      the valid flag.
``REG_PKEY_TABLE``    One word per entry, P_Key in bits 15:0,            Zero
                      ``Cfg.num_pkeys`` entries
====================  =================================================  ==========

7. Counters
===========

The ``counters`` port carries the following 32-bit counters, which wrap.

======  ======================================================================
Index   Count
======  ======================================================================
0       Frames sent
1       Frames sent from the ACK/NAK lane
2       Frames sent from the retransmission lane
3       Frames received
4       Descriptors written (good packets)
5-15    Drops for checks 1 to 11 of section 3.1, in that order. Counter 14
        counts frames of either kind that found no room in their rows
        (section 4). Counter 15 counts requests without payload and answers
        outside the answer area that found their share full (section 3.3).
        Neither counter tells requests from answers.
======  ======================================================================

8. Verification
===============

A loopback testbench that is not kept was run (Verilator 5.052, assertions on). It
programs the tables and eight slots (IPv4 and IPv6, tagged and untagged),
checks READ and MODIFY on the slice bus (also while the lanes are busy), and
sends random packets of every RC opcode on all four lanes with MAC
backpressure. Every transmitted frame is
compared byte by byte with frames packed by the testbench from the
descriptor, path and tables. Frames are looped back with planned faults
(flipped payload bit, ``tuser``, a destination GID marked invalid), and
every descriptor, every payload (whole and a random sub-range through
``rxb_rd``) and every drop counter is checked. Frames were written to a file,
and their IPv4 checksums and ICRCs were checked with Python's ``zlib`` and
with scapy's RoCE layer.

The results were as follows. The bench does not contain the descriptor
queue of section 3.3, which is run at the top level only.

==========================================  ==================================
Run                                         Result
==========================================  ==================================
Five seeds, shipped configuration           700 frames each, all checks pass
Two seeds, reduced configuration            Pass, including space drops
ICRC and checksum (zlib and scapy)          3,500 frames, no mismatch
40 back-to-back 4 KB packets                2,614 beats in 2,614 cycles
200 one-beat frames back to back at RX      Pass, with descriptor-queue drops
Same, every frame with payload              Pass, header queue peak 7 of 8
Reset in mid-frame, then a full run         Ports quiet in reset, pass after
==========================================  ==================================

The same frames were read by tshark 4.4. With its two payload heuristics
for Send data turned off (RPC-over-RDMA and Ethernet over IB), no frame of
three seeds was malformed. With the defaults, tshark takes some random Send
payloads of one to six bytes for those protocols and reports them malformed,
so the top-level pcap check needs the same two options. tshark also warns
that a zero UDP checksum is illegal over IPv6.

A fault placed on purpose in the ICRC mask (BTH byte 5 instead of byte 4)
made the testbench and both Python checks fail on every frame.

Lint with ``verilator -Wall`` and slang is clean for both configurations. Yosys reads the unit with no latch or
combinational loop.

Inside ``nr_top``, the start rule of section 2.4 and the reset gating are
run by the top-level tests, among them ``reset_idle``,
``reset_mid_traffic``, ``dr02_credit_wake_race`` and ``loss_random``, which
pass in the suite with ``lane_kept_pace`` and ``tvalid_held_in_frame`` on.

The answer area and the two descriptor queues were run in ``nr_top`` in
the top-level tests below (``make test TEST=name SEED=n`` with the suite
plusargs, seed 1 unless stated). Every run passes its own checks and the
packet check unless stated.

==========================================  =======================================
Test                                        Result
==========================================  =======================================
``send_basic``, ``read_basic``,             Pass
``loss_random`` seeds 1 to 4,
``backpressure``, ``packet_filters``,
``ack_past_room_drop``,
``read_replay_room_drop``,
``atomic_replay_room_drop``,
``unkind_host_timing``,
``rnr_record_starvation``
``rx_room_host_timing`` seeds 1, 2 and 5    Pass
``rx_room_lost_answers`` seeds 1, 8 and 13  Pass
``backpressure@asap7`` (``top_asap7``)      Pass
``perf_read_64k``                           93.86 % of bus capacity, as before
``perf_write_4k``                           67.71 % of bus capacity, as before
``perf_small_writes``                       7.10 cycles per packet, as before
``rx_room_read_resend`` seeds 1 to 3        Fail, a QP of engine a in
                                            RETRY_EXC_ERR (below)
==========================================  =======================================

Receive drops for room are counted by frame kind with the testbench probe
``nr_tb_drops`` (``+drop_probe``), which prints at the end of a run how many
frames each engine dropped with checks 10 and 11 and how many of them were
answers to its own requests. ``+drop_probe_qpn=n`` prints every drop of a
frame toward QPN n. The runs below give the drops with the answer area and
the two queues, and on the same tree without them (one buffer and one queue
for both kinds), in the form frames (answers among them).

==================================  ======  ===============  ===============  ===============  ===============
Test                                Engine  Check 10         Check 10         Check 11         Check 11
                                            before           after            before           after
==================================  ======  ===============  ===============  ===============  ===============
``rx_room_host_timing``             a       25 (12)          0                0                0
``rx_room_host_timing``             b       824 (129)        305 (31)         55 (53)          0
``rx_room_host_timing`` seed 2      a       179 (0)          227 (0)          0                0
``rx_room_host_timing`` seed 2      b       0                0                0                101 (101)
``rx_room_host_timing`` seed 5      a       307 (36)         0                93 (93)          0
``rx_room_host_timing`` seed 5      b       209 (83)         111 (10)         1 (1)            0
``rx_room_lost_answers``            a       428 (9)          96 (0)           0                0
``rx_room_lost_answers``            b       696 (125)        295 (6)          45 (44)          0
``rx_room_lost_answers`` seed 8     a       192 (139)        50 (16)          0                0
``rx_room_lost_answers`` seed 8     b       324 (30)         0                0                0
``rx_room_lost_answers`` seed 13    a       88 (39)          59 (43)          0                90 (90)
``rx_room_lost_answers`` seed 13    b       332 (8)          1 (0)            0                0
==================================  ======  ===============  ===============  ===============  ===============

Over these runs the answers dropped for room fell from 801 to 297.
``unkind_host_timing`` dropped no frame for room with the answer area (not
run without it). Every
answer dropped with check 10 was a Read response that found the answer area
without a run long enough for it and the shared rows without room at their
head. In ``rx_room_host_timing``, engine b, the row probe
(``+row_probe_period=20000``) read at most 315 of the 512 shared rows in use
while 305 frames were dropped for space, so the shared head was held by a
row in use (section 9) rather than the rows being full, and ``nr_rtx`` held
the rows it freed for 1,480 cycles on average and 5,357 at most. Answers
dropped with check 11 rose in two runs (ACKs, and in ``rx_room_host_timing``
seed 2 also 33 Read responses kept in the shared rows). There the answer
queue held more than 192 answers outside the area, which ``nr_ctx`` and
``nr_rtx`` had not taken (inferred, what held them was not probed).

``rx_room_read_resend`` (twelve pairs, the peer's Sends filling the shared
rows, ACK timeout 2,048 cycles) still ends a QP of engine a in RETRY_EXC_ERR
in both of its forms. With the peer's Sends paced and host writes of engine
a after 8,000 cycles (seeds 1, 3 and 5, the suite's default plusargs),
engine a places at most about 8 bytes a cycle, the answer area fills with
its own answers waiting for placement, and the first response of the Read
is dropped for space on every resend. With the peer's Sends unpaced and
host writes after 1,100 cycles (seed 2 with ``+room_pace_code=0
+room_sends=60 +room_send_bytes=16384 +room_write_latency=1100``), the
Reads of engine b wait for a host read channel shared with the gather and
the resends of its own Sends, and copies of a Read can cut it and move it
to the back of the ``nr_rdat`` pool (``nr_rdat`` datasheet, section 7), so
the Read is answered too late.

9. Limits
=========

* ``m_axis_tx_tvalid`` stays high through a frame only while its lane keeps
  the promise of section 2.4. The request and retransmission lanes of
  ``nr_req`` keep it, because they offer a packet only once its payload is in
  the TX payload buffer and their reads go ahead of writes. The response
  lane of ``nr_rdat`` keeps it because it offers a read response only once
  all its rows are written and its row reads take the buffer port ahead of
  the packer (``nr_rdat`` datasheet, section 3.5).
* A copy of the design with separate answer rings in ``nr_pkt`` stopped
  ``unkind_host_timing`` seed 3 (``+mem_write_latency=1500``) on the
  ``nr_rdat`` assertion ``patch_unsent`` (a rewrite of a pool entry already
  sent) at about cycle 199,155, on a tree older than this one. The drop
  pattern of that copy brings out a fault of ``nr_rdat`` whose cause was not
  found, and whether it remains in this tree is not known.
* A row held for a long time blocks the head when it comes round, and frames
  with payload are dropped for space until the head steps past it. This
  holds in the shared rows and in the answer area alike.
* The answer area keeps the peer's requests from taking room from answers,
  but it does not make answer drops impossible. A Read response is still
  dropped when the engine's own answers that wait for ``nr_rtx`` fill the
  area and the shared rows have no room at their head, and an answer
  outside the area when the answer share is full (section 8).
* IPv4 options, IPv6 extension headers and fragments are not accepted.
* Frames are not padded to the Ethernet minimum. The MAC pads them.
