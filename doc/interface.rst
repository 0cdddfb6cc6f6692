==========================================
Nanning-RDMA Interface Specification
==========================================

1. Design
=========

Nanning-RDMA is the RoCE v2 reliable-connection (RC) transport engine of a
200 Gb/s NIC. It sits between a 200G Ethernet MAC and the PCIe host fabric,
serves 65,536 queue pairs with 2,048 contexts cached on chip, and recovers
from loss with go-back-N retransmission driven by hardware timers. Software
talks to it through an AXI4-Lite register port and through work queues,
completion queues and context images in host memory, which the engine reads
and writes through an AXI4 master. Frames leave and arrive on two 512-bit
AXI4-Stream ports.

The block has one clock (``clk``, 400 MHz) and one asynchronous active-low
reset (``rst_n``). Every port is synchronous to ``clk``. Sizes in this document
are those of the shipped build (``NR_CFG_DEFAULT``).

2. Ports
========

2.1 Port list
-------------

The top level ``nr_top`` has the following ports.

============================  ======  =====================  ==================================================
Port group                    Dir     Width                  Use
============================  ======  =====================  ==================================================
``clk``                       in      1                      Clock, 400 MHz
``rst_n``                     in      1                      Asynchronous reset, active low
``s_axil_*``                  slave   32-bit data, 20-bit    Registers, command mailbox, doorbells, tables
                                      address
``m_axi_*``                   master  512-bit data, 64-bit   Host memory (contexts, page tables, WQEs, payload,
                                      address, 6-bit ID      CQEs, atomics)
``m_axis_tx_*``               master  512-bit ``tdata``,     Frames to the MAC without FCS
                                      ``tkeep``, ``tlast``
``s_axis_rx_*``               slave   512-bit ``tdata``,     Frames from the MAC, FCS checked and removed
                                      ``tkeep``, ``tlast``,
                                      ``tuser``
``msix_*``                    master  ``msix_vector`` 11     MSI-X event requests (valid/ready)
============================  ======  =====================  ==================================================

2.2 Port rules
--------------

The AXI4-Lite port accepts 32-bit accesses only. Writes with a partial
``WSTRB`` are performed as full-word writes. An access to an address that
holds no register completes with ``OKAY`` and reads zero.

The AXI4 master issues INCR bursts of 64-byte beats (``AxSIZE`` 6) that never
cross a 4 KB boundary. Unaligned writes use ``WSTRB``. Reads may be issued on
up to 64 IDs with up to 48 KB of read data outstanding. Order is relied upon
only between transactions of the same ID. Gather reads are issued no faster than the R
channel can return them at one beat a cycle, with one 4 KB read of slack,
and gather and Read-response reads wait from a go-back restart until its
first read is issued, for at most 64 cycles. The restart reads of a QP stay
on one ID, so the sequence-error NAK bound assumes a slave that returns up
to one R beat a cycle. Atomics use ``AWATOP``:
``AtomicCompare`` (``6'b110001``) for compare-and-swap and ``AtomicLoad`` ADD
little-endian (``6'b100000``) for fetch-and-add, always 8 bytes on an 8-byte
aligned address. The original value returns on the R channel with the
transaction's ID. ``BRESP`` or ``RRESP`` other than ``OKAY`` is counted and
completes the owning work request with an error (section 10).

On both streams ``tdata[7:0]`` is the first byte on the wire, ``tkeep`` is
contiguous from bit 0, and every beat but the last is full. The transmit port
holds ``m_axis_tx_tvalid`` from the first beat of a frame to ``tlast``, so a
frame is started only when all of its bytes are on chip. The receive port
keeps ``s_axis_rx_tready`` high after reset. A frame that cannot be stored is
dropped whole and counted. Answers to the engine's own requests (RDMA Read
responses, Acknowledge and Atomic Acknowledge) have an 8 KB answer area of the
receive buffer and a descriptor queue of their own, which the peer's requests
never take. An answer is therefore dropped for room only while the engine's
own earlier answers fill that area and the shared buffer has no room for it,
or, without payload, while the answer share of its queue is full, and
retransmission recovers it.
``s_axis_rx_tuser`` on the last beat marks a bad frame, which is dropped and
counted.

2.3 Reset
---------

While ``rst_n`` is low, and until the logic behind a port has left reset, that
port accepts no transfer: every ``ready`` output is low and no ``valid``
output is high, whatever the initial state of the registers. Outputs reach
these values as soon as ``rst_n`` falls. ``rst_n`` is synchronized inside the
block by two flops, so its release is seen on the following clock edges.

The edges in the table below are the rising edges of ``clk`` after ``rst_n``
rises, counted from 1.

=====  ==================================================================
Edge   Event
=====  ==================================================================
1      First synchronizer flop set
2      Internal reset released
3      Every ``ready`` output that is high when idle rises after this edge
4      First edge at which any port can transfer
=====  ==================================================================

A transfer whose ``valid`` is high at edge 4, or at any later edge while the
port is idle, is accepted at that edge. This holds on every port and for
each AXI4-Lite channel on its own, so a write address and its write data
offered together before edge 4 are both taken at edge 4. A master port of
the block raises no ``valid`` before edge 4. ``s_axis_rx_tready`` is high from
edge 4 on.

A simulation that starts with ``rst_n`` already low gives the registers no
reset edge, so a register may keep its initial value until the first rising
edge of ``clk``. The port handshakes of ``s_axil_*``, ``s_axis_rx_*``,
``m_axis_tx_*`` and ``msix_*`` are gated by the synchronized reset, itself a
flop, so they are quiet from the first rising edge of ``clk`` with ``rst_n``
low, and may show their initial values before it. ``m_axi_*`` and the
internal handshakes are checked from the second rising edge of ``clk`` with
``rst_n`` low.

Reset clears every register, table, counter, queue, cached context and key
table entry. Host memory is not touched. A reset in the middle of traffic
abandons every transaction in flight on every port: the host memory model and
the MAC must be reset with the block, because an AXI response or a partly sent
frame that crosses the reset has no owner afterwards. Software must reload
the registers, tables, CQs and memory keys, and recreate or reload the QPs,
after a reset.

3. Registers
============

3.1 Register map
----------------

The registers are listed below. Addresses are byte offsets. Fields not named
read as zero and are ignored on write.

================  ==========================  ====  ====================================================
Offset            Name                        Acc   Contents
================  ==========================  ====  ====================================================
``0x00000``       ``ID``                      RO    ``0x4e520001``
``0x00004``       ``CAPS``                    RO    [15:0] log2 of QP count, [31:16] cached slots / 16
``0x00008``       ``CTRL``                    RW    Reserved, reads the value written
``0x0000c``       ``STATUS``                  RW1C  [0] command queue overflow
``0x00010``       ``CTX_BASE_LO``             RW    Host address of the context images, bits 31:0
``0x00014``       ``CTX_BASE_HI``             RW    Bits 63:32
``0x00018``       ``ACKREQ_PERIOD``           RW    [15:0] AckReq on every Nth packet of a message,
                                                    0 for the last packet only
``0x0001c``       ``ACK_TICK``                RW    Cycles per tick of the ACK timeout wheel
``0x00020``       ``RNR_TICK``                RW    Cycles per tick of the RNR backoff wheel
``0x00024``       ``PACE_TICK``               RW    Cycles per pacing calendar bucket
``0x00028``       ``LOCAL_MAC_LO``            RW    Bytes 2 to 5 of the station MAC (byte 5 in [7:0])
``0x0002c``       ``LOCAL_MAC_HI``            RW    [15:0] bytes 0 and 1 (byte 0 in [15:8])
``0x00030``       ``EVENT_VECTOR``            RW    [10:0] MSI-X vector of async events
``0x00034``       ``EVENT``                   RO    Read pops the event FIFO: [31] valid, [27:24] type,
                                                    [23:0] QPN or CQN
``0x00038``       ``EVENT_COUNT``             RO    Events waiting in the FIFO
``0x00100``       ``MAILBOX[0..31]``          RW    Command arguments
``0x00180``       ``CMD_SUBMIT``              WO    [7:0] opcode, [15:8] token. Queues the command
``0x00184``       ``CMD_RESULT``              RO    Read pops a result: [31] valid, [23:16] status,
                                                    [15:8] token, [7:0] opcode
``0x00188``       ``CMD_FREE``                RO    Free entries in the command queue
``0x00400``       ``QUERY_DATA[0..63]``       RO    256-byte context image of the last QUERY_QP
``0x01000``       ``SQ_DOORBELL``             WO    [31:16] producer index, [15:0] QPN
``0x01004``       ``RQ_DOORBELL``             WO    [31:16] producer index, [15:0] QPN
``0x01008``       ``CQ_DOORBELL``             WO    [31] arm, [25:16] CQN, [15:0] consumer index
``0x02000``       ``GID_TABLE``               WO    16 entries of 32 bytes (section 7.1)
``0x02400``       ``PKEY_TABLE``              WO    16 words, [15:0] P_Key
``0x02800``       ``ACK_TIMER_TABLE``         WO    32 words, ACK timeout per code in ACK ticks
``0x02880``       ``RNR_TIMER_TABLE``         WO    32 words, RNR delay per code in RNR ticks
``0x02900``       ``SL_QUANTUM``              WO    16 words, bytes per round for each SL
``0x02a00``       ``RATE_TABLE``              WO    64 words, cycles per 64 bytes for each static rate
                                                    code, 0 for no pacing
``0x03000``       ``COUNTERS[0..63]``         RO    Statistics counters (section 11)
================  ==========================  ====  ====================================================

The C header ``sw/nr_regs.h`` carries the same map, the mailbox layouts and
the host memory structures.

3.2 Doorbells
-------------

A doorbell write never stalls the register port beyond the queue ahead of it
and is never dropped. An SQ doorbell gives the new producer index of the QP's
send queue. Indexes count WQEs modulo 2^16, and the queue holds the WQEs from
the fetch index up to the producer index. Doorbells of one QP may coalesce,
so only the last producer index written matters. A doorbell for a QP that is
not in RTS is kept and acted on when the QP reaches RTS. An RQ doorbell is
ordered with the packets of its QP that arrive after the register write. A CQ
doorbell updates the consumer index of the CQ and, with bit 31 set, arms the
CQ for one event.

3.3 Counters
------------

Counters are 32 bits, wrap, and are cleared only by reset. Their index ranges
are assigned per unit.

==========  =========  ===========================================================
Index       Unit       Contents
==========  =========  ===========================================================
0 to 15     nr_pkt     Receive drops by reason, frames sent and received
16 to 23    nr_ctx     Drops at lookup, misses, writebacks, deferred doorbells
24 to 31    nr_rsp     NAKs sent by kind, duplicates, RNR NAKs
32 to 39    nr_rtx     Retries, RNR NAKs received, implicit NAKs, timeouts
40 to 43    nr_cq      CQEs accepted for writing, overruns, MSI-X requests, CQEs dropped
44 to 47    nr_dma     Read and write error responses, AR and AW bursts issued
48 to 51    nr_mpt     Translation misses, key errors
52          nr_cmd     Async events dropped at a full event FIFO
==========  =========  ===========================================================

The counter assignment within each range is given in the unit documents.

4. Commands
===========

4.1 Mailbox
-----------

A command is issued by writing its arguments to ``MAILBOX`` and its opcode and
a token to ``CMD_SUBMIT``. The write copies the mailbox into the 8-entry
command queue, so software can fill the mailbox for the next command at once.
``CMD_FREE`` tells how many commands can be submitted. A submit to a full queue
is ignored and sets ``STATUS[0]``. Commands execute one at a time in submission
order. When a command finishes, its result is queued for ``CMD_RESULT`` and an
async event ``CMD_DONE`` is raised. A command starts only while the result
queue has room, so results are never lost. After a reset the engine clears
its table of existing QPs, which takes 2,048 cycles, and commands submitted
meanwhile wait in the queue.

The following statuses are returned.

=====  ====================  =================================================================
Code   Name                  Meaning
=====  ====================  =================================================================
0      ``OK``                Done
1      ``BAD_OPCODE``        Unknown opcode
2      ``BAD_STATE``         Transition not allowed, or current state differs from CUR_STATE
3      ``BAD_MASK``          A required attribute is missing or a forbidden one is present
4      ``BAD_PARAM``         An argument is out of range (QPN 0 or 1 or above 65,535, and the
                             ranges given in sections 4.2 and 4.3)
5      ``BUSY``              The QP's cache set has no way free of in-flight work. Retry later
6      ``BAD_RESOURCE``      The QP, CQ or key does not exist, or already exists on create
7      ``HOST_ERROR``        A host memory access of the command got an error response, or the
                             QP's context image could not be read from host memory
=====  ====================  =================================================================

A command that fails changes nothing, except that a ``MODIFY_QP`` whose
alternate path write fails leaves the QP without an alternate path loaded
(section 4.3).

4.2 Arguments
-------------

Arguments are 32-bit mailbox words. Addresses take two words, low word first.

``NOP`` (0) does nothing and returns ``OK``.

``CREATE_QP`` (1) creates a QP in Reset. Word 0 is the QPN, word 1 the PD,
word 2 the send CQ in [15:0] and receive CQ in [31:16]. Word 3 holds the SQ
log2 depth in [3:0], SQ log2 stride in 64-byte units in [7:4], RQ log2 depth
in [11:8], RQ log2 stride in [15:12], and in [16] the flag that signals every
send WR. Words 4 and 5 are the SQ base, words 6 and 7 the RQ base. The SQ
stride must hold 48 bytes plus 16 per SGE (64 bytes for one SGE, 512 bytes
for 16), and the RQ stride 16 bytes plus 16 per SGE. A log2 stride above 3
or a CQN of 1,024 or more returns ``BAD_PARAM``. The engine then checks, in
this order, that the QP does not exist (``BAD_RESOURCE``), that the send CQ
and then the receive CQ exist (``BAD_RESOURCE``), clears the QP's Read/Atomic
ring in host memory (``HOST_ERROR`` when the write gets an error response)
and creates the QP (``BUSY`` when its cache set has no free way). The ring is
cleared before the QP is created, so a failed ``CREATE_QP`` leaves no QP
behind. The QP starts in migration state Migrated. Destroying a CQ does not check the QPs that name it.

``MODIFY_QP`` (2) changes state and attributes. Word 0 is the QPN and word 1
the attribute mask (section 4.3). Word 2 holds the new state in [7:0], path
MTU code in [15:8], retry count in [19:16], RNR retry count in [23:20],
minimum RNR timer code in [28:24], and in [31:29] the state that
``CUR_STATE`` compares with the QP's state. Word 3 is the destination QPN,
word 4 the SQ PSN, word 5 the RQ PSN. Word 6 holds max_rd_atomic in [7:0],
max_dest_rd_atomic in [15:8], access flags in [23:16] and the path migration
state in [25:24]. Words 7 to 15 are bytes 0 to 35 of the primary path and
words 16 to 24 of the alternate path, in the layout of section 6.4.

``QUERY_QP`` (3) copies the QP's current 256-byte context image into
``QUERY_DATA``. Word 0 is the QPN. Bytes 128 to 191 hold the alternate path
read back from the host image, or zeros when no alternate path is loaded or
the read fails.

``DESTROY_QP`` (4) frees the QP. Word 0 is the QPN. A QP that still has work
in flight returns ``BUSY``, so software moves it to Reset or Error first and
waits for its flush completions.

``CREATE_CQ`` (5) and ``DESTROY_CQ`` (6) take the CQN in word 0. Create also
takes the log2 of the size in CQEs in word 1, the MSI-X vector in word 2 and
the ring base in words 3 and 4. The ring base must be aligned to the ring's
size in bytes (64 times the number of CQEs), and the size is at most 2^15
CQEs. A CQN of 1,024 or more, a log2 size above 15 or a vector above 2,047
returns ``BAD_PARAM``.

``REG_MR`` (7) writes a key table entry. Word 0 is the key, word 1 the PD,
word 2 the access flags in [3:0] and page size code in [9:8], words 3 and 4
the base VA, words 5 and 6 the length in bytes, and words 7 and 8 the page
table base (section 6.5). ``DEREG_MR`` (8) takes the key in word 0. Page size
code 3 returns ``BAD_PARAM``. The key selects its entry modulo the table size
(section 6.6), so no key is out of range.

4.3 QP state transitions
------------------------

``MODIFY_QP`` accepts only the transitions below. Every transition also
accepts ``STATE`` (bit 0), and ``CUR_STATE`` (bit 1) where listed. Bit 5 (port)
is accepted and ignored on every transition, because the engine has one port.
Any other mask bit returns ``BAD_MASK``. A mask without ``STATE`` keeps the
current state and uses the row of that state to itself.

===============  ========================================  =========================================
Transition       Required attributes                       Optional attributes
===============  ========================================  =========================================
Reset to Reset   none                                      none
Reset to Init    PKEY_INDEX, ACCESS_FLAGS                  none
Init to Init     none                                      PKEY_INDEX, ACCESS_FLAGS
Init to RTR      AV, PATH_MTU, DEST_QPN, RQ_PSN,           ALT_PATH, ACCESS_FLAGS, PKEY_INDEX
                 MAX_DEST_RD_ATOMIC, MIN_RNR_TIMER
RTR to RTS       SQ_PSN, MAX_QP_RD_ATOMIC, RETRY_CNT,      CUR_STATE, ALT_PATH, ACCESS_FLAGS,
                 RNR_RETRY, TIMEOUT                        MIN_RNR_TIMER, PATH_MIG_STATE
RTS to RTS       none                                      CUR_STATE, ACCESS_FLAGS, ALT_PATH,
                                                           PATH_MIG_STATE, MIN_RNR_TIMER
RTS to SQD       none                                      none
SQD to SQD       none                                      AV, ALT_PATH, ACCESS_FLAGS, PKEY_INDEX,
                                                           MIN_RNR_TIMER, PATH_MIG_STATE, TIMEOUT,
                                                           RETRY_CNT, RNR_RETRY, MAX_QP_RD_ATOMIC,
                                                           MAX_DEST_RD_ATOMIC
SQD to RTS       none                                      CUR_STATE, ACCESS_FLAGS, ALT_PATH,
                                                           MIN_RNR_TIMER, PATH_MIG_STATE
SQ Error to RTS  none                                      CUR_STATE, ACCESS_FLAGS
any to Reset     none                                      none
any to Error     none                                      none
===============  ========================================  =========================================

``AV`` loads the primary path fields other than the P_Key index and timeout,
which ``PKEY_INDEX`` and ``TIMEOUT`` load from the same words. ``ALT_PATH``
loads the whole alternate path. Depths of 1 to 16 are accepted for
max_rd_atomic and max_dest_rd_atomic, and PMTU codes 1 to 5 (256 to 4096
bytes). Retry and RNR retry counts above 7, a source GID index or P_Key
index of 16 or more, a static rate code of 64 or more and a timeout code of 32
or more return ``BAD_PARAM``, and every field of an alternate path is checked
the same way. ``PATH_MIG_STATE`` accepts Rearm and Armed only when an
alternate path is loaded by the same command or has been loaded since the QP
was created, last moved to Reset or last migrated, and returns ``BAD_PARAM``
otherwise. Migration state code 3
returns ``BAD_PARAM``. Values of other fields are not checked, and bits above
a field's width are ignored.

A ``MODIFY_QP`` is checked in the following order, and the first failure gives
the status: the QPN range (``BAD_PARAM``), the QP's existence
(``BAD_RESOURCE``), a busy cache set (``BUSY``), the transition, including a
state code above 6 (``BAD_STATE``), the mask (``BAD_MASK``), ``CUR_STATE``
(``BAD_STATE``) and the attribute ranges (``BAD_PARAM``). With ``ALT_PATH``,
the alternate path is then written to the host image, and the state and
attributes change only after that write has its response. If the write gets
an error response, the command returns ``HOST_ERROR``, the state and
attributes are unchanged, and the QP has no alternate path loaded, because
the host copy can no longer be trusted.

The transition is checked against one state of the QP. A QP that the engine
has stopped on an error of its own (a WQE read error, a gather read error or
a failed gather translation) is in Error from that moment, also before its
QP error event has been raised. Such a QP accepts only the moves to Reset and
to Error and a mask without ``STATE``. A command that succeeds on it
completes the move to Error in the whole QP, or moves it on to Reset, and
raises the QP error event of that move if it has not been raised yet, so the
event is raised once whether the command or the engine's own handling comes
first.

A move to SQ Error or Error stops new packets for the QP at once, cancels its
timers, and completes every posted send WR, fetched or not, with
``WR_FLUSH_ERR`` in posting order. Receive WRs posted before or after the move
complete with ``WR_FLUSH_ERR`` as well. A move to SQD stops the send queue
at a message boundary. Messages whose first packet the requester had already
built when the move reached it may still leave after the command's result
(up to three were seen, 23 to 109 cycles after it), a paced message in
progress is finished (section 7.3), and no other message starts until the QP
is moved back to RTS. The ``SQ_DRAINED`` event follows when every sent
message is acknowledged. A move to Reset discards the QP's state without
completions. The attributes that ``CREATE_QP`` set are kept (QPN, PD, send
and receive CQs, SQ and RQ bases, log depths and log strides, and the
signal-all flag), and the SQ and RQ indexes start again at 0. The migration
state returns to Migrated and no alternate path is loaded. The other
attributes are loaded again by the moves to Init, RTR and RTS.

5. Work queues and completions
==============================

5.1 Send WQE
------------

A send queue is a ring of WQEs of one stride at the SQ base. WQE *i* is at
``sq_base + (i mod depth) * stride``. A WQE is a sequence of 16-byte segments,
little-endian, as the table below gives.

======  =========  =================================================================
Offset  Segment    Fields (byte offset within the segment)
======  =========  =================================================================
0       control    0 opcode, 1 flags, 2 SGE count, 3 reserved, 4 immediate data
                   (4 bytes in wire order), 8 wr_id (8 bytes)
16      remote     0 remote address (8), 8 rkey (4), 12 reserved
32      atomic     0 swap or add value (8), 8 compare value (8)
48      data       0 address (8), 8 length (4), 12 lkey (4). One per SGE, up to 16
======  =========  =================================================================

The opcodes are Send (0), Send with Immediate (1), RDMA Write (2), RDMA Write
with Immediate (3), RDMA Read (4), Compare and Swap (5) and Fetch and Add (6).
Flag bit 0 asks for a completion, bit 1 sets the solicited event bit (SE) in
the last or only packet of a Send or an RDMA Write with Immediate, and bit 2
is the fence. The remote segment is used by Write, Read and the atomics, the
atomic segment by the atomics only. A Read scatters into its SGEs, an atomic
writes the 8-byte original value to its first SGE. The engine reads the first
64 bytes of a WQE, and the rest only when its SGE count needs it.

A WR with the fence flag, of any opcode, is not sent until every earlier Read
and Atomic of its SQ has completed, which means all their responses have
been received and their data written to host memory. The QP waits as it does
at the Read/Atomic limit and is scheduled again when the last of those
completes. WRs after a fenced WR wait behind it, so the send order of the SQ
is kept. The fence does not wait for earlier Sends or Writes.

5.2 Receive WQE
---------------

A receive WQE has a 16-byte control segment (wr_id in bytes 0 to 7, SGE count
in byte 8) followed by data segments in the send WQE format.

5.3 CQE
-------

A CQE is 64 bytes, written by one 64-byte write.

======  ======  ==============================================================
Offset  Size    Field
======  ======  ==============================================================
0       8       wr_id
8       4       Bytes transferred (receive and Read completions; for a
                Receive Write with Immediate, the length of the Write)
12      4       Immediate data in wire order (valid when flag bit 0 is set)
16      4       Local QPN
20      4       Source QPN (receive completions)
24      2       WQE index
61      1       Opcode (0 Send, 1 Write, 2 Read, 3 Compare and Swap,
                4 Fetch and Add, 128 Receive, 129 Receive Write with
                Immediate)
62      1       Status (section 10)
63      1       Flags: [0] immediate valid, [7] owner
======  ======  ==============================================================

The owner bit is 1 on the first pass through the ring and alternates on each
wrap, so software finds new CQEs without reading a producer index. Send
completions of one QP are written in posting order, and so are its receive
completions, flush completions included. A Send consumes its receive WR at its
first packet. If the Send stops in mid-message, on a move to Error or on an
error of the QP, that WR completes before the receive WRs posted after it,
with ``WR_FLUSH_ERR`` or the status of the placement error that stopped the
Send (section 10). A completion is written
for a signaled WR, for every WR of a QP created with the signal-all flag, and
for every error. A CQE is written only after the write responses of the
payload it completes and of every earlier payload write of its QP. A CQ whose
producer index would pass its consumer index plus its size enters the error
state, raises ``CQ_ERROR``, and drops further CQEs. An armed CQ requests its
MSI-X vector after the write response of the next CQE and is then disarmed.

6. Host memory structures
=========================

6.1 Context image
-----------------

Each QP owns 512 bytes at ``CTX_BASE + QPN * 512``. Bytes 0 to 255 hold the
context, bytes 256 to 511 the responder's Read/Atomic ring. The engine writes
the image when it evicts the QP from the cache and reads it on a miss.
Software must not write an image while its QP exists, and reads it only
through ``QUERY_QP``. The context has four 64-byte lines.

======  ============  ==================================================
Bytes   Line          Writer
======  ============  ==================================================
0       Attributes    Engine
64      Path          Engine
128     Alt. path     ``MODIFY_QP`` with ``ALT_PATH`` only; never written
                      by a writeback
192     Dynamic       Engine
======  ============  ==================================================

6.2 Attribute line
------------------

======  ======  ==============================================================
Offset  Size    Field
======  ======  ==============================================================
0       3       QPN
3       1       State (0 Reset, 1 Init, 2 RTR, 3 RTS, 4 SQD, 5 SQ Error, 6 Error)
4       3       Destination QPN
7       1       Path MTU code
8       3       SQ PSN (next PSN to send)
11      1       [3:0] retry count, [7:4] RNR retry count
12      3       RQ PSN (expected PSN)
15      1       Minimum RNR timer code
16      4       PD
20      2       Send CQ
22      2       Receive CQ
24      8       SQ base
32      8       RQ base
40      1       [3:0] SQ log2 depth, [7:4] SQ log2 stride
41      1       [3:0] RQ log2 depth, [7:4] RQ log2 stride
42      1       Access flags: [0] local write, [1] remote write, [2] remote read,
                [3] remote atomic
43      1       Flags: [0] signal all send WRs
44      1       max_rd_atomic
45      1       max_dest_rd_atomic
46      1       Path migration state (0 Migrated, 1 Rearm, 2 Armed)
======  ======  ==============================================================

6.3 Dynamic line
----------------

======  ======  ==============================================================
Offset  Size    Field
======  ======  ==============================================================
0       2       SQ producer index
2       2       SQ fetch index
4       3       Next PSN
8       3       Oldest unacknowledged PSN
12      2       RQ producer index
14      2       RQ consumer index
16      3       Expected PSN
19      1       Responder flags: [0] NAK sent, [1] Send in progress,
                [2] Write in progress
20      3       MSN
24      4       Bytes placed in the current receive WQE
32      8       Write in progress: next VA
40      4       Write in progress: rkey
44      4       Write in progress: bytes remaining
48      1       Read/Atomic ring head
49      1       Read/Atomic ring tail
50      1       Read/Atomic ring count
======  ======  ==============================================================

6.4 Path line
-------------

The primary and alternate paths have one layout. Byte arrays are in wire
order.

======  ======  ==============================================================
Offset  Size    Field
======  ======  ==============================================================
0       6       Destination MAC
6       2       [11:0] VLAN ID, [14:12] priority, [15] tag present
8       16      DGID
24      4       [19:0] flow label
28      1       Traffic class
29      1       Hop limit
30      1       Source GID index
31      1       [3:0] SL
32      1       Static rate code (index of ``RATE_TABLE``)
33      1       Local ACK timeout code (index of ``ACK_TIMER_TABLE``, 0 for none)
34      2       P_Key index
======  ======  ==============================================================

6.5 Read/Atomic ring
--------------------

The ring has 16 entries of 16 bytes. Each entry records a Read or Atomic that
the responder retired: the first PSN (bytes 0 to 2), flags (byte 3, [0]
atomic, [7] valid), the last PSN (bytes 4 to 6) and, for an atomic, the
original value in host byte order (bytes 8 to 15).

6.6 Memory keys
---------------

A key's bits 31:8 select the key table entry (modulo 4,096) and bits 7:0 are
its variant, which must match the registered key. An entry holds the PD,
access flags, page size (0 for 4 KB, 1 for 2 MB, 2 for 1 GB), base VA, length
and the page table base. The page table is an array of 8-byte physical page
addresses: entry *n* maps page *n* of the region, counted from the base VA
rounded down to the page size. An access is allowed when the key is valid and
its variant matches, the PD equals the QP's PD, the range lies inside
``[base VA, base VA + length)``, and the access flags grant the operation
(remote write for an inbound Write, remote read for an inbound Read, remote
atomic for an atomic, local write for any placement into local memory).
Local reads for a gather need no flag.

7. Tables
=========

7.1 GID table
-------------

Each of the 16 entries is 32 bytes: the GID in wire order in bytes 0 to 15
and a valid flag in bit 0 of byte 16. A GID of the form ``::ffff:a.b.c.d``
selects IPv4 with address ``a.b.c.d``, any other GID selects IPv6. A received
packet is accepted only if its destination address equals a valid entry.

7.2 Timer tables
----------------

``ACK_TIMER_TABLE`` gives, for each ACK timeout code, the timeout in ACK
ticks. ``RNR_TIMER_TABLE`` gives, for each RNR timer code, the delay in RNR
ticks. Software loads the IBA durations (4.096 us times 2^code for the ACK
timeout, and the RNR NAK timer table of the IBA) converted with its tick
lengths. A timer fires no earlier than its duration. It fires at most one
tick late while the timers that fall due in one tick can be drained within
that tick (about one timer per cycle). When many timers fall due together,
it fires at most one tick plus 2 (4 *A* + 14) cycles late, where *A* is the
number of timers armed in both wheels (at most 4,096), provided each tick is
at least 28 cycles and the expiries are taken as they are offered. An ACK timeout can be acted on later than it fires, as section 9.4 gives.
Up to 16 fired ACK timeouts wait in the requester. While 16 wait, no expiry
is taken, and every timer, RNR timers included, fires late until the oldest
is acted on, so the bound above holds only while fewer than 16 wait.

7.3 Scheduling and pacing
-------------------------

Send queues are scheduled by deficit round robin over the 16 SLs, each SL
receiving ``SL_QUANTUM`` bytes per round. Within an SL, QPs are served in the
order they became ready. A grant of a QP ends at the first message boundary
at which its SL's quantum is used up, so the last message may overrun the
quantum. The overrun is the SL's debt, and an SL in debt is not served. A
round ends when every SL with a QP ready or holding a grant is in debt or has
been served in it, and each SL in debt that was not served then pays one
quantum off, keeping any rest as credit. While the SLs stay backlogged, the
bytes granted over *n* rounds to an SL that holds one grant at a time differ
from *n* times its quantum by less than one quantum plus one message. Each
further grant of the SL that is out at the same time can add one quantum. An
SL with a quantum of 0 takes one message per grant.

A QP in SQ Error or Error is granted ahead of the round robin, and its grants
are neither paced nor charged to its SL, so the flush of its send queue does
not wait for the debt of its SL. When such a QP was already waiting in its
SL's list at the move, that SL is served past its debt until the QP has been
granted, and the grants of the SL's other QPs in that time are added to its
debt. A QP that waits for its pacing time at the move is granted when its
calendar bucket comes due, at most 63 ``PACE_TICK`` periods later.

A QP whose static rate code selects a nonzero ``RATE_TABLE`` entry is paced
per packet. Each of its grants takes one packet of a Send or Write, or one
Read or atomic request. After a packet with *B* bytes of payload, counted as
at least 64, the QP is not granted again until the entry times
ceil(*B* / 64) cycles have passed since the grant started, so in any window
the QP is granted at most one packet more than the rate allows. The bound is
on grants. The time from a grant to the wire varies with the WQE read that
each paced grant makes, so a packet can reach the wire earlier than its
grant's spacing by as much as that time varies, which is up to one host read
latency. With entry 10 and packets of 256 bytes (a charge of 40 cycles),
three packets were seen leave within 36 cycles, 44 cycles sooner than their
grants' spacing. Headers are not counted. Every packet of a paced message of
several packets carries AckReq. A move to SQD takes effect after the message
in progress has been sent. A go-back-N resend is not paced. Every message of
which a packet had been granted before the restart, also one whose packets
had not yet left, is resent at port rate, and without AckReq on every
packet. Entries above 65,535 are taken as 65,535, and
a charge is limited to 2^30 - 1 cycles.

8. Events and MSI-X
===================

Async events queue in a 16-entry FIFO read through ``EVENT``. The event types
are QP error (1), path migrated (2), SQ drained (3), CQ error (4), command
done (5), path migration failed (6), flush done (7) and device fatal (8). When an event enters an empty FIFO
the engine requests ``EVENT_VECTOR``. An event that finds the FIFO full is
dropped and counted in ``COUNTERS[52]``. MSI-X requests of CQs and of the
event FIFO share ``msix_*``, and each request is held until ``msix_ready``.

The event word holds the QPN for the QP events and device fatal, the CQN for CQ error, and
bits 23:0 of the command result for command done. CQ error is raised for a
CQ overrun and for every CQE write that gets an error response. Flush done
is raised once after a move of a QP from any other state to SQ Error or
Error, when every send completion of the QP up to that of the last WR below
the producer index seen by the move has been written (its write response has
returned) or dropped. A later move between SQ Error and Error raises no
second flush done. A QP error is raised for
every move of a QP to Error, whether by ``MODIFY_QP`` or after a unit reports
an error, and once only, so a ``MODIFY_QP`` to Error of a QP already moved
there and any later unit error of it raise no second event. Errors reported by units are executed as internal commands ahead of
the next submitted command. One that finds the QP's cache set busy is retried
at least 64 cycles later, after the next submitted command if one is waiting.
When the retry or RNR retry count of an Armed QP runs out, the engine reads
the alternate path from the host image, loads it as the primary path together
with its P_Key index and timeout, sets the migration state to Migrated and
raises path migrated. The QP then resends from its oldest unacknowledged PSN
on the new path, with its retry and RNR retry counts started again. If that read fails, path migration failed is raised and
the QP moves to Error. A QP sets the MigReq bit of the BTH in every packet it
sends while its migration state is Migrated. A request that arrives with
MigReq set for a responder QP whose migration state is Armed migrates that
QP in the same way, and a request with MigReq set for a QP in any other
migration state changes nothing. The request that starts the migration is
answered like any other, and so is every later request from either path
until the alternate path is loaded. Those answers leave on the old path. Device fatal is raised with the QPN of a QP
whose context writeback got an error response.

9. Wire protocol
================

9.1 Framing
-----------

Frames are RoCE v2: Ethernet II with an optional 802.1Q tag, IPv4 (when the
source GID is IPv4-mapped) or IPv6, UDP with destination port 4791, the IBA
base transport header and extension headers, the payload padded to a
multiple of four bytes, and the ICRC. Headers and opcodes are those of the
IBA for the RC transport, as decoded by Wireshark's InfiniBand dissector and
scapy's RoCE layer. IPv4 packets carry DF, TTL from the hop limit, DSCP and
ECN from the traffic class, identification 0 and a header checksum. The UDP
source port is a hash of the local and remote QPNs in ``0xc000`` to
``0xffff``, and the UDP checksum is 0. The ICRC is the CRC-32 of the IBA over
eight bytes of ones, the IP header with the variant fields masked to ones,
the UDP header with its checksum masked to ones, and the BTH with its
reserved byte 4 masked to ones, followed by the rest of the packet.

9.2 Requester behaviour
-----------------------

A message is split at the path MTU into first, middle and last packets, or
one only packet. PSNs are consecutive modulo 2^24 and wrap freely inside a
message. RETH is carried by the first or only packet of a Write and by a Read
request, ImmDt by the last or only packet of a message with immediate data.
AckReq is set on the last packet of every message and on every
``ACKREQ_PERIOD``-th packet of a longer one. A Read request uses as many PSNs
as it has response packets. A message is held back while it would take the
PSNs outstanding from the oldest unacknowledged one past 2^23.

9.3 Responder behaviour
-----------------------

A request PSN is expected, a duplicate (within the 2^23 PSNs below the
expected PSN), or out of sequence. The first out-of-sequence packet of a gap
is answered with one sequence-error NAK, and later ones are dropped silently
until the expected PSN arrives. Duplicate Sends and Writes are acknowledged
again, with the expected PSN minus one, and not executed. That ACK also
covers the Reads and atomics behind the duplicate whose answers are sent
again later. Duplicate Reads are executed again from the PSN in
the duplicate request, and duplicate atomics are answered from the saved
original value without executing again. A Read of any length up to 2^31
bytes is answered, one response packet after another, and the payload of a
response is complete on chip before its frame starts. ACKs carry the credit field ``11111``
(no end-to-end credits), and consecutive ACKs of a QP may coalesce into one
that acknowledges the newest PSN. A packet that carries payload is
acknowledged only after the host has answered every payload write of it and
of every earlier packet of the QP, so an ACK never covers data that a later
host error response loses. A Send or Write with Immediate that finds
no receive WQE is answered with an RNR NAK carrying the QP's minimum RNR
timer code. A multi-packet RDMA Write with Immediate that finds no receive
WQE is answered with an RNR NAK at its last packet, and its earlier packets
are placed. An RNR NAK, like a sequence-error NAK, suppresses further NAKs
until the expected PSN arrives again.

9.4 Retransmission
------------------

A sequence-error NAK, a gap in read-response PSNs, or an ACK timeout restarts
the QP from the oldest unacknowledged PSN, resending every later packet
(go-back-N). A restart from a PSN inside a message resumes at the matching
byte offset. A resend packet whose PSN has been acknowledged before it is
offered to the port is not sent, so a resend can leave out such packets and
continue at the next unacknowledged PSN. A packet already offered is sent,
and a Read or Atomic whose answers were taken but not yet written can still
be sent.
While a restart is pending, a sequence-error NAK, a gap in
read-response PSNs and an ACK past a Read or Atomic still owed responses are
ignored when their PSN lies before the recovery PSN, which is the next new PSN
when the restart began, and act as usual at or past it. RNR and fatal NAKs are
always processed. A restart is never lost for want of room toward the send
path. It waits in a table with one entry per QP, a later restart of the QP
replaces it, and an ACK timeout of a QP whose restart still waits there is
held until it has left. The retry count
limits the restarts (timeouts, sequence-error NAKs and read-response gaps) in
a row without progress, the RNR retry count limits RNR NAKs (7 means no
limit). Progress is an ACK, NAK or response that acknowledges a PSN not
acknowledged before. A sequence-error NAK or read-response gap that is
progress clears the count and then counts its own restart, so it begins a
new run of one restart. A restart counts when the requester decides it, so a
restart decided before an answer is acted on belongs to the run before that
answer, also when its resend leaves the port after the answer arrived. An answer counts as progress in the cycle the requester acts on it, which can be later than its arrival at the port by the time it waits in the receive path behind other answers (for example behind a response waiting for placement). An ACK timeout is acted on only after every answer that the receive path stored before the timeout fell due has been acted on or discarded, so such an answer counts as progress ahead of the timeout, and the timeout is acted on later by at most the time the engine needs to take the answers waiting at that moment. An answer stored in the two cycles before the expiry reaches the requester may be taken after it, and an answer parked for a context fetch can be overtaken by later answers, so a timeout can then be acted on ahead of it. RNR timers are not held. An acknowledgement of PSNs behind a Read or Atomic that
is still writing its data counts as progress when it arrives, and the WRs it
covers complete, in posting order, once that Read or Atomic retires. An ACK
that only repeats an acknowledged PSN is not progress. An ACK or
sequence-error NAK past a Read or Atomic still owed responses is progress
when it acknowledges a PSN not acknowledged before, also while a restart is
pending and its PSN lies before the recovery PSN, where it restarts nothing.
A read response at the next expected PSN of a Read in progress acknowledges that PSN. A read response before the expected PSN is discarded without effect. The responses to a Read reissued from a PSN
inside it may start with a First or Only response, as an IBA responder sends
them, or continue with Middle and Last. When a limit is reached the QP migrates to
its alternate path if its migration state is Armed, and enters Error
otherwise.

The ACK timer of a QP runs only while a sent PSN is unacknowledged. It is
armed by the first packet sent while it is idle, armed again with its whole
timeout by every progress, and cancelled when progress leaves no sent PSN
unacknowledged, even while WRs still wait to be sent. A go-back restart arms
it again when the packet at its restart PSN is sent, so a resend that waits
behind host reads does not use up a retry before it leaves. After an ACK
timeout the timer stays idle until a packet of the resend is sent, and a new
packet of the QP sent meanwhile does not arm it. When that packet
is left out because it was acknowledged meanwhile, the timer runs from that
acknowledge. A packet counts as sent when the engine hands it to its
transmit path, where it can still wait for the port. A restart that begins
before such a packet has left resends it too, and the packet leaves ahead of
every packet of that resend. A Read or Atomic counts
as unacknowledged until its answers have been written, so a WR allocated but
not yet sent never stops the timer of one ahead of it. A read response at the
next expected PSN of the oldest Read in progress counts as progress, so a
Read whose transfer outlasts the timeout is not restarted while its
responses keep arriving. A re-arm can be merged with one still queued for
the timer, so the timeout is never shorter than the rule gives, and can be
longer by the time that request waited in the queue.

An RNR NAK is not a go-back-N restart. The requester drops every packet of
the NAKed message and of later messages that it has not yet sent, waits for
the RNR timer of the NAK's code, and then reads the NAKed WQE and every later
one again from the send queue in host memory, starting at the NAKed message's
first PSN. A WQE changed in host memory after it was first posted is
therefore sent as it reads at the resend. Every ACK, read response and
sequence-error or RNR NAK that arrives during the wait is ignored and counts
no retry. A fatal NAK during the wait moves the QP to Error. A move to Error
during the wait, or an RNR retry count that runs out, completes the NAKed WR
and every later WR in posting order. The NAKed WR carries
``RNR_RETRY_EXC_ERR`` when the count ran out, the status of the fatal NAK
when one arrived, and ``WR_FLUSH_ERR`` otherwise, and every later WR carries
``WR_FLUSH_ERR``.

10. Errors
==========

The outcome of each error is given below. When a responder error moves a QP
to Error, no request packet of the QP after the failing one is placed in
host memory, except a payload write that was already issued when a write
error response arrives.

===========================================  ========================================================
Case                                         Outcome
===========================================  ========================================================
Frame with bad FCS flag, unknown MAC,        Dropped, counted by reason
EtherType, IP version, IP checksum,
destination IP, UDP port, BTH version or
ICRC
Packet for QPN 0, 1, or above 65,535         Dropped, counted
Packet that finds no miss entry, park        Dropped, counted; RC retransmission recovers it
entry or free way
Request to a QP not in RTR, RTS or SQD       Dropped, counted
Request with a P_Key that does not match     Dropped, counted
Request out of sequence                      One sequence-error NAK per gap
Request opcode out of order                  Invalid-request NAK, QP to Error
Inbound Read, Write or Atomic not enabled    Remote-access NAK (invalid request for an atomic on a
                                             QP without atomics), QP to Error
rkey check failure                           Remote-access NAK, QP to Error
Translation failure on packet *k* of an      Read responses before *k* sent, then a remote-access
inbound Read                                 NAK at the Read's PSN + *k*, QP to Error
Host error response on the data of packet    Read responses before *k* sent, then a
*k* of an inbound Read, or on an inbound     remote-operational NAK at the Read's PSN + *k* (the
Atomic                                       Atomic's PSN), QP to Error
Receive buffer too small                     Invalid-request NAK at the packet whose bytes run
                                             past the last SGE, QP to Error, receive WR
                                             completes with ``LOC_LEN_ERR``. The bytes of that
                                             packet that fit may be written, nothing is written
                                             past the buffer, and no later packet of the QP is
                                             placed
No receive WQE for a Send                    RNR NAK, the expected PSN does not advance
Read/Atomic beyond max_dest_rd_atomic        Invalid-request NAK, QP to Error
Inbound atomic whose VA is not 8-byte        Invalid-request NAK, QP to Error, not executed
aligned
RDMA Write or Read of length 0               No rkey is checked
lkey check failure on a send WR              WR completes with ``LOC_PROT_ERR`` and its own
                                             wr_id, QP to Error, later WRs flushed
Remote-access, invalid-request or            The WR whose request the NAK's PSN names completes with
remote-operational NAK received              ``REM_ACCESS_ERR``, ``REM_INV_REQ_ERR`` or
                                             ``REM_OP_ERR``, QP to Error. A Read or atomic ahead of
                                             the NAKed WR whose answers have not all arrived
                                             completes with ``WR_FLUSH_ERR``
Retry count exhausted                        Migration if Armed, else ``RETRY_EXC_ERR``, QP to Error
RNR retry count exhausted                    Migration if Armed, else ``RNR_RETRY_EXC_ERR``, QP to
                                             Error
Host memory error response on a WQE read     That WR completes with ``LOC_QP_OP_ERR``, QP to
                                             Error, later WRs flushed
Host memory error response on a gather or    The WR completes with ``LOC_PROT_ERR`` and its own
page-table read of a send WR                 wr_id, QP to Error, later WRs flushed
Translation failure on the placement of a    The WR completes with ``LOC_PROT_ERR`` and its own
Read response or atomic acknowledge          wr_id after the WRs ahead of it, QP to Error,
                                             later WRs flushed
Host memory error response on the placement  The WR completes with ``LOC_QP_OP_ERR`` and its own
write of a Read response or atomic result    wr_id after the WRs ahead of it, QP to Error, later WRs
                                             flushed
Host memory error response elsewhere         The QP moves to Error (responder)
Error response (SLVERR or DECERR) on a       NAK remote operational error at the packet's PSN,
responder payload write of a Send or Write   with the MSN of the last message completed before
                                             it. No ACK is sent for the packet or any later
                                             packet of the QP. QP to Error. A receive WR whose
                                             payload write failed completes with
                                             ``LOC_QP_OP_ERR``, later ones with
                                             ``WR_FLUSH_ERR``
Error response on a context image read       The QP is not loaded: ``QP_ERROR`` event with its
                                             QPN, no flush and no CQE. Packets waiting on the
                                             load are dropped and counted in ``COUNTERS[17]``
                                             with the drops for lack of a miss entry.
                                             Doorbells waiting on the load are dropped.
                                             A command waiting on the load completes with
                                             ``HOST_ERROR``. A later access loads the QP again
Error response on a context writeback        ``DEVICE_FATAL`` event with the QPN. The QP stays
                                             cached and is never evicted. Only a reset of the
                                             block recovers. Until the QP is back in its way,
                                             its packets are dropped and counted and a command
                                             on it returns ``BUSY``. The QP that was being
                                             loaded in its place is not loaded there: its
                                             waiting packets and doorbells are dropped, and a
                                             waiting command is run again and loads the QP
                                             into another way when one is free
Error response on a page-table read          The translation fails as an access error of its client:
                                             a remote-access NAK for an inbound Write or Read and for
                                             a Send whose receive buffer translation fails,
                                             ``LOC_PROT_ERR`` for a gather
CQ overrun                                   CQ to error, ``CQ_ERROR`` event, CQEs dropped
CQE write error response                     ``CQ_ERROR`` event with the CQN. The CQ stays
                                             usable and its producer index counts the lost
                                             CQE. An armed CQ still requests its vector
Ring clear error response on ``CREATE_QP``   ``HOST_ERROR``, the QP is not created
Alternate path write error response on       ``HOST_ERROR``, state and attributes unchanged,
``MODIFY_QP``                                no alternate path loaded
Event FIFO full                              Event dropped, counted
Command queue full                           Submit ignored, ``STATUS[0]`` set
===========================================  ========================================================

Every move of a QP to Error raises a ``QP_ERROR`` event and flushes the QP as
section 4.3 describes. Frames that the engine drops are recovered only by
retransmission, so a QP with ACK timeout code 0 can stall after such a drop.

A send WR that fails in the requester (lkey check, gather read or page-table
read) sends no packet from the one whose payload failed to the end of its
message. Packets of that WR before the failed one, and packets of later WRs,
may already have left when the failure is seen. The later WRs still complete
with ``WR_FLUSH_ERR``, in posting order after the failed WR. A WR whose WQE
cannot be read completes with ``LOC_QP_OP_ERR``, and the wr_id of that CQE
has no meaning, because the WQE was never read.

11. Collisions
==============

Requests that meet on one address or resource have the outcomes below.

===============================================  ==================================================
Case                                             Outcome
===============================================  ==================================================
Two SQ doorbells of one QP before the first      Coalesced: the later producer index wins
is seen
Doorbell while the QP's grant is in flight       Kept; the QP is scheduled again when the grant
                                                 returns with a fetch index that differs
Doorbell for a QP whose cache set is pinned      Written to the QP's image and a pending map;
                                                 scheduled when a way frees. Never dropped
Command for a QP whose cache set is pinned       Completes with ``BUSY``
MODIFY_QP while packets of the QP are in flight  Takes effect in each unit's pipeline order:
                                                 packets accepted earlier finish under the old
                                                 attributes. A move to SQ Error, Error or Reset
                                                 stops the responses of Reads and atomics accepted
                                                 earlier, except the response already offered to
                                                 the packet builder on each lane, whose payload
                                                 still follows. An atomic already issued to host
                                                 memory takes effect, but its response is not sent.
                                                 A move to SQ Error or Error leaves the QP's
                                                 responses to be sent when the responder has
                                                 already answered one of its requests with a NAK
                                                 invalid request, remote access error or remote
                                                 operational error, so that the requests ahead of
                                                 that NAK complete. After a move to Reset, the QP's
                                                 new connection starts once the cancelled work has
                                                 left the response engine
Move to Error while an RNR or ACK timer is       Timers cancelled, WRs flushed, the slot released.
armed                                            During an RNR backoff the flush starts with the
                                                 NAKed WR
Doorbell during an RNR backoff                   Kept; the new WQEs are sent after the NAKed WR
                                                 once the backoff ends
Completion of a Read while the grant that        The wake is kept; the QP is scheduled again
reported the Read limit is returning
Duplicate request while the original is still    Duplicate Send/Write: acknowledged, not executed.
executing                                        Duplicate Read inside a Read in progress or
                                                 queued that has handed no response at or after
                                                 the duplicate's PSN to the packet builder: that
                                                 Read sends those responses once, in place, and
                                                 the duplicate sends nothing more. Inside a Read
                                                 that has handed one on: that Read restarts from
                                                 the duplicate's PSN and RETH. Any other
                                                 duplicate Read: answered behind the QP's
                                                 queued responses, without waiting for them
                                                 to leave. Duplicate
                                                 Atomic: answered after the original retires,
                                                 from the saved value
Context fetch while a writeback of the same      The fetch waits for the writeback's write response
QPN is in flight
Reads and writes of the engine to the same       Ordered as sections 5.3 and 9 state; the order of
host address from different units                other accesses is free
Two engines' RX and DMA on the same host         Free
address
DEREG_MR while accesses under the key are in     The key is invalid at once, so a later translation
flight                                           fails. The command completes after every page walk
                                                 under the key has returned and been dropped, and
                                                 every host access translated under the key
                                                 before it has completed at ``m_axi`` (last read
                                                 beat returned, or write response received). No
                                                 access under the key is issued after the
                                                 command's result. An access that was
                                                 translated but then dropped by the engine
                                                 (for example on a QP error) never reaches
                                                 ``m_axi`` and does not delay the result. The
                                                 command also waits for the accesses translated
                                                 under other keys before it, so its latency
                                                 grows with the traffic in flight. A request
                                                 whose page walk is dropped this way is dropped
                                                 too, and its resend fails the key check
SQ doorbell written just before a MODIFY_QP to   Whether the move sees it is free. The WRs that the
SQ Error or Error                                move did not see still complete with
                                                 ``WR_FLUSH_ERR``, possibly after flush done
Incoming Read or Atomic behind Writes or         The Read or Atomic reaches host memory only after
Sends of the same QP to the same host address    every payload write of the earlier packets of the
                                                 QP has its write response, so it sees their data
Host error response on one write of a            The packets before it are acknowledged, the
responder QP while later packets of the QP       failing one is answered with the NAK of section
have their write responses                       10, and the later ones are neither acknowledged
                                                 nor completed with success
===============================================  ==================================================
