===================================
Nanning-RDMA Top-Level Verification
===================================

1. Environment
==============

The top-level testbench ``nr_tb_top`` holds two engines, A and B, each with
its own host memory model, MAC model and MSI-X sink, joined back to back by a
link model. Each engine is driven through its AXI4-Lite port and its host
memory by a driver model that behaves as the production driver will. A C
reference model, called over DPI, predicts every completion and the final
host memory of both engines. Every frame either engine sends is written to a
pcap file, which the packet check dissects with tshark and whose ICRC it
recomputes with zlib and with scapy's RoCE layer.

The models have the following behaviour by default. Each value can be changed
by a plusarg of the same name.

================================  ==============  ==========================================================
Plusarg                           Default         Effect
================================  ==============  ==========================================================
``mem_read_latency``              480             Host read latency in cycles
``mem_write_latency``             100             Cycles from write data to B response
``mem_pass_per_mille``            250             Chance that a read passes writes whose B is outstanding
``mem_stall_per_mille``           0               Chance of a ready gap on each AXI channel
``mem_request_stall_per_mille``   0               Chance of a ready gap on AR, AW and W only
``mem_interleave``                0               Read data of different IDs interleaved beat by beat
``mem_r_hold_cycles``             0               Cycles at the start of each hold period with R idle
``mem_b_hold_cycles``             0               Cycles at the start of each hold period with B idle
``mem_hold_period``               0               Period of the R and B holds (0 for none)
``mac_tx_stall_per_mille``        0               Chance of ``tready`` low on the transmit stream
``mac_tx_hold_cycles``            0               Cycles at the start of each period with ``tready`` low
``mac_tx_hold_period``            0               Period of the transmit hold (0 for none)
``mac_rx_idle_per_mille``         0               Chance of ``tvalid`` low on the receive stream, inside frames too
``msix_stall_per_mille``          200             Chance of ``msix_ready`` low
``axil_delay_max``                3               Largest random delay of an AXI4-Lite channel
``link_*_per_mille``              0               Random drop, duplicate, delay and ICRC damage per frame
``link_*_list``                   empty           Frames to drop, duplicate, delay or damage, by number
``link_quiet``                    0               Leaves out the log line of each link fault
``watchdog``                      1,000,000       Cycle limit of the run
``completion_limit``              400,000         Cycles allowed for the predicted CQEs to appear
``settle_cycles``                 4,000           Quiet time before the final checks
``ack_tick``, ``rnr_tick``        64              Cycles per tick of the two timer wheels
``ackreq_period``                 0               ``ACKREQ_PERIOD`` register value
``probe_cycle``                   0               First cycle of a context probe while CQEs are awaited
``probe_period``                  0               Cycles between probes (0 for one probe)
``probe_engine``                  0               Engine of the probed QP (0 for A)
``probe_qpn``                     0               Probed QPN, in decimal
``flow_period``                   256             Cycles between snapshots of the flow probe
``soak_flow_cycle``               0               First cycle of a 12,000-cycle flow table in any test
``buffer_pool_kb``                0               Size of one MR per engine and PD that buffers are cut from
================================  ==============  ==========================================================

A context probe prints the non-zero ``COUNTERS`` of both engines. It then
issues ``QUERY_QP`` for the probed QP and for its peer on the other engine and
prints the states, PSNs, queue indices and responder flags of both, followed
by the async events each engine has raised. It is meant for a
failing run. Note that the probe can fetch the QP into the cache, so the run
after it may differ from a run without it.

A run that reaches the completion limit prints the non-zero ``COUNTERS`` of
both engines before it fails.

A run passes only if it prints exactly one ``RESULT: PASS`` line and exits
with status 0, and the packet check then passes on its pcap. Any failed
assertion, either in the design or in the models, fails the run.

Every concurrent assertion checks one implication or one expression.
Verilator reports a property ``and`` whose two operands fail in the same
cycle even while its ``disable iff`` condition holds. That matters at the
first rising edge, because the reset synchronizer of ``nr_top`` can start
low from random initial state, so the flops behind it see no falling edge
and keep their initial values until that edge.

2. Driver model
===============

The driver (``nr_tb_driver``, one per engine) issues every command through
the mailbox and polls ``CMD_RESULT`` for the matching token, and it drains the
event FIFO after each command. It writes only the mailbox words that differ
from the previous command, because the mailbox keeps its contents.

Tests that set up many QPs or keys post their commands instead. The driver
reads ``CMD_FREE`` once, submits up to that many commands back to back
without waiting, and then reads the results of the oldest half in order
before it submits more, draining the event FIFO after each group. Every
posted result must match its token and opcode and return ``OK``, so the test
fails on the first posted command that does not. A ``QUERY_QP`` is never
posted, because its image is read right after the result. With at most
``CMD_FREE`` commands outstanding, a submit never meets a full queue, and at
most as many command-done events wait in the 16-entry event FIFO.

The driver loads the tables as follows:

- GID entry 0 is IPv4-mapped (``::ffff:10.0.0.n``) and entry 1 is IPv6
  (``fd00::n``), where n is 1 for engine A and 2 for engine B.
- P_Key entry 0 is ``0xffff``.
- ACK timeout code c is loaded as 2^c / 128 ticks (at least one), which keeps
  the IBA ratios between codes. RNR timer code c is c + 1 ticks, and code 0 is
  64 ticks.
- Every SL gets a quantum of 8,192 bytes, and rate code c is 2c cycles per 64
  bytes.

Each buffer is registered as its own memory key over exactly its VA range.
Its 4 KB pages are placed in host memory in reverse order with a free page
between them, so that no buffer is contiguous in physical memory. Every page
is filled with random bytes, and the whole page is compared at the end, so a
write outside the buffer is caught as well as a wrong value inside it. The
model tracks up to 65,536 pages per engine, and a test that fills more fails.
Buffers with 2 MB or 1 GB pages hand only the bytes they use and their page
table to the host access check.

Every QP attribute is chosen per QP: PMTU 256 to 4096, IPv4 or IPv6 through
the SGID index, 1 to 16 SGEs, signal-all or per-WR signaling, Read/Atomic
depths and any start PSN. QPs are brought from Reset through Init and RTR to
RTS with the attribute masks of the transition table.

3. Reference model
==================

The reference model keeps, for each engine, the QPs, CQs and memory keys as
the driver set them up, and a copy of every tracked host page. It executes
the posted WRs of every QP at message level in posting order. A Send consumes
the peer's oldest receive WR, a Write or Read moves bytes through both
engines' keys and page lists, and an atomic is applied to the 8 bytes at the
remote address. The model predicts the following completion fields.

===========================  ====================================================
Field                        Compared for
===========================  ====================================================
wr_id, status, QPN,          Every CQE
WQE index
Opcode                       Successful CQEs
Byte count                   Successful receive and RDMA Read CQEs
Source QPN, immediate flag,  Successful receive CQEs
immediate data
===========================  ====================================================

The immediate data of a receive CQE is predicted from the sender's WQE. WQE
bytes 4 to 7 go on the wire in that order and are written to CQE bytes 12 to
15 in the order received, so the CQE bytes equal the WQE bytes.

CQEs of different QPs may interleave in a CQ in any order, while the send
CQEs and the receive CQEs of one QP must each appear in posting order. A CQE
that the model does not expect fails the run at once. At the end every
predicted CQE must have appeared, no further CQE may appear during the settle
time, every QP error event must belong to a QP the model moved to Error, and
every tracked page of both host memories must equal the model's copy.

Link loss, duplication and delay do not change the prediction, because RC
delivers each message once and in order. The model predicts the error cases
from the interface specification:

- A link declared dead fails the first outstanding WR with ``RETRY_EXC_ERR``.
- A Send or Write with immediate that finds no receive WR waits under RNR
  retry count 7 and fails with ``RNR_RETRY_EXC_ERR`` under a smaller count.
- A key, bound or rights failure at the responder gives ``REM_ACCESS_ERR``
  and moves both QPs to Error. An atomic to a QP without atomics gives
  ``REM_INV_REQ_ERR``.
- A receive buffer that is too small completes the receive WR with
  ``LOC_LEN_ERR`` and the send WR with ``REM_INV_REQ_ERR``.
- A move to Error, by command or by any of the above, completes every
  remaining send and receive WR with ``WR_FLUSH_ERR`` and raises one QP error
  event.

A test can place host error responses (``SLVERR`` or ``DECERR``) on an
address range of either host memory model. Reads and writes that touch the
range get the error response, and a write beat there leaves memory as it
was. The model is given the same range and predicts the outcome of section
10 of the interface specification and section 4.2 of the architecture:

- A WQE that cannot be read completes with ``LOC_QP_OP_ERR``. Its wr_id is
  not compared, because the engine never read it.
- A gather read error, or a read error on the page table of a local key,
  completes the WR with ``LOC_PROT_ERR``.
- A write error on the responder's placement, or a read error on the source
  of an inbound Read, completes the WR with ``REM_OP_ERR`` and moves both QPs
  to Error.
- In each case the QP moves to Error, and the memory that later WRs of the
  QP may have reached is excluded from the comparison.

Where the outcome depends on timing that the model does not see, the test
declares the status of one WR from the error table of the interface
specification (a Read past max_dest_rd_atomic, a peer that drops every
packet, a second run-out after path migration), and the model completes the
WRs before it as usual and flushes those behind it. A test can also declare
that a CQ holds only so many CQEs (overrun) or none (CQE write error).

A QP can be declared aborted for the reset tests. Its WRs may then complete
with success in order until one fails with ``RETRY_EXC_ERR``, after which
the rest must flush, and the memory they target is excluded from the
comparison. The filler QPs of ``held_flush_records`` are aborted in the same
way with ``WR_FLUSH_ERR`` as the ending status, which leaves their peers in
RTS.

4. Tests
========

The tests below are listed with their seeds and plusargs in the suite file
of the test cases. Every test ends with the checks of section 3 and runs
under the cycle watchdog. The suite script also stops a run after 600 s of
CPU time or 900 s of wall-clock time, unless ``NR_TEST_CPU_LIMIT`` or
``NR_TEST_TIMEOUT`` gives another, and prints the wall and CPU seconds of
every run in its result line. A field ``limit=`` with a number of seconds on
a suite line sets the wall-clock limit of that run alone. The suite file
lists the longest runs first, so that they do not finish last.

=================================  =================================================================
Test                               What it checks
=================================  =================================================================
``reset_idle``                     Register read in the first cycle after reset, A reset alone,
                                   no frame or MSI-X request while idle
``send_basic``                     The driver sequence of the requirements with a 70,000-byte Send
                                   (QP 0x000101 to 0x00a042, SQ PSN 0xfffffa, RQ PSN 0xfffff0,
                                   PMTU 1024, VA 0x10000f3c, lkey 0x21, 36 small WRs before it).
                                   ``poll_cq(3)`` must return exactly wr_id 37
``write_basic``                    The same sequence with an RDMA Write to rkey 0x9a at 0x7f0000
``read_basic``                     The same sequence with the 70,000-byte RDMA Read
``send_imm``, ``write_imm``        Immediate data at sizes of 1 byte to 16 PMTUs around a random
                                   PMTU, IPv4 or IPv6, both directions
``send_write_sweep``               Ten QP pairs over PMTU 256 to 4096 and IPv4 and IPv6, SGE counts
                                   1, 16 and two random ones between, signal-all and per-WR
                                   signaling, random Read/Atomic depths and start PSNs (half of
                                   them a few packets short of wrap), both directions
``psn_wrap_mid_message``           Messages whose PSNs wrap from 0xffffff to 0 inside the message
``write_unaligned_pages``          16-SGE messages of up to 20,000 bytes at unaligned VAs across 4 KB
                                   pages, and a Write from 0x10000f3c to 0x30000ffd
``rnr_retry``                      A Send before its receive is posted, with RNR retry 7, completes
                                   once the receive is posted. A QP with RNR retry 2 and no receive
                                   fails with ``RNR_RETRY_EXC_ERR`` and flushes the rest
``rnr_infinite_modify_error``      A Send waiting on RNR with retry 7 is flushed by MODIFY to Error,
                                   with the WRs behind it and one posted afterwards
``retry_exhausted``                Every frame dropped: ``RETRY_EXC_ERR``, flushes, and the first
                                   packet sent exactly retry count + 1 times
``remote_access_error``            A Write with a wrong rkey variant: ``REM_ACCESS_ERR``, both QPs
                                   to Error, flushes on both sides
``loss_random``                    The sweep traffic with Sends, Writes, Reads and atomics, and with
                                   random drops, duplicates, delays and ICRC damage on both links.
                                   Eight seeds, each with its own mix of fault rates
``dr01_doorbell_during_grant``     One doorbell per WQE, rung at random gaps while grants are in
                                   flight (DR-01)
``dr02_credit_wake_race``          Reads and atomics with max_rd_atomic 1 (DR-02)
``backpressure``                   Sweep traffic with stalls on the MAC, every AXI channel, MSI-X
                                   and AXI4-Lite. Each armed CQ that receives a CQE raises exactly
                                   one MSI-X request with its own vector. Seed 2 adds Reads and
                                   atomics, and holds each consumer of each engine in turn for 4,000
                                   to 8,000 cycles (MAC ready, AW and W ready, AR ready, R and B
                                   responses, ten times the host latency, MSI-X ready) while more
                                   sweep traffic, ``QUERY_QP``, ``REG_MR`` and ``DEREG_MR`` run,
                                   until every hold has run on both engines
``reset_first_cycle``              A reset of A alone: ``s_axis_rx_tready`` high and AXI4-Lite read
                                   and write accepted in the first cycle after reset, ID correct,
                                   then traffic in both directions
``reset_mid_traffic``              B writes to A, A is reset in the middle. B's QP must end with
                                   ``RETRY_EXC_ERR`` and flushes, and a new pair must then work in
                                   both directions
``atomics``                        Compare-and-swap (half of them matching) and fetch-and-add
``atomic_dup_after_later``         The response to the first of four fetch-and-adds is dropped, so
                                   its duplicate arrives after the later ones (DR-13)
``read_nak_mid_response``          The 7th of 20 read responses is dropped (DR-11)
``perf_write_4k``                  RDMA Write of 64 KB at PMTU 4096 over 64 QPs. Egress payload on
                                   A's ``m_axis_tx`` must be at least 92% of 64 bytes per cycle over
                                   a steady window of at least 20,000 cycles
``perf_small_writes``              64-byte Writes over 1,024 QP pairs with their own keys, all
                                   contexts and translations loaded by a first round. At most 3
                                   cycles per packet on A's ``m_axis_tx`` (DR-06, DR-07). With
                                   ``+perf_spread=1`` every Write rings its own doorbell, round
                                   after round over the QPs, and every eighth is signaled
``perf_nak_restart``               48 one-packet Writes at PMTU 4096 with AckReq on each, request 25
                                   lost once and the ACKs of the 16 packets before it dropped. The
                                   NAK must acknowledge exactly 16 records. At most 200 cycles plus
                                   one host read from the NAK's last beat on A's ``s_axis_rx`` to
                                   the first beat of the resent frame on ``m_axis_tx`` (DR-08)
``perf_nak_window``                One signaled 160 KB Write at PMTU 4096 from 4 KB-aligned pages,
                                   with the link 20 cycles each way. The seed picks the lost packet
                                   (the 17th on half of the seeds) and holds the NAK 0 to 63 cycles,
                                   so the NAK meets 0 to 8 gather reads in flight. Every ACK before
                                   the NAK is dropped. The same bound as ``perf_nak_restart``. With
                                   ``+window_nak_after_reads=N`` the NAK is held until A has issued
                                   N reads of 64 beats for pages after the lost packet within the
                                   last host read time, and goes on at the N-th. The run fails if
                                   they do not come within 4,000 cycles
``perf_resend_burst``              64 one-packet Writes of 256 bytes at PMTU 256 from one aligned
                                   source, request 9 lost once. The 32 resent packets from the
                                   NAKed PSN fill the 8 KB retransmission lane and need one host
                                   read each, so the 32nd must leave within 200 cycles plus one
                                   host read plus 31 frame times of 6 cycles after the NAK's last
                                   beat on A's ``s_axis_rx``, and the first within 200 cycles plus
                                   one host read. Frames that leave before the resend of the NAKed
                                   PSN are not counted
``perf_read_64k``                  RDMA Reads of 64 KB at PMTU 4096 over 16 QPs. Payload of B's read
                                   responses as a share of bus capacity, a stated figure with no
                                   target. The ACK timeout code is the smallest that gives at least
                                   twice the line-rate time of one Read of every QP (code 16, or
                                   32,768 cycles, for 16 QPs)
``read_sweep``                     Reads of 0, 1, 63, 64, PMTU - 1, PMTU, PMTU + 1, 70,000 bytes,
                                   1 MB and one of at least 4 MB, into 1 to 16 unaligned SGEs, on
                                   pairs of random PMTU, IP version and start PSN
``read_depths``                    max_rd_atomic 1, 16 and one between: no new Read leaves while
                                   depth Reads are unanswered. A request whose PSN lies inside a
                                   Read already sent is a resend and is not counted. A Read past
                                   the responder's max_dest_rd_atomic gets the invalid-request NAK
``read_duplicates``                A duplicated request inside the head Read, one inside a queued
                                   Read, and a Read requested again after it completed
``dup_read_patch_atomic``          Four pairs with random traffic both ways, 2 % drops and 1 %
                                   duplicates, host reads of 40 to 600 cycles. Every request of A's
                                   first QP, which sends Reads of up to 12 responses, reaches B 1 to
                                   4 more times within 1,500 cycles while A's other QPs send
                                   atomics, Reads and Writes. Each host's count of AXI atomics
                                   must equal the atomics its peer posted
``read_dup_held``                  Four pairs send Reads of 1 to 8 responses and two send atomics
                                   toward B, whose host reads take 1,500 to 2,500 cycles, with two
                                   Reads or atomics outstanding per QP. The Read QPs time out after
                                   2,048 cycles and the link copies A's frames, so copies of many
                                   Reads reach B before it answers them. Nothing is lost, so every
                                   WR must complete with SUCCESS and B's host must execute each
                                   atomic once. The suite runs it with the copy check of section
                                   4.1, and it fails if A sent no Read request again or the link
                                   copied none
``dr24_read_reservation``          PMTU 4096, eight QPs each Read 64 KB from 0x40 past a 4 KB
                                   boundary (DR-24)
``ctx_fetch_error``                Context image read error after eviction: the command fails, a
                                   QP error event, no flush (DR-26)
``ctx_writeback_error``            Writeback error: the slot stays, and a move to Error flushes no
                                   completed WR (DR-26)
``wqe_read_error``                 ``LOC_QP_OP_ERR`` for an unreadable WQE, flush behind it
``gather_read_error``              ``LOC_PROT_ERR`` for a gather read error
``page_table_error``               ``LOC_PROT_ERR`` for a page-table read error on the local key
``lkey_error``                     A Send with a wrong lkey variant: ``LOC_PROT_ERR`` with its own
                                   wr_id
``rsp_write_error``                Placement write error: remote-operational NAK, ``REM_OP_ERR``
``dr25_write_error_after_ack``     Six one-packet Writes, the first with a placement write error.
                                   No ACK covers any of them (DR-25)
``read_response_error``            Read source error on the third page: responses, then the
                                   remote-operational NAK
``cqe_write_error``                CQE write error: CQ error event for that CQ
``rnr_flush_in_flight``            RNR NAK on a Send with two WRs on the wire behind it, MODIFY to
                                   Error in the backoff: all three flush in order (DR-22)
``rnr_exhausted_in_flight``        The same with RNR retry 1 to 3 running out:
                                   ``RNR_RETRY_EXC_ERR``, flushes, exact number of sends
``dr23_rnr_duplicate_nak``         Every RNR NAK duplicated, RNR retry 1 and 7: one send per RNR
                                   NAK plus one (DR-23)
``dr23_rnr_sequence_nak``          Forged sequence-error NAKs at the NAKed PSN during the backoff,
                                   retry count 1: dropped uncounted (DR-23)
``rnr_psn_wrap``                   RNR NAK on a Send whose PSNs wrap
``rnr_record_starvation``          1,024 QPs in endless RNR retry, then a Write on another QP must
                                   complete within 20,000 cycles (DR-20)
``sqd_drain``                      SQD stops at a message end, ``SQ_DRAINED``, then RTS resumes
``modify_checks``                  Refused transitions, masks and ranges with their statuses,
                                   QUERY_QP of what was set
``cq_overrun``                     20 CQEs into a 16-entry CQ: 16 written, CQ error event
``cq_arm_msix``                    One MSI-X request on the CQ's vector per arm
``signaling_mixed``                Signal-all and per-WR signaling over every opcode
``key_checks``                     2 MB and 1 GB pages, bounds, rights, PD of either side
``recv_sges``                      Receives of 1 to 16 SGEs for Send, Send and Write with immediate
``recv_too_small``                 Invalid-request NAK, ``LOC_LEN_ERR`` on the receive
``destroy_reuse``                  ``DESTROY_QP`` with traffic returns ``BUSY``. The QPN is then
                                   destroyed, created again and used
``evict_timer_read``               Both cache sets filled while a Read is outstanding
``packet_filters``                 An IPv6 and an IPv4 pair with drawn SGID entries of the whole
                                   GID table, traffic class, flow label, hop limit, VLAN tag and
                                   matching P_Keys at drawn entries run every opcode both ways.
                                   Every frame of both directions must carry its sender's path.
                                   Then a P_Key mismatch (other low bits, or both limited members)
                                   and a DGID that no valid entry holds (a foreign address, or one
                                   in an entry whose valid flag is clear): every frame is dropped
                                   and counted once in ``COUNTERS[26]`` or ``COUNTERS[10]``, and
                                   the requester ends in ``RETRY_EXC_ERR``
``path_migration``                 Retries run out with the path Armed: the alternate path carries
                                   the message, path migrated on both QPs, and a second run-out
                                   ends in Error after exactly the retry count
``mig_request``                    B's QP Armed with a drawn alternate path. Requests without
                                   MigReq change nothing. A then moves through SQD onto the mirror
                                   of B's alternate path and to Migrated, so that every request
                                   carries MigReq from the new path: B raises path migrated, its
                                   answers switch once to the alternate path's fields and stay
                                   there, and ``QUERY_QP`` shows Migrated and the alternate path
                                   line (SL, static rate, timeout and P_Key index included). A
                                   second pair whose responder is in Rearm sees requests with
                                   MigReq from the old path and keeps its state, path and events
``static_rate_pacing``             A paced QP sends at most 64 bytes per rate-table entry cycles
``dr27_paced_message``             A paced 70,000-byte Write at PMTU 1024 with a move to SQD after
                                   its first packet: all 69 packets at the rate, the drain after
                                   the Write Last, nothing sent in SQD, the next Write after RTS
                                   (DR-27)
``drr_sl_shares``                  Quanta of 4 KB and 12 KB on a slowed port: a 3:1 share (0.65 to
                                   0.85)
``dr18_pinned_set``                Eight QPs of one set loop on RNR NAKs, and a ninth QP of the set
                                   still serves inbound Writes (DR-18)
``dereg_during_read_place``        A 100-byte Read, then a 256 KB Read into one region and a
                                   100-byte Read at PMTU 4096. ``DEREG_MR`` of the region 0 to 400
                                   cycles after one of responses 52 to 64 reaches A. The 256 KB Read
                                   must end with ``LOC_PROT_ERR`` and the third be flushed, or both
                                   succeed, with no byte placed after the result and no hang
``dereg_in_flight``                ``DEREG_MR`` of a Write target with Writes in flight: success up
                                   to one ``REM_ACCESS_ERR``, flushes, no write after the command
``dereg_during_walk``              Writes eight pages apart into a 2 MB key, and ``DEREG_MR`` of it
                                   while a page-table read under the key is outstanding at B's AXI
                                   port. No access under the key may be open when the result is
                                   read, and no byte of the region may change afterwards. Two rounds
                                   (DR-16)
``dereg_queued_writes``            B's write address channel held closed while A's Writes into a key
                                   of B arrive, ``DEREG_MR`` of the key issued, and the channel opened
                                   500 to 3,000 cycles later. Writes under the key must be issued
                                   after the channel opens, all must have their responses before the
                                   result, and no byte of the region may change afterwards
``dereg_reuse_va``                 Writes and Reads through a local and a remote key, then
                                   ``DEREG_MR`` of both and ``REG_MR`` at the same VAs on other pages,
                                   once under a new key variant and once under the same key, each
                                   followed by the same traffic
``cache_churn``                    4,096 QP pairs, 16 QPs to each cache set of both engines, one or
                                   two Sends or Writes each way on every pair, posted and rung in a
                                   random order. Each engine must count at least 2,048 context
                                   fetches and 2,048 writebacks
``xlat_thrash``                    1,024 QP pairs, each QP with its own 8 KB key. Writes and Reads
                                   each way in two rounds, about 3,000 live pages per engine against
                                   1,024 translation entries. Each engine must count at least one
                                   page-table read per key
``qp_transitions``                 From Reset, Init, RTR, RTS, SQD and Error: every transition that
                                   is not allowed, every forbidden and every missing mask bit, a
                                   wrong ``CUR_STATE`` and every range limit, singly and in the
                                   order of the checks, each with its status and no change to the
                                   QP. Each allowed transition is then made with random optional
                                   attributes, and ``QUERY_QP`` must show them
``tx_gapless_lanes``               Multi-packet Writes and Sends, a go-back-N resend after a lost
                                   frame and Read responses both ways, with ready gaps on every
                                   AXI channel and a stalled MAC. The MAC model fails the run on
                                   any gap inside a frame, and each lane must have carried traffic
``fence_after_read``               A 64 KB Read, then a fenced Send and a fenced Write of bytes the
                                   Read placed, then another 64 KB Read with an unfenced Send and
                                   Write behind it, once without and once with link loss. The
                                   first packet of a fenced WR must leave after the Read's
                                   responses have all arrived in PSN order
``fence_read_restart``             A Read of 3 to 24 responses, then a fenced Send or Write of bytes
                                   the Read placed, a fenced Read or a fenced Fetch and Add, then
                                   unfenced WRs. One response in the middle of the Read is lost in
                                   the first round, so the Read restarts on the gap, and its last
                                   response in the second, so it restarts on the ACK timeout
``fence_rnr_rewind``               A Read, a Send that finds no receive, a Read or Atomic that the
                                   RNR NAK releases, a fenced WR behind it and an unfenced Write.
                                   With RNR retry 7 the receive is posted after 1 to 3 RNR NAKs,
                                   and the Send must be sent once per RNR NAK plus once. With RNR
                                   retry 1 to 3 the count runs out, the Send fails with
                                   ``RNR_RETRY_EXC_ERR`` and the rest are flushed, and neither the
                                   fenced WR nor the one after it may ever leave. No packet may
                                   leave inside an RNR backoff
``fence_flush_error``              A Read, then an Atomic, each with every request of its QP dropped
                                   on the link, a fenced WR of a drawn opcode and two unfenced WRs
                                   behind it. MODIFY to Error 0 to 6,000 cycles after the request
                                   first left, then two more WRs. Every WR must complete with
                                   ``WR_FLUSH_ERR`` in posting order, and none behind the Read or
                                   Atomic may leave
``fence_after_atomics``            Two to five atomics on one remote word, then three to six fenced
                                   WRs in a row (Writes and Sends of the value the atomic before
                                   them returned, fenced atomics on the same word and fenced
                                   Reads), then unfenced WRs, once without and once with link loss
``ack_timer_long_read``            A Read of at least 4 MB at PMTU 256 whose transfer outlasts its
                                   ACK timeout (32,768 cycles as 512 to 8,192 ticks of a drawn
                                   ACK tick) must be requested once
``read_cut_timeout``               Two Reads of 2 to 24 responses, each with a fenced Write behind
                                   it, whose responses are dropped from a drawn PSN on, under a
                                   drawn ACK tick. Every restart asks for the first missing PSN
                                   with the address and length moved past the responses received,
                                   the first no sooner than the ACK timeout after the last response
                                   and each later one no sooner than the timeout after the one
                                   before. When every answer is lost, the Read is restarted
                                   exactly retry count times and fails with ``RETRY_EXC_ERR``,
                                   and the fenced Write never leaves and is flushed. When the link
                                   passes the answers to a drawn restart within the count, the
                                   Read is restarted exactly that many times and both WRs complete
``flush_done_order``               WRs posted and rung while every request is dropped, MODIFY to
                                   Error with the event FIFO read as the command runs, then more
                                   WRs. Every flush CQE below the producer index of the move must
                                   be written before the flush done event is read, and the event
                                   must be raised once
``modify_near_internal_error``     Six rounds of a Write with a wrong rkey variant and a
                                   MODIFY_QP (to Error, RTS to RTS or to SQD) submitted 0 to 399
                                   cycles after the remote-access NAK leaves B. To Error must
                                   return ``OK``, the others ``OK`` or ``BAD_STATE``. Both QPs end
                                   in Error, every WR completes once, one QP error event each
``command_limits``                 ``ID``, ``CAPS``, ``CTRL`` and ``STATUS``, NOP, unknown opcodes,
                                   and every refusal of ``CREATE_QP``, ``QUERY_QP``,
                                   ``DESTROY_QP``, ``CREATE_CQ``, ``DESTROY_CQ``, ``REG_MR`` and
                                   ``DEREG_MR`` that the interface specification gives. Then
                                   commands are submitted with their results unread until
                                   ``CMD_FREE`` stays 0. One more submit must be ignored and set
                                   ``STATUS[0]``, every accepted command must return its result in
                                   order, the event FIFO must keep the first 16 command-done events
                                   with their results, count the rest in ``COUNTERS[52]`` and
                                   request its vector once
``paced_sl_mix``                   Three paced QPs, one of them on a ``RATE_TABLE`` entry above
                                   65,535, and three unpaced QPs on drawn SLs with drawn quanta
                                   (some of them 0). The unpaced QPs run every opcode with fenced
                                   WRs, one of them at max_rd_atomic 1, and a QP rung in Init and
                                   RTR must send nothing until RTS. Each message of a paced QP must
                                   leave no sooner than its doorbell plus the charges of the
                                   messages before it (interface specification, section 7.3)
``atomic_host_error``              An inbound atomic whose host access gets an error response
                                   (SLVERR or DECERR) on its read data, its write or both:
                                   remote-operational NAK, ``REM_OP_ERR``, both QPs to Error, the
                                   WRs behind it flushed. Two rounds on fresh pairs
``ack_timer_read_cut``             Two Reads of 8 to 64 responses whose responses are dropped from
                                   a drawn PSN on, once for a drawn span of ACK timeouts and once
                                   for ever, under a drawn ACK tick. Every resend asks for the
                                   first missing PSN with the remaining length, the first no
                                   sooner than the ACK timeout after the last response. The first
                                   Read completes within its retry count, and the second fails
                                   with ``RETRY_EXC_ERR`` after exactly retry count resends
``read_cut_by_error``              B answers a 1 MB Read at PMTU 4096 with two 64 KB Reads queued
                                   behind it, and its QP moves to Error after 48 responses. In the
                                   30,000 cycles after the command returns B may send at most 13
                                   frames (the ten 4 KB responses that fill the 40 KB response
                                   payload buffer and three in the way to the port), none toward
                                   QPN 0, and ``DESTROY_QP`` must then return ``OK``
``read_cut_by_reset``              The same with a move to Reset
``read_dup_order``                 B's host reads take 1,500 cycles. Read 1 (32 responses at PMTU
                                   256) and Read 2 (8 responses) are sent together, and a copy of
                                   Read 1's request from its PSN + 10 reaches B after 3 responses.
                                   No response of Read 1 may leave after one of Read 2, unless A
                                   asked for Read 1 again before it
``place_write_error``              The host answers the placement write of a 700-byte Read's data,
                                   of a Fetch and Add's original value and of a Compare and Swap's
                                   with SLVERR. The WR completes with ``LOC_QP_OP_ERR``, the QP
                                   moves to Error and the 64-byte Read behind it is flushed
``fatal_nak_order``                At PMTU 512 a 1,500-byte Read whose last response is lost, a
                                   100-byte Write with an rkey that B refuses and a Send, rung
                                   together. B's remote-access NAK at the Write's PSN completes
                                   the Write with ``REM_ACCESS_ERR``, the Read with
                                   ``WR_FLUSH_ERR`` and the Send with ``WR_FLUSH_ERR``
``resend_gather_error``            A four-packet Send at PMTU 256 whose fourth packet is lost once,
                                   and a Write behind it. The source page answers reads with
                                   SLVERR from the moment that packet has left, so the gather read
                                   of the resend fails. The Send completes with ``LOC_PROT_ERR``,
                                   the Write is flushed, and no assertion may fire
``ack_behind_read_place``          Four groups of a Read of 3 responses, a Fetch and Add, a
                                   three-packet Write, Reads of 4 and 8 responses and a Send at
                                   PMTU 256. The Write's own ACK is removed on the link, as a
                                   responder that coalesces it into the next ACK would, so the
                                   Send's ACK covers the Write while the Reads' responses are
                                   placed. No request may be resent. A second round adds 4 %
                                   duplicates in both directions
``ack_past_dropped_read``          Six pairs with random WRs of every kind both ways (half of them
                                   up to 512 bytes, half up to 16 KB), retry count 7, and 2 % of
                                   A's answers (ACKs, read responses and atomic acknowledges) lost
                                   on the link. Every WR must complete. The suite posts 24
                                   messages per QP and direction (plusarg ``recovery_messages``)
``request_loss_replay``            The same traffic with 2 % of A's requests lost instead
``unkind_host_timing``             The same traffic on a perfect link with R held for 2,000 cycles
                                   and B for 2,500 in every 20,000, AR, AW and W ready 60 % of the
                                   cycles, read data interleaved between IDs and the MAC's TX held
                                   for 3,000 cycles in every 20,000, on both engines
``ack_past_room_drop``             At PMTU 4096 one QP sends a 64 KB Read, a Read of 2 responses,
                                   a Compare and Swap, a Send and a 14,884-byte Write with one
                                   doorbell while A's host holds every write response for 24,000
                                   cycles. The first Read's responses fill A's RX buffer, so A
                                   drops the second Read's responses for room, while the atomic
                                   acknowledge and the ACKs, which take no row, cover that Read.
                                   Responses of the second Read must have reached A and
                                   ``COUNTERS[14]`` of A must have counted drops during the hold.
                                   Every WR must then complete with ``SUCCESS``
``atomic_replay_room_drop``        The same with a Fetch and Add and a Send, a Write and a Send
                                   behind it, 2 % of A's requests lost and the first copy of the
                                   last Send lost
``read_replay_room_drop``          The same with a Fetch and Add, a 14,884-byte Write, a one-packet
                                   Read and a Send behind the held Read on a perfect link, AR, AW
                                   and W ready 60 % of the cycles and read data interleaved on both
                                   engines, and the R and B holds of ``unkind_host_timing`` on B's
                                   host and its MAC holds on both engines
``rx_room_host_timing``            The traffic and host timing of ``unkind_host_timing`` with host
                                   write responses after 1,100 cycles on both engines, so that
                                   the placement writes hold receive buffer rows and the engines
                                   drop received frames for room (``COUNTERS[14]``). The link
                                   loses nothing, so every WR must complete and a
                                   ``RETRY_EXC_ERR`` on either engine fails the run
``rx_room_lost_answers``           The host timing of ``rx_room_host_timing`` with 2 % of A's
                                   answers lost on the link, so that none of A's requests and none
                                   of the answers to them is lost. Every WR must complete, and a
                                   ``RETRY_EXC_ERR`` on A fails the run
``rx_room_read_resend``            Twelve pairs at PMTU 1024 to 4096. B sends 20 Sends of up to
                                   8 KB on each pair at static rate code 60 while A posts 24 WRs,
                                   half of them Reads of more than one response up to 16 KB and
                                   the rest Sends, Writes and atomics of up to 2,000 bytes (one in
                                   eight up to 20,000), with retry count 7 and an ACK timeout of
                                   2,048 cycles. A's host answers reads after 40 to 600 cycles and
                                   writes after 8,000, holds R for 2,000 and B for 5,000 cycles in
                                   every 20,000, is ready on AR, AW and W 60 % of the cycles and
                                   interleaves read data, and A's MAC holds TX for 3,000 cycles in
                                   every 20,000. B's host answers after 40 and 100 cycles. B's
                                   Sends fill A's RX buffer, so A drops answers to its own
                                   requests for room. The link loses nothing, so every WR must
                                   complete with ``SUCCESS`` and a ``RETRY_EXC_ERR`` on either
                                   engine fails the run. The run prints ``COUNTERS[14]`` and
                                   ``COUNTERS[15]`` of both engines, how many of A's Read
                                   requests B took at its receive port, how many of them were
                                   copies inside an earlier one, and how long B took to send its
                                   first response at or after each copy's PSN, and with
                                   ``+drop_probe`` the answers dropped per QPN and the PSN
                                   dropped most often. It
                                   fails if the probe's counts differ from the counters. The
                                   values above are the defaults of plusargs (``room_pairs``,
                                   ``room_sends``, ``room_requests``, ``room_send_bytes``,
                                   ``room_read_bytes``, ``room_pace_code``,
                                   ``room_write_latency``, ``room_write_hold``,
                                   ``room_hold_period``, ``room_ack_cycles``, ``room_delay``).
                                   Further plusargs, all off by default, give the form run at
                                   the layout configuration (section 4.6)
``atomic_answer_lost``             A Write, an atomic, a Send, a 14,884-byte Write and a Send on
                                   one drawn pair with retry count 7, rung together. The atomic
                                   acknowledge is lost on the link a drawn 1 to 6 times while B
                                   acknowledges the later WRs. The atomic request must leave once
                                   more than its acknowledge was lost, and every WR must complete
                                   with the model's result, the atomic executed once. One round
                                   with a Fetch and Add and one with a Compare and Swap
``atomic_answer_always_lost``      A Write, a Fetch and Add and three Writes on a pair with a
                                   drawn retry count of 1 to 7. Every copy of the atomic
                                   acknowledge is lost while B acknowledges the later Writes. The
                                   atomic must complete with ``RETRY_EXC_ERR`` and the Writes
                                   behind it with ``WR_FLUSH_ERR``, B must answer every copy, and
                                   B's target must hold the original value plus the add value.
                                   The atomic request must leave at least retry count plus one
                                   times, and at most retry count times after the last ACK of a
                                   PSN never acknowledged before, which is progress also past
                                   the owed atomic. A resend whose restart an earlier ACK past
                                   the atomic started, and that leaves after that last ACK, is
                                   not counted
``imm_wire_order``                 A Send with Immediate whose WQE bytes 4 to 7 are 11 22 33 44 and
                                   Writes with Immediate of 0 bytes and of one PMTU plus 88 bytes,
                                   solicited, then an unsolicited Write and Send with Immediate.
                                   The last or only packet of each must carry ImmDt in WQE byte
                                   order and SE equal to the solicited flag. A Send with Immediate
                                   from B is delivered with ImmDt 55 66 77 88, and A's receive CQE
                                   must hold those bytes at offsets 12 to 15
``reset_reuse_qp``                 Traffic both ways on a pair, both QPs moved to Reset and back to
                                   RTS with new PSNs, then a Send, Write, Read or Fetch and Add at
                                   SQ index 0 and Sends with Immediate both ways. ``QUERY_QP``
                                   before and after must show the QPN, destination QPN, PMTU, PD,
                                   CQs, queue bases and sizes and signal-all flag the QP was created
                                   and connected with. Every frame of the pair after the move back
                                   carries MigReq exactly when its sender's migration state is 0
``flush_done_fetched``             Three to seven signaled Reads in flight with every answer lost
                                   and no ACK timer, so that every WR is fetched at the move to
                                   Error. Host write latency 30 cycles, then 800 to 2,500, then 18
                                   to 28 QPs with their own send CQs moved back to back. Flush done
                                   of each QP must enter the event FIFO no sooner than the write
                                   response of its last flush CQE. The entry is taken from the
                                   event-vector MSI-X request when the FIFO was read empty just
                                   before, and from the read of the event otherwise
``recv_flush_cut_send``            A Send completes, then a 16-packet Send is cut by the link after
                                   2 to 14 packets while B holds its receive WR and two more. B is
                                   moved to Error and one more receive WR is posted. Every receive
                                   WR from the cut one on completes with ``WR_FLUSH_ERR`` in posting
                                   order, and A's Send fails with ``RETRY_EXC_ERR``
``post_after_reset``               Right after the first reset and again right after a reset of A
                                   alone: tables, two CQs, one key per engine, a pair in RTS and
                                   four 100-byte Sends of two SGEs with one doorbell, rung within
                                   5,000 cycles of the reset. Host reads answer in 20 to 60
                                   cycles, so that the ACKs return while the engine still fills
                                   its tables. Every WR completes and no design assertion fires
``window_wait_flush``              A Read of 2^31 - 512 bytes at PMTU 256 whose request is lost,
                                   with no ACK timer, and a three-packet Send behind it that must
                                   stay held at the 2^23 PSN window for 6,000 cycles. After a move
                                   to Error the Read and then the Send complete with
                                   ``WR_FLUSH_ERR`` and flush done follows, within 50,000 cycles
``window_hold_flush``              The case of ``window_wait_flush`` with an ``SL_QUANTUM`` of 0 on
                                   the QP's SL, so that the SL keeps no debt from the Read and the
                                   Send is offered and held at the 2^23 PSN window. The same checks
``credit_wait_flush``              QP A with max_rd_atomic 1 has a Read whose request is lost and,
                                   behind it, a second Read or (by seed) a fenced Send that must
                                   stay held for a Read credit. QP X on the same SL then sends a
                                   lost Read of 2^31 - 512 bytes, which leaves the SL about 2^31
                                   bytes in debt. Both QPs are moved to Error, and every WR of both
                                   completes with ``WR_FLUSH_ERR`` in posting order and flush done
                                   follows for each, within 50,000 cycles
``held_flush_debt``                A Read of 2^31 - 512 bytes at PMTU 4096 whose request is lost
                                   leaves its SL, with a quantum of 64 bytes, in debt. A Send and
                                   a Write rung behind it stay held
``held_flush_window``              The Read of ``window_wait_flush`` on an SL with a quantum of 0,
                                   with a three-packet Send and a Write held at the 2^23 PSN window
``held_flush_read_limit``          max_rd_atomic (1 to 4) unanswered Reads, then a Read or atomic
                                   held for a credit, a Send and a Write
``held_flush_fence``               One or two unanswered Reads or atomics, then a held fenced Send,
                                   Write or Read, a Send and a Write
``held_flush_paced``               A Write of 4 to 8 packets on a QP paced at 65,535 cycles per 64
                                   bytes, stopped after its first packets, then a Send and a Write
``held_flush_rnr``                 A Send answered with an RNR NAK under endless RNR retry and a
                                   6.4-million-cycle delay, then a Write and a Send rung during
                                   the wait
``held_flush_records``             Two QPs hold the 4,096 SGEs of the tracker with 256 unanswered
                                   Writes of 16 SGEs, then a third QP's Write, Send and Write wait
                                   for a record
``held_flush_sqd``                 Four Writes rung and the QP moved to SQD after the first packet,
                                   then a Send and a Write rung in SQD
``error_after_refused_record``     Filler Writes of 16 SGEs on eight QPs leave 24 to 160 tracker
                                   SGEs free, then 18 to 28 held QPs post 3 to 7 signaled Sends,
                                   Writes and Reads of 1 to 400 bytes, and every QP is moved to
                                   Error back to back with CQE writes after 800 to 2,500 cycles.
                                   Every WR completes once, in posting order
=================================  =================================================================

A suite line whose name ends in ``@asap7`` (for example
``send_basic@asap7``) runs that test on ``top_asap7``, the same testbench
built with ``NR_ASAP7`` and the macro models of ``rtl/asap7_models.f``, so
that every RAM over 4,096 bits is built from macro tiles as in synthesis.
The suite runs ``send_basic``, ``backpressure`` (seed 1, with its MAC stalls)
and ``tx_gapless_lanes`` this way. Between them they send back-to-back
Sends under one doorbell, multi-packet Sends and Writes, and frames held by
a stalled MAC, which is where a RAM read word must hold across later
writes. ``make test TEST=send_basic@asap7`` runs one such line.

Each test draws the driver's run-time values from its seed: PMTU 256 to
4096, IPv4 or IPv6, 1 to 16 SGEs, signal-all or per-WR signaling,
Read/Atomic depths of 1 to 16 and a start PSN anywhere, half of the time a
few packets short of wrap. The following tests fix some of them for their
purpose.

=================================  ==============================  ===================================
Test                               Fixed values                    Reason
=================================  ==============================  ===================================
``send_basic``, ``write_basic``,   Every value                     The driver sequence of the
``read_basic``                                                     requirements
``psn_wrap_mid_message``           Start PSN, PMTU 256 and 4096    The PSNs must wrap inside each
                                                                   message
``paced_sl_mix``                   Sends and Writes on the paced   A paced message must have a byte
                                   QPs                             count
``perf_write_4k``,                 PMTU 4096, IPv4, 1 SGE,         The conditions of the stated
``perf_small_writes``,             per-WR signaling                figures
``perf_nak_restart``,
``perf_read_64k``
``dr24_read_posted``,              PMTU 4096                       The review case (DR-24)
``dr24_read_reservation``
``dr02_credit_wake_race``          max_rd_atomic 1                 The review case (DR-02)
``atomic_dup_after_later``         max_rd_atomic 4 to 16           Four atomics must be outstanding
``read_depths``                    Depths 1, 16 and one between    The depths under test
``write_unaligned_pages``          16 SGEs                         The case under test
``rnr_psn_wrap``                   PMTU 256, start PSN             The PSNs must wrap in the Send
``retry_exhausted``                PMTU 1024, IPv4, one SGE        A resend must be gathered within
                                                                   the test's ACK timeout of 512
                                                                   cycles
``ack_timer_long_read``            PMTU 256 for the long Read      The Read must outlast its timeout
``modify_near_internal_error``     Signal-all                      The outcome of a raced move is
                                                                   checked on every WR
``fence_rnr_rewind``               Minimum RNR timer 31, RNR       The backoff must outlast the
                                   retry 7 or 1 to 3, Read/Atomic  posting of the receive, and two
                                   depth at least 2                Reads or Atomics are outstanding
``read_cut_by_error``,             PMTU 4096, IPv4, signal-all     The Read must outlast the move
``read_cut_by_reset``                                              by far
``read_dup_order``,                PMTU 256, IPv4                  The PSNs of the cases under test
``ack_behind_read_place``
``fatal_nak_order``                PMTU 512                        The case under test
``resend_gather_error``            PMTU 256                        The case under test
``flush_done_fetched``             ACK timeout code 0, Reads, one  Every WR must stay in flight until
                                   SGE, per-WR signaling           the move, with one CQE each
``recv_flush_cut_send``            PMTU 256 to 1024, retry count   The Send must have 16 packets, and
                                   1, signal-all                   A must give up soon after the cut
``post_after_reset``               100-byte Sends of two SGEs,     The case under test
                                   host read latency 20 to 60
``window_wait_flush``,             PMTU 256, ACK timeout code 0,   The Read must take 2^23 - 2 PSNs
``window_hold_flush``              one SGE                         and stay outstanding
``credit_wait_flush``              PMTU 256, ACK timeout code 0,   The long Read must take 2^23 - 2
                                   one SGE, max_rd_atomic 1 on A   PSNs, and A's second WR must
                                                                   wait for a credit
``held_flush_*``                   ACK timeout code 0 on A         Every unanswered request must
                                                                   stay outstanding
``held_flush_debt``                PMTU 4096, SL quantum 64        The SL must stay in debt far
                                                                   longer than the flush bound
``held_flush_window``              PMTU 256, SL quantum 0          As ``window_wait_flush``, without
                                                                   SL debt
``held_flush_paced``               PMTU 256, ``RATE_TABLE`` entry  The next packet must be due long
                                   65,535                          after the flush bound
``held_flush_rnr``                 RNR retry 7, A's RNR delay      The wait must outlast the test
                                   100,000 ticks
``held_flush_records``             16 SGEs on the filler QPs       The fillers must take the whole
                                                                   SGE pool
=================================  ==============================  ===================================

The ``fence_*`` tests share one check at engine A's stream ports. The PSNs of
each WR are computed as it is posted, a Read taking one PSN per response. A
fenced WR must leave (first beat of its first packet) after the last beat of
the response that completes each earlier Read and Atomic of its SQ in PSN
order, as the requester's receive port saw it. A WR that a flush completes
must never leave. For a fenced WR directly behind a Read or Atomic, the time
from that response to its first beat is printed, and the test ends with one
``[perf]`` line giving the range of these delays. A delay above the following
bound fails the test. The bound is reasoned from the wake path of the
architecture, not measured. For a fenced Read or Atomic it is the placement
write of the last response and its write response, two host reads (the
translation of the last placed page, and a new read of the fenced WQE, for
which no tracker record exists while the fence waits), one packet of payload
beats, and 400 cycles for the receive pipeline, the wake, the grant and a
frame already on the wire. A fenced WQE with more than one SGE takes one more
host read for its SGEs past the first 64 bytes (interface specification,
section 5.1). A fenced Send or Write adds the translation and the payload
read of its gather and a second packet of beats. At the default latencies of
480 and 100 cycles the bound is 1,524 cycles for a Read or Atomic and 2,548
cycles for a Send or Write, and 2,004 and 3,028 cycles with more than one
SGE.

The ``held_flush_*`` tests bring a QP of A into one state in which the
interface specification holds its next message back, with further WRs rung
behind it. The link drops every frame from A toward the peer (except in
``held_flush_rnr``), so no request is answered. The held message must not
have started 4,000 cycles after its doorbell. The QP is then moved to Error,
and the model predicts a ``WR_FLUSH_ERR`` completion for each of its WRs in
posting order. Flush done must be raised within a bound, and must not be read
from the event FIFO before every one of those CQEs is in the CQ. The bound
allows, one after another, a WQE read and a CQE write for every WR and one
more host read, and 2,000 cycles for the pipelines and the event read. At
the default latencies of 480 and 100 cycles that is 4,320 cycles for three
WRs. The move to SQ Error is not tested, because no transition of section
4.3 of the interface specification leads to it and no error in section 10
enters it, so the testbench cannot reach that state.

The measuring tests take their figures at the stream ports. The MAC model
records, for each frame, the cycle of its first and last transmitted beat, or
the cycle its last beat was accepted on the receive port. The host reads of
these runs return after 480 cycles, and the MAC model paces at 200 Gb/s with
20 bytes of preamble and gap and 4 bytes of FCS per frame. A bandwidth window
starts at the first beat of the first frame that begins 2,000 cycles after
the first frame of the run, and ends at the first beat of the first frame that
begins after half of the QPs have sent their last packet. At least half of
the QPs therefore have data queued throughout the window, whichever order the
scheduler serves them in. The figure is the payload of the frames that begin
inside the window over 64 bytes per cycle of the window. The small-Write rate
is taken over the middle three quarters of the measured packets, and the run
fails if either engine fetched a context during the measured rounds. A window
shorter than 20,000 cycles fails the test, as does a missed target. Each
measuring test prints one line that starts with ``[perf]``, gives the figure,
its target and the window, and ends with ``met`` or ``missed``.

The measuring tests take the following plusargs, so that a shorter or smaller
case can be run while a larger one fails.

==================  ===========================================================
Plusarg             Effect
==================  ===========================================================
``perf_qps``        QP pairs (64 for ``perf_write_4k``, 1,024 for
                    ``perf_small_writes``, 16 for ``perf_read_64k``)
``perf_messages``   Messages per QP (1, 12 and 4 in the same order)
==================  ===========================================================

``make soak``, outside CI, runs the soak list. Its ``soak`` test sends 50,000
Sends, Writes, Reads and atomics from A over 64 QPs with random drops,
duplicates, delays and ICRC damage, in rounds that fit the work queues, and
the other lines are the full forms of the tests of section 4.2. ``make soak
SOAK_MESSAGES=n`` runs the ``soak`` line with n messages, and ``make soak
TEST=name`` runs one line.

4.1 Running checks
------------------

The following invariants are checked while every top-level test runs, at the
moment the access or frame is seen, and not only at the end.

- Host accesses. Every AXI read and write burst of an engine must lie within
  an area its driver handed to it: the context images, a CQ ring, an SQ or RQ
  ring, a page table, or the pages of a registered memory key, and the key's
  PD must be a PD of one of the engine's QPs. Bursts are compared line by line,
  because they move whole 64-byte beats. The AXI port does not name the QP
  that issues an access, so the PD of that QP itself is not compared.
- Completion order. Every CQE write is decoded as it is written. The send
  CQEs and the receive CQEs of one QP must carry WQE indices that only move
  forward, so a CQE written twice or out of posting order fails at once. A
  QPN that is created again starts from WQE index 0. That
  every predicted CQE appears is checked by the reference model at the end.
- Single execution. Each Send or Write arms the bytes it will place in the
  responder's memory, and every armed byte may be written once per message
  that targets it. A duplicate that is executed again writes a byte whose
  credit is spent and fails the test. Atomics are checked by the reference
  model through the target value and the returned original value.
- Retry counts. At the requester's stream ports, a Read request stands for the
  PSNs of all its responses. A request whose PSN is neither above the highest
  PSN sent nor above the last PSN of the request before it starts a resend, so
  a Read reissued from inside its own range counts too. A resend after an RNR
  NAK is not a restart. The requester reads the NAKed WQE again from its SQ
  ring after the backoff, while a restart resends from its tracker records, so
  a resend counts against the RNR retry count when an RNR NAK arrived since
  the previous resend and the QP's SQ ring was read after both the first such
  NAK and the QP's previous request. Every other resend is a restart and
  counts against the retry count. An RNR NAK that the engine dropped for want
  of room is therefore followed by a timeout restart that is counted as one.
  The rule would misread such a restart if a WQE read of the QP for a WR that
  then stays unsent fell between the dropped NAK and the restart. Both counts
  are cleared when the oldest unacknowledged PSN advances: by a read response
  at exactly the next PSN, or by an ACK, atomic acknowledge, RNR NAK or
  sequence-error NAK that covers new PSNs. An ACK covers nothing at or past
  the oldest Read whose responses have not all arrived, and a read response
  out of order is not progress, because the requester drops both while it
  restarts. An ACK or sequence-error NAK past that Read whose PSN is newer
  than every PSN acknowledged at the port before still clears both counts,
  because the interface specification (section 9.4) counts it as progress.
  A restart begins where the requester has taken every answer before it, so
  at each restart the check sets its acknowledged PSN to the PSN before
  the restart and forgets the Reads at or below it. The PSN moves back when
  the engine dropped a received frame it could not store, and such a frame is
  then counted only when it arrives again. It moves forward when the engine
  kept the responses of a Read taken before an earlier restart while the
  resent ones were lost. A forward move clears both counts, because the
  requester has acknowledged PSNs that the check still held open. A resend
  after an RNR NAK leaves the acknowledged PSN as it is. Neither count may
  pass its limit, and a WR that fails with ``RNR_RETRY_EXC_ERR`` must do so
  after exactly the programmed number of resends after RNR NAKs, with an RNR
  NAK after the last resend. The restarts are also counted from the last time
  the newest PSN acknowledged at the port advanced, which no restart takes
  back, so an ACK that only repeats an acknowledged PSN is no progress there.
  A WR that fails with ``RETRY_EXC_ERR`` must find at least the programmed
  number of such restarts. The engine's own count can be lower when it
  dropped the first copy of an acknowledgement for want of room. A QPN that
  is created again starts with fresh counts. A test whose link loses none of
  an engine's requests and none of the answers to them, with every peer QP in
  RTS, marks that engine, and a ``RETRY_EXC_ERR`` there fails whatever the
  count, because a frame that either engine drops for want of room must be
  recovered by the resends (interface specification, sections 2.2 and 10).
  ``unkind_host_timing`` and ``rx_room_host_timing`` mark both engines,
  ``ack_past_dropped_read`` and ``rx_room_lost_answers`` mark A, and
  ``request_loss_replay`` marks B. A path migration starts both counts again,
  as the specification requires. It is seen at the ports as the first request
  of the QP with MigReq set after requests without it, and that resend on the
  new path is not counted as a restart.
- Restart PSNs. The probe ``nr_tb_answers``, bound into ``nr_rtx``, reports
  every answer that ``nr_ctx`` passes to ``nr_rtx`` in the cycle it first
  reaches the tracker's decision stage. The answers that the engine dropped
  for room or at lookup are therefore left out, and an answer counts from
  the cycle the requester acts on it. An answer can wait in the tracker's
  input queue longer than the 1,024 cycles allowed below, while it or the
  response ahead of it waits for placement room or for a placing Read. From
  them the check keeps for each requester QP the oldest unacknowledged PSN,
  which never passes the next answer owed by the oldest Read or Atomic. The first PSN of
  every restart must follow a cause that allows it: a sequence-error NAK, a
  read-response gap, an ACK or atomic acknowledge past an owed Read or
  Atomic, or an ACK timeout once the QP has gone its timeout without
  progress, with 1,024 cycles allowed from the decision to the first beat
  beside every cycle in which the transmit port held tready low over the
  QP's timeout before it. Each cause allows one restart. The ACK timer
  starts again with the first packet of a restart on the timeout of the
  current stretch. A restart on an earlier timeout, which progress has
  overtaken since, leaves the timer as that progress armed it. An ACK that
  repeats a PSN that a read response or atomic acknowledge acknowledged is
  not progress. A resend may skip the PSNs whose acknowledges the engine
  took while it ran, so a resend that goes on at a later PSN with no
  unacknowledged PSN before it is not a restart and is counted apart. The
  cases that the interface specification leaves open are accepted and
  counted apart: a restart that waited may begin
  at its cause's PSN or at the oldest unacknowledged PSN when it leaves, a
  restart may begin at a Read or Atomic that has all its answers but is still
  writing its data, and a new request may leave inside a resend. A resend
  after an RNR NAK, which can begin at the first PSN of the NAKed message,
  and a resend on a migrated path are not checked. A mismatch is
  printed with both views (answers taken and answers at the receive port)
  and fails the run at its end.
- Immediate data. Every request with ImmDt that an engine sends is matched
  with a Send or Write with Immediate posted on its QP. The four ImmDt bytes
  must be WQE bytes 4 to 7 in that order, and the SE bit must equal the WR's
  solicited flag (interface specification, section 5.1). Every posted WR of
  the QP is a candidate, because a resend repeats an older message. A
  mismatch is printed when it is seen and fails the run at its end.
- Accesses under a key. Each AXI read and write is held per ID from its
  address handshake to its last read beat or its write response, with the
  key whose pages or page table it touches. A test can ask how many are open
  under a key, page-table reads counted apart, and how many have been issued
  under it. A test can also hold a host memory model's write address channel
  closed. The cycle of every write response to a CQ ring is kept per CQ, so
  a test can time an event against the write responses of its CQEs.

With ``+read_copy_check``, copies of Read requests are also checked at the
ports of engine B. A copy is a Read request that ends at the last PSN of a
Read that B has already received. Take a copy that arrives while no response
of its Read at or after its PSN has left B, and whose first such response
leaves more than 36 cycles after the copy entered the response unit
(``rsp_op``). Each response PSN from the copy's own on must then leave B once.
The watch ends when a later copy of the Read arrives after such a response
has left, or is answered within those 36 cycles, because that copy may ask
for them again. The 36 cycles are twice the largest time from a read
response's first offer on the response lane to its first beat at the port
(18 cycles in ``read_dup_held`` seeds 1 to 6), so a response handed on
before the copy got there is not counted against it. The probe
``nr_tb_lanes``, bound into ``nr_top``, records the lane offers and the
copies' entries. A run that measures a longer lane time fails, and so does
a run in which no copy met the condition or a read response at the port
matched no offer of the lane. The check prints the time from each copy's
arrival to B's first response at or after its PSN (median and maximum).

4.2 Flow probe
--------------

A probe module (``nr_tb_flow``) is bound into each ``nr_top`` from the
testbench and reads only signals that ``nr_top`` wires between its units and
its ports. For every valid/ready interface between units, each AXI4 channel,
the address channels of the AXI4-Lite port, both streams and ``msix`` it
counts transfers (valid and ready) and blocked cycles (valid without ready).
Idle cycles (no valid) are the rest. A channel without a ready signal counts
as always ready. It also keeps running counts of occupancy that can be derived
at the unit ports, and every ``flow_period`` cycles (256 by default) it stores
a snapshot of all counts and the number of slots held by each unit. A test
starts the history and prints a table for any window, which is taken at the
snapshots inside it. The perf tests print one for their measurement window,
every test prints one from ``soak_flow_cycle`` on when that is set,
and ``rnr_record_starvation`` prints one for its completion phase, together
with the write cycle of each send CQE of engine A and the number of earlier
CQEs the driver had not yet read at that write. The counting costs two
increments per interface and cycle.

The occupancy figures are the following.

====================================  =====================================================
Figure                                Derived from
====================================  =====================================================
Host read beats in flight             ``m_axi`` AR beats requested (and atomics) minus R
                                      beats taken
Host write bursts awaiting B          AW handshakes minus B handshakes
``nr_dma`` reorder beats              R beats taken minus read data beats delivered to
                                      clients and atomic answers
``nr_req`` payload beats              Gather and restart read beats minus request and
                                      retransmission data beats to ``nr_pkt``
``nr_rdat`` payload beats             Read-response source beats minus response data
                                      beats to ``nr_pkt``
Page-table reads in flight            ``nr_mpt`` page-table read requests minus their beats
Translation requests less answers     Translation requests minus answers, per client.
                                      ``nr_mpt`` answers once per piece, so a request cut
                                      into pieces drives the figure below zero, and it
                                      is an occupancy only for one-piece requests
Slots held per unit                   Bits set in each unit's hold vector, at snapshots
====================================  =====================================================

The payload figures count beats, so a buffer that realigns bytes between its
input and output shows a small drift. Tracker records, the RX buffer and
space reserved but not yet filled in the reorder and payload buffers are not
visible at the unit ports and are not probed.

4.3 Long tests
--------------

Every suite test must fit the CPU limit on the shipped configuration. A test
that needs more runs a shorter form in the suite, with the same shapes and
fewer rounds or QPs, and its full form is a line of the soak list, run by
``make soak`` outside CI. The table below gives the two forms.

=================  ===================================  ===============================
Test               Suite form                           Full form (``make soak``)
=================  ===================================  ===============================
``xlat_thrash``    512 pairs, first round only          1,024 pairs, both rounds
                   (``+xlat_pairs=512``
                   ``+xlat_rounds=1``)
``cache_churn``    2,176 pairs in all 256 sets, 8 or 9  4,096 pairs in 256 sets, 16 QPs
                   QPs to a set, one message each way   to a set, one or two messages
                   (``+churn_pairs=2176``               each way
                   ``+churn_sets=256``
                   ``+churn_messages=1``)
=================  ===================================  ===============================

The suite form of ``xlat_thrash`` still registers a region of 8 KB for each
of its 512 QPs on each engine, about 1,500 pages of 4 KB against the 1,024
entries of the translation cache. In seed 1 the engines read 1,393 and 1,397
page-table lines. The suite form of ``cache_churn`` still has more QPs than
the 2,048 slots of each engine, and half of the sets hold one QP more than
their ways. It must count at least 128 context fetches and writebacks on
each engine.

Both tests connect their QPs with host writes answered after 4 cycles and
restore the latency of the plusargs before any traffic is posted, because
each ``CREATE_QP`` waits for the write that clears the QP's Read/Atomic ring.
The commands are posted (section 2), so the setup is bound by the engine.
In seed 1 of the suite form of ``cache_churn`` a pair then takes about 102
cycles, where it took 204 cycles with the default latency of 100 cycles, and
the 2,176 pairs are connected at cycle 240,103. Seed 1 passes with its
7,652 CQEs by about cycle 1,120,000 in 331 s of CPU time (``make test``).
``xlat_thrash`` in its suite form passes at seed 1 after 556,000 cycles.
These figures were measured on a tree older than this one.

4.4 Build and run time
----------------------

The figures below were measured on a shared eight-core host under load
averages of about 4 to 30, so CPU seconds are higher than on an idle machine
and only figures taken side by side compare directly.

The following build settings were compared.

=============================  ================  ==================================================
Build step                     CPU time          Settings and command
=============================  ================  ==================================================
``nr_rtx`` unit testbench      661 s             Sequences at ``-Os``,
                                                 ``make build/unit/nr_rtx/Vtb UNIT_JOBS=1``
``nr_rtx`` unit testbench      93 s              Sequences at ``-O0`` by
                                                 ``dv/unit/nr_unit_build.mk``, no compiler cache
Top testbench                  about 1,800 s     Design at ``-O2``, sequences at ``-O0``,
                                                 ``make top JOBS=2``
``nr_top__1.cpp`` of the top   16, 29 and 51 s   ``-O1``, ``-Os`` and ``-O2``, compiled alone
Top testbench                  820 s             Design and testbench files at ``-O1``, compiled
                                                 alone
``nr_tb_test__46.cpp`` of the  11.9 and 10.7 s   ``-O0`` with and without exception handling,
top                                              side by side
Unit testbenches               986 s             Design at ``-Os``, ``make -j3 unit UNIT_JOBS=1``,
                                                 empty compiler cache
Unit testbenches               791 s             Design at ``-O1``, long sequences without
                                                 exception handling, same command
=============================  ================  ==================================================

The test sequence of the ``nr_rtx`` unit testbench becomes two coroutines of
about 104,000 and 41,000 lines, and its run at seed 1 takes 1 s of CPU time
at ``-O0``. The top testbench compiles its design at ``-O1``. A design file
compiles about three times faster at ``-O1`` than at ``-O2`` (13 s against
38 s of CPU time for ``nr_top__16.cpp`` of 2.3 MB, under load), and
``xlat_thrash`` seed 1 runs 13 % slower (135 s of CPU time against 119 s,
run side by side, with logs equal line for line).

Each test of the top testbench runs in a fork of its own, so every test is a
coroutine of its own and the sequences spread over 84 files of at most
about 2.5 MB. The sequences of all tests in one coroutine took GCC about
600 s of CPU time without optimization at 363,000 lines (430 s of it in the
lowering of exception handling) and over 1,800 s at 498,000 lines, because
that pass grows faster than the function. The forks hold about twice the
code, but with the precompiled header of the unoptimized objects the whole
top build takes 3.3 minutes on six cores and about 12 minutes of CPU time
with the design objects in the compiler cache. ``send_basic``,
``write_basic``, ``read_basic``, ``atomics``, ``loss_random`` seed 3,
``rnr_retry``, ``retry_exhausted``, ``path_migration``, ``fence_after_read``,
``request_loss_replay``, ``backpressure`` seed 2 and ``qp_transitions`` give
logs equal line for line with and without the forks. ``.ci/run`` builds the
top, the unit testbenches, lint and elab in one ``make`` call, so no build
is left running alone at the end. The compile of the top's test sequences at
``-O0`` is the longest single job (several minutes), and it becomes a tail
if it starts last.

A top build from an empty compiler cache (``make top JOBS=3``, load average
10 to 18) took 1,011 s of CPU time with exception handling in every object.
Its parts are listed below, taken from the compiler time of each object and
from the Verilator report.

=============================================  =======  ========
Part                                           Objects  CPU time
=============================================  =======  ========
Verilation                                              73 s
Test sequences at ``-O0``                      86       407 s
Constructors and reset code at ``-O0``         125      154 s
Design (``nr_top``) at ``-O1``                 28       169 s
Testbench models and classes at ``-O1``        102      154 s
Precompiled headers and Verilator runtime      6        37 s
Archive, link and make                                  17 s
=============================================  =======  ========

Nothing in the generated code, the testbench's C++ files or the Verilator
runtime throws or catches an exception, so ``dv/tb/nr_tb_build.mk`` compiles
the unoptimized objects and their precompiled header without exception
handling. One test sequence file then compiles about a tenth faster side by
side (table above). The whole build took 1,030 s under a load about 12 %
higher, as its unchanged ``-O1`` objects show (363 s against 323 s), and its
test sequences took 365 s against 407 s. ``send_basic``, ``write_basic``
and ``loss_random`` seed 1 gave logs equal line for line on both builds.
The same build with every object in the compiler cache takes 97 s, almost
all of it in Verilator and the link.

The unit testbenches compile their design code at ``-O1`` in place of the
default ``-Os``, and the long sequences of ``nr_rtx`` without exception
handling, which cut their build from 986 s to 791 s of CPU time. Every unit
log of seeds 1 to 3 is equal line for line on both builds. ``nr_tmr`` runs
about a third slower (30.0 s against 22.3 s of CPU time for seed 1, side by
side) and ``nr_ctx`` about 4 % slower, so the 33 unit runs of the suite take
about 25 s more of their 143 s.

The macro top (``make top_asap7``) generates the same text for all 151 test
sequence files as the top, but its symbol table holds the scopes of the
macro tiles and its engine class header differs throughout. Every object
includes both through the precompiled header, so the compiler cache shares
no object between the two builds, and the macro top costs a whole build.

A profile of ``write_basic`` and ``perf_write_4k`` (``perf`` on an ``-O2``
binary of a tree older than this one) puts nearly all of the time in the
evaluation of the two ``nr_top`` instances. The testbench models stay below
1 %, and the sampling of concurrent assertions takes about 6 %, with another
2.4 % in the simulator's assertion enables. Recompiling the hottest third of
the design with line information attributes, among those samples, the
largest shares to the per-slot loops of ``nr_sched_hold`` (about 6 % of all
samples), the ``nr_tmr`` flags, the ``nr_dma`` write path and reorder
buffer, the ``nr_sched`` grant and lookups, the ``nr_mpt`` translation cache
and the ``nr_ctx`` decision and miss stages (each 1.5 % to 2.5 %). The host
memory model fills and compares host pages by 64-bit words, and touches each
64-byte line once per backdoor access.

=====================  ===================  ===================  =========
Test and seed          Before               After                Cycles
=====================  ===================  ===================  =========
``write_basic`` 1      32.5 s (1,479 c/s)   29.7 s (1,614 c/s)   48,000
``perf_write_4k`` 1    79.2 s (1,523 c/s)   73.7 s (1,635 c/s)   120,585
``loss_random`` 1                           23.2 s (1,672 c/s)   38,800
``xlat_thrash`` 1                           394 s (1,411 c/s)    556,000
``cache_churn`` 1                           1,217 s (1,714 c/s)  2,086,400
=====================  ===================  ===================  =========

A profile of ``write_basic`` and ``perf_write_4k`` (``perf`` on the
``-O2`` binary) puts nearly all of the time in the evaluation of the two
``nr_top`` instances. The testbench models stay below 1 %, and the sampling
of concurrent assertions takes about 6 %, with another 2.4 % in the
simulator's assertion enables. Recompiling the hottest third of the design
with line information attributes, among those samples, the largest shares to
the per-slot loops of ``nr_sched_hold`` (about 6 % of all samples), the
``nr_tmr`` flags, the ``nr_dma`` write path and reorder buffer, the
``nr_sched`` grant and lookups, the ``nr_mpt`` translation cache and the
``nr_ctx`` decision and miss stages (each 1.5 % to 2.5 %). The testbench
changes that followed the profile fill and compare host pages by 64-bit
words instead of bytes, and touch each 64-byte line of the host memory model
once per backdoor access.

The CPU time of ``.ci/run`` is listed below by part. Before is the tree
without the build flags of this section, after is the tree with them. Parts
that these flags do not change were not measured again, and their figures
come from the whole run on eight cores in the README, whose builds ran beside
each other on all cores. The host was shared, at the load averages given.

=====================  ==========  ==========  ================================================
Part                   Before      After       How measured
=====================  ==========  ==========  ================================================
Top build              1,011 s     about       ``make top JOBS=3``, empty cache, load 10 to 18;
                                   930 s       after is 1,030 s at 12 % more load, less the
                                               load's share of the unchanged objects
Macro top build        about       about       Not built; its objects match those of the top
                       1,011 s     930 s       in number and text, only the headers differ
                                               (the README's 2,085 s was taken with every
                                               build on eight cores at once)
Unit builds            986 s       791 s       ``make -j3 unit UNIT_JOBS=1``, empty cache
Lint and elab          114 s       114 s       Not measured again
Suite, unit runs       143 s       about       The 33 unit runs of the suite runner; after
                                   168 s       adds the slowdown measured side by side
Suite, top-level runs  about       same        Not measured again
                       4,080 s
Packet checks          about       same        Not measured again, estimated from the
                       420 s                   eight-core run
Formal                 604 s       same        Not measured again
Mutant rows            not         4,812 s     ``make mutants JOBS=2``, load 4 to 22, with
                       measured                135 s of baseline runs that ``.ci/run``
                                               takes from the suite logs
=====================  ==========  ==========  ================================================

The mutant rows are the largest part, ahead of the suite. Two rows rebuild the
whole top-level testbench (about 970 s each), and each other top-level row
spends about 75 s in Verilator (Nanning-RDMA Mutant Testing, section 2).

With these figures ``.ci/run`` needs about 12,700 s of CPU time, or about
106 minutes on two cores. The builds run beside each other and the suite
runs two tests at once, and its longest tests take minutes where the suite
takes over an hour (section 4.3), so no long serial tail is expected. The
two-core run itself (``taskset -c 0,1 .ci/run``) was not made on this shared
host. The simulations of the top-level suite alone fill about 34 minutes of
the 60 allowed on two cores, and the build flags of this section cannot
shorten them.

4.5 Unit testbenches
--------------------

Every unit testbench takes its clock and cycle watchdog from
``nr_unit_clock`` and its seed, generators, error count and ``RESULT`` line
from ``nr_unit_pkg``, both in ``dv/unit/nr_common``. The clock period is
10 ns in every bench. A check counts its errors and prints the first 10 or
20 of them as ``ERROR`` lines with the check name and cycle. A bench ends
with ``RESULT: PASS`` when no check counted an error, and with
``RESULT: FAIL`` and the error count otherwise. The watchdog prints
``RESULT: FAIL time-out`` when its cycle limit is reached, and
``+watchdog=N`` replaces the limit (0 turns it off).

``nr_common`` and ``nr_common_asap7`` run the same checks of the common
blocks, the second with ``NR_ASAP7``, so that its RAM wrappers over 4,096
bits are built from macro tiles. The RAM check compares every read word with
a reference array. It expects the read word to stay on ``rdata`` until the
next read, across any writes, and a read of the word written in the same
cycle to return the old word. Each RAM must see at least one read in ten
cycles, one held cycle after a write in a hundred and, with two ports, one
same-cycle read and write of one address and one read of the word written in
the cycle before in a thousand, or the run fails as too weak.

The watchdog limits of the benches are listed below.

=======================  ==============
Testbench                Cycle limit
=======================  ==============
``nr_common``            10,000,000
``nr_ctx``               400,000
``nr_dma``               500,000
``nr_mpt``               2,000,000
``nr_rdat``              1,000,000
``nr_rsp``               80,000
``nr_rtx``               500,000
``nr_tmr``               2,000,000
=======================  ==============

4.6 Layout configuration
------------------------

``top_reduced`` is the top-level testbench with both engines built at
``NR_CFG_REDUCED`` (define ``NR_TB_REDUCED``), and ``top_reduced_asap7``
adds the macro models as ``top_asap7`` does. A suite line whose name ends in
``@reduced`` or ``@reduced_asap7`` runs on that build. Neither build is run
in CI. The layout configuration has 64 keys, 64 context slots, 16 CQs and an
8 KB RX buffer beside the 8 KB answer area, so a test that registers a key
for every buffer needs ``+buffer_pool_kb``. Of the suite, only
``send_basic`` has been run on it.

``make reduced`` builds both and runs the list
``dv/tests/cases/reduced.txt``. Its lines are ``rx_room_read_resend`` in the form below, in
which the Sends of B fill the RX buffer of A on a perfect link while A's
Reads are answered. The plusargs of the form are given in the following
table.

============================  ===========  ===================================================
Plusarg                       Value        Effect
============================  ===========  ===================================================
``buffer_pool_kb``            16384        Buffers cut from one MR per engine
``room_pairs``                6            Pairs
``room_sends``                60           Sends of B on each pair, each with its receive WR
``room_send_min``             0            Smallest Send of B
``room_send_bytes``           5000         Largest Send of B
``room_peer_mixed``           0 or 1       A third of B's WRs Sends, the rest Writes, Reads
                                           and atomics of the sizes of A's
``room_requests``             24           WRs of A on each pair
``room_read_share``           250          Reads among A's WRs (per mille)
``room_read_bytes``           0            Reads of up to 2,000 bytes, one in eight up to
                                           20,000, as A's other WRs
``room_ack_cycles``           2304         Shortest ACK timeout of a pair
``room_ack_cycles_max``       3328         Longest ACK timeout of a pair
``room_write_latency``        40           Shortest write latency of A's host
``room_write_jitter``         560          Added write latency of A's host, drawn per write
``room_write_hold``           2500         B held by A's host in every hold period
``room_hold_period``          20000        Hold period of A's host
``room_rx_idle``              300          A's receive stream idle (per mille of cycles)
``room_pace_code``            60           Static rate code of B's QPs
============================  ===========  ===================================================

Each pair takes its own ACK timeout code, whose entry in both timer tables
is loaded with the pair's timeout, and the restart check reads the timeout
of a QP from the table as loaded. With B's QPs unpaced, or paced with codes
10 to 30, B sent a first response to 62 to 100 % of the copies of A's Read
requests before the run ended, after 490 to 2,391 cycles at the median
(seeds 1 to 3, each run ended by a QP of B in ``RETRY_EXC_ERR``). With code
60, B sent the first and the last response to every copy in seeds 1 and 2,
after 437 and 414 cycles at the median and 821 at most.

The form was run with seeds 1 to 24 on ``top_reduced`` of this tree and of
the same tree without the answer area of ``nr_pkt`` (nr_pkt datasheet,
section 4.2). Seeds 4, 7, 20 and 23 are counted below from runs with
``+verilator+rand+reset+0``. From random initial state, as the runner
starts them, the first row gives a pass in seeds 4, 20 and 23 and
``RETRY_EXC_ERR`` on B in seed 7 (``make reduced``). A's answers dropped
are summed over the runs of a row, and a run that fails ends early, so the
sums of the two trees are not a like-for-like comparison. The results are
given in the following table.

=============  =========  ====  ===================================  ==========  ===========
Peer's WRs     Answer     Pass  Failures (seeds)                     A answers   Most drops
               area                                                  dropped     at one PSN
=============  =========  ====  ===================================  ==========  ===========
Sends only     yes        17    ``RETRY_EXC_ERR`` on B (3, 13, 16,   195         2
                                20), 8th restart on B (14), restart
                                PSN check on A (17, 22)
Sends only     no         7     ``RETRY_EXC_ERR`` on A (4, 17),      2,470       12
                                ``RETRY_EXC_ERR`` on B (13 seeds),
                                8th restart on B (20), restart PSN
                                check on A (13)
Mixed          yes        23    Restart PSN check on A (14)          139         3
Mixed          no         23    ``RETRY_EXC_ERR`` on B (24)          1,578       11
Sends only,    yes        24    None                                 Not summed  Not counted
B's timeout
8,192 cycles
Sends only,    no         20    Restart PSN check on A (3, 16, 20,   Not summed  Not counted
B's timeout                     22)
8,192 cycles
=============  =========  ====  ===================================  ==========  ===========

The last two rows add ``+room_peer_ack_cycles=8192``, which spaces B's
resends so that its retry count lasts, with ``+completion_limit=1500000``
and ``+watchdog=4000000``.
``top_reduced_asap7`` gave the same result and the same number of frames
dropped by A as ``top_reduced`` in each of the 24 seeds of the first row.

A later run of the 24 seeds of the first row, on ``top_reduced`` built from
this tree and started from random initial state, gave 16 passes and
``RETRY_EXC_ERR`` on B with nothing lost in seeds 1, 7, 10, 11, 14, 16, 21
and 24. It does not match the row above, and the cause of the difference
was not analysed.

Without the answer area A's Read at PSN 0x00003e of QP 0x000204 (seed 17,
PMTU 1024) and at PSN 0x35b4c3 of QP 0x000202 (seed 4, PMTU 2048) had its
first response dropped for room on the first pass and on every resend, and
the QP ended in ``RETRY_EXC_ERR`` on a link that lost nothing. With the
answer area no answer was dropped more than three times at one PSN and no
QP of A ended in ``RETRY_EXC_ERR``. A QP of B that ends in ``RETRY_EXC_ERR`` has a Send
that reached A on eight passes and drew no answer while A dropped frames
for room (seed 3, PSN 0x000048 of QP 0x001200, over about 26,000 cycles).
Nothing gives a request of the peer room in the RX buffer within its retry
count, so the retry count of B runs out.

The latest run, on the tree before the duplicate Read change of ``nr_rdat``
(nr_rdat datasheet, section 3.7) and the ACK timeout hold of ``nr_rtx``
(nr_rtx datasheet, section 2.6), and not repeated since, took seeds 1 to 24
of the first row and seeds 1 to 12 and 24 of the mixed form on
``top_reduced``, and seeds 1 to 9 of the first row on ``top_reduced_asap7``,
all from random initial state. The first row passed in 18 seeds and ended a
QP of B in ``RETRY_EXC_ERR`` after seven restarts in seeds 1, 7, 11, 15, 16
and 17, the mixed form passed in all 13, and the macro build gave the same
result and the same drops as ``top_reduced`` in its nine seeds (failures in
seeds 1 and 7). A dropped 251 answers over the first row and 109 over the
mixed form, at most three times at one PSN, and no QP of A failed. In seed
16, A dropped the first packet of a Send of B (PSN 0xb15e4e toward QP
0x000204) for space on the first pass and on all seven resends, between
cycles 36,339 and 58,792.

5. Cover points
===============

The following cover points are set by the tests. They are collected as the
covergroups of the coverage build, defined in the Nanning-RDMA Coverage
datasheet, section 3, and the bins hit are given in section 6.

- Every PMTU code with IPv4 and with IPv6.
- SGE counts 1, 16 and one in between on the send and the receive side.
- Message lengths of 1 byte, PMTU - 1, PMTU, PMTU + 1 and several PMTU.
- PSN wrap inside a message in both directions.
- Every send opcode, with and without a completion.
- Each error status of section 3 and a flush after each.
- Loss, duplication, delay and ICRC damage on each link direction.
- Ready low on every AXI channel, the transmit stream and MSI-X.
- A reset of engine A alone, idle and under traffic.

6. Coverage results
===================

The figures of the last run of ``make coverage`` (line, branch and cover
points per unit, the list of runs, the exclusions and the unhit cover bins)
are given in the Nanning-RDMA Coverage datasheet, section 2.

7. Not covered yet
==================

The following items are not covered by any test yet:

- Retry counts across an ACK that the engine drops for want of room. The
  retry check takes every ACK at the receive port as progress and clears its
  counts, so it cannot check the count that such a drop leaves in the engine
  (``rnr_record_starvation``).

- Transitions from SQ Error, because no command can move a QP there.
- Accesses under a key between the queuing of the ``DEREG_MR`` result and the
  driver's read of it, because the check samples at the read.
- A sequence-error NAK that the responder itself sends during an RNR
  backoff: the specification's responder suppresses it, so
  ``dr23_rnr_sequence_nak`` forges it.
- SL and static rate of the alternate path after a migration on retry
  exhaustion, which the wire does not show. ``mig_request`` reads them back
  through ``QUERY_QP`` after a migration request only.
- Exhaustion of the tracker records and its wake in ``nr_sched``, outside
  ``rnr_record_starvation``.
- A message held at the limit of 2^23 outstanding PSNs.
- A Read whose response PSNs wrap.
- The first cycle after reset on the AXI4 master's B and R channels, because
  no transaction is outstanding then. ``reset_first_cycle`` checks the
  register port and the receive stream only.
- The QP error events of an engine that is reset during the test.
- A MODIFY_QP that runs before an internal move to Error of its QP. In
  ``modify_near_internal_error`` the command is submitted after the NAK has
  left B, and on seed 1 every one of the six ran after the internal move.
- The flow probe's figures are taken at the unit ports only. Tracker
  records, RX buffer use and reserved buffer space are not probed.
- The full ranges of the run-time values in ``reset_first_cycle``,
  ``reset_mid_traffic``, ``send_imm``, ``write_imm``, ``read_duplicates``,
  the RNR tests, the requester host error tests, ``key_checks``,
  ``recv_sges``, ``recv_too_small``, ``signaling_mixed``, ``dr18_pinned_set``,
  the path and pacing tests and ``soak``. Each of them fixes the SGE
  count, the signaling or the depths, or draws the PMTU from part of its
  range.
