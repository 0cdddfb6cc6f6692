=====================================================
nr_cmd: Register File, Commands and QP State Machine
=====================================================

1 Design
========

``nr_cmd`` is the AXI4-Lite slave of the engine. It holds the scalar
registers, broadcasts table writes to the units that own the tables, reads the
counters, queues doorbells toward ``nr_sched``, ``nr_ctx`` and ``nr_cq``, and
runs the command mailbox. Commands execute one at a time, in submission order,
in an executor (``nr_cmd_exec``) that talks to ``nr_ctx``, ``nr_cq``,
``nr_mpt`` and ``nr_dma``. The executor also serializes every state change
that a unit requests, so the QP state machine has exactly one writer.

The executor keeps a map of the QPs that exist, three bits per local QPN
(exists, alternate path loaded, moved to Error), in a 2,048 x 96 single-port
RAM. The context cache cannot answer whether an evicted QP exists, so the map
decides ``BAD_RESOURCE`` and gates ``PATH_MIG_STATE``. The Error bit records
the moves to Error that the executor itself has made (section 3.5). The RAM holds no reset state
and is swept to zero in the 2,048 cycles after every reset, during which
commands wait in the queue.

A ``MODIFY_QP`` first sends ``CTXCMD_QUERY`` to learn the current state, checks
the transition, mask, ``CUR_STATE`` and attribute ranges of the interface
specification (section 4.3), and then sends ``CTXCMD_MODIFY`` with the mask.
Only the fields under the mask are meaningful in the image it sends. The
slices load the whole path line under ``ATTR_AV``, so before the checks the
executor puts the QP's current P_Key index and timeout from the query answer
into the path words unless ``ATTR_PKEY_INDEX`` or ``ATTR_TIMEOUT`` is in the
mask. With
``ALT_PATH``, the alternate path is written into the host image (byte 128,
one 64-byte write) after the checks and before ``CTXCMD_MODIFY``, so a write
that gets an error response returns ``HOST_ERROR`` with the QP unchanged,
apart from its alternate path, which the map then counts as not loaded.
``CREATE_QP`` likewise clears the Read/Atomic ring before ``CTXCMD_CREATE``.

2 Interface
===========

The unit has the following ports besides ``clk`` and ``rst_n``.

====================  =====  ==============================================================
Port                  Dir    Use
====================  =====  ==============================================================
``s_axil_*``          slave  Register port, one read and one write outstanding
``csr``               out    Context base, AckReq period, tick lengths, station MAC
``tbl_wr``            out    One cycle per write in the GID, P_Key, timer, SL quantum and
                             rate table ranges (word address and data)
``counters``          in     Counter words 0 to 63 from the units
``sq_db``             out    SQ doorbells to ``nr_sched`` (QPN, producer index)
``rq_db``             out    RQ doorbells to ``nr_ctx``
``ctx_cmd``           out    ``CTXCMD_CREATE``, ``QUERY``, ``MODIFY`` and ``DESTROY``
``ctx_cmd_rsp``       in     Status, slot and queried image
``cq_cmd``            out    CQ create, destroy and query, and CQ doorbells
``cq_cmd_rsp``        in     Status of CQ create, destroy and query
``mr_cmd``            out    Key table writes for ``REG_MR`` and ``DEREG_MR``
``mr_done``           in     Completion of a key command, with an error flag
``dma_rd_*``          out    Read of the alternate path line (client ``DMA_RD_CMD``)
``dma_wr_*``          out    Ring clear and alternate path writes (client ``DMA_WR_CMD``)
``uevent``            in     Unit events from ``nr_rtx``, ``nr_rsp``, ``nr_cq`` and ``nr_ctx``
``sq_done``           in     Send CQEs written or dropped in ``nr_cq`` (QPN, SQ index), up
                             to two a cycle
``cq_progress``       in     CQE write progress of ``nr_cq`` (next tag, next answered tag,
                             ``nr_rtx`` port idle or taken in the previous cycle)
``ev_msix``           out    MSI-X request for the async event FIFO, toward ``nr_cq``
====================  =====  ==============================================================

All ready outputs are low while ``rst_n`` is low. The register port readies
rise one cycle after reset ends, so the first transfer on ``s_axil_*`` is at
the fourth clock edge after the block's ``rst_n`` rises, on each channel
independently. The register port handshakes are also gated by the
synchronized reset, a flop, so they are low from the first clock edge with
``rst_n`` low, and may hold their initial values before it.

3 Structure
===========

The unit is split into the following modules.

=====================  ===================================================================
Module                 Function
=====================  ===================================================================
``nr_cmd``             Register port, registers, command, result and event queues
``nr_cmd_doorbell``    SQ, RQ and CQ doorbell queues and the shared CQ command port
``nr_cmd_exec``        Job selection and the sequencer of each command and unit event
``nr_cmd_uevent``      Unit event intake, pending bits per slot and the ticket ring
``nr_cmd_flush``       Flush done events held until the last flushed WR has completed
``nr_cmd_decode``      Argument ranges, transition table, mask and attribute checks, and
                       the images sent to ``nr_ctx``, ``nr_cq`` and ``nr_mpt``
``nr_cmd_map``         QP map RAM, its sweep after reset and its read-modify-write
``nr_cmd_host``        Alternate path read, ring clear and alternate path writes
=====================  ===================================================================

3.1 Register port
-----------------

A write is taken as its address and data arrive, in either order, and is
performed once both are held and the previous response has been taken. A
doorbell write is performed only when its queue (four entries) has room, so a
stalled consumer delays the write response instead of losing the doorbell.
A read takes one cycle to select the word (scalar registers, mailbox,
``QUERY_DATA``, counters) and presents it from a register in the next cycle.
Reads of ``EVENT`` and ``CMD_RESULT`` pop their queue in that cycle.
``COUNTERS[52]`` is the count of async events dropped at a full FIFO and is
kept in ``nr_cmd``.

3.2 Queues
----------

The queues of the unit are listed below.

==================  =========================  ============================================
Queue               Size                       Contents
==================  =========================  ============================================
Command queue       ``Cfg.cmd_depth`` x 816    Opcode, token and mailbox words 0 to 24,
                    bits (``nr_ram_1r1w``)     written by ``CMD_SUBMIT`` in one cycle
Result queue        ``Cfg.cmd_depth``          Status, token and opcode for ``CMD_RESULT``
Event queue         ``Cfg.event_depth``        Event type and QPN, CQN or result
Ticket ring         ``Cfg.num_slots`` x 11     Slots with a pending QP event, each at most
                    bits (``nr_ram_1r1w``)     once
Direct event queue  4                          Unit events that need no command
SQ, RQ, CQ          4 each                     Doorbells
doorbell queues
==================  =========================  ============================================

A command is taken from the queue only while the result queue has room, so
``CMD_FREE`` drops to zero when software stops reading results.

3.3 Unit events
---------------

Unit events arrive from four sources, arbitrated round robin, and one is
taken per cycle whatever the executor is doing, so no unit waits on a
command in progress. The events split into two groups.

=========================  ==================================================================
Event                      Handling
=========================  ==================================================================
``UEV_QP_ERROR``,          Pending bit of the event's kind set for its slot. The first bit of
``UEV_RETRY_EXC``,         a slot writes the slot into the ticket ring and the QPN into a
``UEV_MIG_REQ``            QPN RAM indexed by slot, and later events of the slot only set
                           their bit. The ring therefore never holds a slot twice.
``UEV_SQ_DRAINED``,        Direct event queue, then the event FIFO as SQ drained, flush
``UEV_FLUSH_DONE``,        done, CQ error (with the CQN), QP error and device fatal
``UEV_CQ_OVERRUN``,        respectively
``UEV_CQE_WR_ERR``,
``UEV_CTX_RD_ERR``,
``UEV_CTX_WR_ERR``
=========================  ==================================================================

The ring is read one slot at a time. Two cycles later the slot and its QPN
are offered to the executor as one job, whose kind is taken from the pending
bits when the job starts, and the bits are cleared then. A QP error beats a
retry run-out, which beats a migration request. The executor's own events go
into the event FIFO ahead of the direct queue, and either kind is dropped and
counted when the FIFO is full.

A merged event is right only while its slot still holds the QP of the first
event. Units keep their hold on a slot while its error is outstanding, and a
simulation-only assertion (``merged_same_qp``) checks it.

3.4 Executor
------------

Each job passes through a fixed sequence. The first cycle after a job is
picked loads it from the command RAM. The next cycle checks the static
argument ranges, reads the QP map row and adds the low half of the host image
address. The cycle after that completes the address (two cycles for the
64-bit add) and decides from the map. The remaining steps depend on the
command, as the following table gives.

================  ==========================================================================
Command           Steps after the map check
================  ==========================================================================
CREATE_QP         ``CQCMD_QUERY`` of the send CQ and then of the receive CQ
                  (``BAD_RESOURCE`` unless both answer ``OK``), 256-byte write of zeros
                  at image byte 256 and its response (``HOST_ERROR`` on an error
                  response), ``CTXCMD_CREATE`` with the initial image (attributes from
                  the mailbox, state Reset, path zero), map write
MODIFY_QP         ``CTXCMD_QUERY``, checks in two cycles, with ``ALT_PATH`` a 64-byte
                  write at image byte 128 and its response (``HOST_ERROR`` and a map
                  write that clears the alternate path bit on an error response),
                  ``CTXCMD_MODIFY``, map write
QUERY_QP          ``CTXCMD_QUERY`` into ``QUERY_DATA``, and with an alternate path loaded
                  a 64-byte read of image byte 128 into bytes 128 to 191
DESTROY_QP        ``CTXCMD_DESTROY``, map write
CREATE_CQ,        ``cq_cmd`` and its response. The status of ``nr_cq`` is returned
DESTROY_CQ
REG_MR, DEREG_MR  ``mr_cmd`` and ``mr_done``. An error is returned as ``BAD_RESOURCE``
================  ==========================================================================

The job then pushes its result and its events, one event per cycle. An
answer with ``host_error`` set returns ``HOST_ERROR``, ``LOOKUP_BUSY``
returns ``BUSY`` and ``LOOKUP_INVALID`` returns ``BAD_PARAM``.

Unit events are jobs of their own and are picked ahead of submitted
commands. Each job queries the QP and does nothing if it is in Reset, if the
map marks it as moved to Error, or if its image cannot be read (``nr_ctx``
raises that QP error event itself). A QP that reads back as Error without
the map bit was stopped by ``nr_req`` alone (section 3.5), and every job on it
sends ``CTXCMD_MODIFY`` with only ``ATTR_STATE`` and state Error. Otherwise
``UEV_QP_ERROR`` sends that same modify. ``UEV_RETRY_EXC`` does the same unless the
migration state is Armed, and ``UEV_MIG_REQ`` migrates an Armed QP and leaves
any other QP alone. A migration reads the alternate path from the host image
and sends it as the primary path under ``ATTR_AV``, ``ATTR_PKEY_INDEX``,
``ATTR_TIMEOUT`` and ``ATTR_PATH_MIG_STATE`` with state Migrated, and the map
marks the alternate path as no longer loaded. A job whose QP meets a busy set
is put back through the pending bits of its slot. It is picked again no
earlier than 64 cycles later, and a waiting submitted command goes first.

3.5 Moves to Error
------------------

When a WQE read, a gather read or a gather translation fails, ``nr_req``
writes Error into its own slice row at once, so that it fetches and sends
nothing more for the QP. It does not change any other slice. The state field
of a ``CTXCMD_QUERY`` answer comes from the ``nr_req`` slice, so such a QP
reads back as Error while ``nr_sched``, ``nr_rtx``, ``nr_tmr`` and ``nr_rsp``
still hold its old state. The executor therefore decides from the map bit,
not from the queried state, whether the move to Error is done.

The rules are the following.

* Every ``CTXCMD_MODIFY`` that the executor sends with state Error, for a
  submitted ``MODIFY_QP`` or for a unit event, sets the map bit of the QP.
  Any other state change, ``CREATE_QP`` and ``DESTROY_QP`` clear it.
* A QP error event is raised by the modify that sets the bit, and by a
  submitted modify of a QP stopped by ``nr_req`` (below), and by no other
  step. A QP therefore raises one QP error event for each move to Error,
  whether the host or a unit asks first, and merged or late unit events of
  the QP raise none.
* A unit event job on a QP whose bit is set ends after the query.
* A submitted ``MODIFY_QP`` checks its transition against one state, Error
  when the map bit is set or the queried state is Error, and the queried
  state otherwise. A QP stopped by ``nr_req`` is in Error from that moment,
  so it accepts only the transitions out of Error (to Reset or Error, or a
  mask without ``ATTR_STATE``).
* Such a command, once its checks pass, sends its ``CTXCMD_MODIFY`` with
  ``ATTR_STATE`` set, so every unit takes the new state (Error for a mask
  without ``ATTR_STATE``), and raises the QP error event of the move that
  ``nr_req`` began. The unit event job that follows ends after its query,
  because the map bit is set or the QP is in Reset. The event is raised
  before a move to Reset too, because the QP had reached Error.

3.6 Flush done
--------------

Every move that starts a flush in ``nr_rtx`` is entered in a 16-entry table
of ``nr_cmd_flush`` in the cycle its ``CTXCMD_MODIFY`` leaves, so the entry
exists before any unit has seen the move. A move to SQ Error or Error starts
a flush when the queried state is neither SQ Error nor Error, or when
``nr_req`` stopped the QP alone (section 3.5). A QP already in SQ Error or
Error is flushing, and ``nr_rtx`` raises no second ``UEV_FLUSH_DONE`` for it,
so its move is not entered. While the table is full, the modify waits in the
executor until an entry is freed.

An entry holds ``UEV_FLUSH_DONE`` of its QP and releases it as the flush done
event into the direct queue, ahead of unit events, once both of the
following hold. It is then freed.

* Every CQE that ``nr_rtx`` sent before its ``UEV_FLUSH_DONE`` has its write
  response or was dropped. This covers the WRs that had tracker records at
  the move and every earlier completion.
* When the query found the SQ producer index (from ``nr_sched``) different
  from the fetch index (from ``nr_req``), ``nr_cq`` has reported the CQE of
  the last WR below that producer index as written or dropped. This covers
  the WRs that ``nr_req`` fetches in flush mode after the move.

``nr_rtx`` puts its last flush completion into its completion queue no later
than its flush done into its event queue, but the two queues drain
independently. The first condition is therefore checked in the steps of the
table below, which start in the cycle after the event is taken.

=========  ===================================================================
Step       Wait
=========  ===================================================================
Drain      The ``nr_rtx`` port of ``nr_cq`` seen without a request for one
           cycle, or 8 completions taken from it (``RtxCqDepth``, at least the
           depth of the ``nr_rtx`` completion queue), counted from the cycle
           the event was taken
Snapshot   One cycle, after which the tag of the next CQE write is kept
Write      The write responses of every tag before the kept one, which
           ``nr_cq`` receives in tag order
=========  ===================================================================

A move to Reset and a ``DESTROY_QP`` remove the QP's entry without an event.
A move of a QP that still has an entry starts the entry again. A flush done
of a QP without an entry goes to the direct queue as it arrives.

A release and a removal by Reset or ``DESTROY_QP`` can fall in the same cycle
on different entries, and both entries are then freed. The assertion
``one_done_per_arm`` checks that an entry whose event was released is free or
started again in the next cycle, so no QP gets a second flush done event for
one move. No top-level test is known to reach that cycle. Sixteen tests were
checked for it on seed 1, before every move was entered in the table, with a
build that printed every release and removal (among them
``flush_done_order``, ``destroy_reuse``, ``qp_transitions`` and
``reset_mid_traffic``), and none of them removed an entry at all.

4 RAMs and rates
================

The command queue and the QP map serve the executor, which runs one job at a
time, so neither has an access conflict. The two RAMs of the unit event
intake have one write and one read port each. A put-back from the executor
takes the write ports for its cycle, and a unit event waits that cycle. Their accesses are listed below.

=============  =====================  =================================================
RAM            Organization           Accesses
=============  =====================  =================================================
Command queue  ``nr_ram_1r1w``,       One write per accepted ``CMD_SUBMIT`` and one read
               8 x 816                per command start, in the same cycle if needed
QP map         ``nr_ram_sp``,         One read and at most one write per QP command or
               2,048 x 96             QP unit event, and one write per cycle for
                                      2,048 cycles after reset
Ticket ring    ``nr_ram_1r1w``,       One write per slot that gets its first pending
               2,048 x 11             event, one read per QP job
QPN by slot    ``nr_ram_1r1w``,       Written with the ticket, read two cycles before
               2,048 x 16             the job is offered
=============  =====================  =================================================

No rate is specified for commands. A command on a resident QP takes about 10
cycles plus the ``nr_ctx`` round trips and any host write response. The
register port completes a write every two cycles and a read every three
cycles when the master keeps its ready signals high. Doorbells leave at one per
cycle from each queue.

5 Conflict stalls
=================

* A write waits while its doorbell queue is full.
* A command waits in the queue while the result queue is full, and during the
  map sweep after reset.
* A move to SQ Error or Error that starts a flush waits before its
  ``CTXCMD_MODIFY`` while the flush done table is full.
* A doorbell on ``cq_cmd`` waits while the executor has a CQ command to send,
  except that a doorbell already presented stays until ``nr_cq`` takes it.
* A unit event waits for the arbiter, in the cycle of a put-back, and while
  the direct event queue is full. A job put back after a busy set waits 64
  cycles.
* The MSI-X request stays pending until ``nr_cq`` takes it, and events that
  arrive meanwhile raise no second request.

6 Verification
==============

The unit has no testbench in the repository and is verified through the
top-level tests. A Verilator bench that is not kept, with stub models of
``nr_ctx``, ``nr_cq``, ``nr_mpt`` and host memory, all with random ready
signals and answer delays, and with assertions on, checked the cases below.
Its expected statuses came from a model of the transition table and the
argument ranges of the interface specification written in the bench.

=========================  ====================================================================
Phase                      Check
=========================  ====================================================================
Registers                  Reset values, read back, ``csr`` fields, holes read zero, mailbox,
                           counters, readies low in reset, a read in the first cycle after
                           reset
Tables                     One ``tbl_wr`` per write at both ends of every range, none outside
Doorbells                  36 doorbells with the consumers stalled for 300 cycles, none lost,
                           order and fields kept
QP commands                Initial image, ring clear address and data, duplicate create, QPN
                           0, 1 and 65,536, strides, CQNs, absent QPs, unknown opcode
Transitions                Every current state against every target state (and code 7), each
                           with the required mask, all optional bits, each attribute bit
                           added alone, a required bit missing, ``CUR_STATE`` mismatches,
                           out-of-range values and migration states: 1,344 commands per seed,
                           fields passed to ``nr_ctx``, alternate path write, QP error events
Busy                       ``BUSY`` for modify, query and destroy after one lookup
Unit events                Migration of an Armed QP, Error on the next exhaustion, QP error
                           and its no-op on a QP in Error, SQ drained and CQ overrun from
                           three sources at once, a busy set retried after a command
CQ and key commands        Statuses and fields
Queues and events          Queue overflow and ``STATUS[0]``, ``CMD_FREE``, result order, a
                           full event FIFO with its drop count, one MSI-X per empty-to-full
                           burst
Reset                      Reset during a command, quiet ports, cleared registers and map
=========================  ====================================================================

Seeds 1 to 16 passed, and two faults put into the RTL by hand (an extra
optional attribute on SQ Error to RTS, a wrong ring offset) were both
caught. The bench was run on a form of the unit without the split into the
modules of section 3, the host write error statuses, the CQ existence check
of ``CREATE_QP``, the flush done event, the unit event intake of section 3.3
and the Error bit of section 3.5. Those parts are checked only by top-level
tests. The unit lints clean with Verilator ``-Wall`` and slang, elaborates
in Yosys without latches or loops, and elaborates in the full top with
slang.

The following suite tests show the behaviour of this unit, and pass on
seed 1.

=====================  ====================================================================
Test                   What it shows for this unit
=====================  ====================================================================
modify_checks          ``CREATE_QP`` on a missing send CQ and on a missing receive CQ
                       returns ``BAD_RESOURCE``. A ring clear with an error response
                       returns ``HOST_ERROR`` and the QP does not exist afterwards. An
                       alternate path write with an error response returns
                       ``HOST_ERROR`` and leaves bytes 0 to 191 of ``QUERY_DATA`` as
                       they were. A move to Error raises one QP error event and a
                       flush done event
gather_read_error      ``nr_req`` stops the QP on its own, the job finishes the move to
                       Error, the WR behind completes with ``WR_FLUSH_ERR`` and one QP
                       error event is raised
wqe_read_error         As ``gather_read_error``, for a WQE read error
page_table_error       As ``gather_read_error``, for a page-table read error
lkey_error             As ``gather_read_error``, for a failed lkey check
=====================  ====================================================================

``ctx_fetch_error`` (a command answered ``HOST_ERROR`` and one QP error
event), ``ctx_writeback_error``, ``cq_overrun``, ``cq_arm_msix``,
``reset_mid_traffic``, ``dr01_doorbell_during_grant``, ``qp_transitions``,
``retry_exhausted``, ``rnr_exhausted_in_flight``, ``remote_access_error``,
``recv_too_small``, ``rsp_write_error``, ``cqe_write_error``,
``key_checks`` and ``send_basic`` also pass on seed 1. ``path_migration``
shows the peer's migration request followed on the wire only with
``+ack_tick=256``, which its suite line does not set.

The flush done table of section 3.6 was checked by ``flush_done_order``
with ``+mem_read_latency=30 +mem_write_latency=2000`` (not a suite line),
with which the WRs are fetched before the move, and seeds 1 to 8 passed on
a tree older than this one. When a move is not entered in the table, seed 1 reads the flush done event at cycle 8,124
with 4 of its 10 flush CQEs not yet written. ``flush_done_order``,
``rnr_flush_in_flight``, ``rnr_exhausted_in_flight``, ``fence_flush_error``,
``fence_rnr_rewind`` (seeds 1 and 2), ``qp_transitions``, ``sqd_drain``,
``modify_checks``, ``modify_near_internal_error``, ``destroy_reuse``,
``reset_mid_traffic``, ``cq_overrun``, ``cqe_write_error`` and
``loss_random`` (seeds 1 and 2) pass with the table on seed 1 unless named.
No test fills the table, so the wait of a move at a full table has not been
run.

7 Not built
===========

* A rewind of the ``nr_req`` fetch index, by an RNR NAK or by a refused
  tracker record, that falls between the query and the modify of a move is
  not seen by the query. The WRs it gives back are fetched again in flush
  mode and complete after ``UEV_FLUSH_DONE``, so the flush done event can
  precede their CQE writes. Closing this needs ``nr_rtx`` or ``nr_req`` to
  report such a rewind with the flush.
* An entry that waits for the CQE of the last WR below the producer index
  never releases if that WR was unfetched at the query, then was fetched,
  sent and completed without a CQE (unsignaled) before the move reached
  ``nr_rtx``. The window is the time between the query and the modify, which
  is a few cycles except after the alternate path read of a failed
  migration.
* Timing at 400 MHz has been checked before placement only, where no path
  fails (physical design flow document, section 8). The register read
  multiplexer (a 64-way choice of ``QUERY_DATA`` and counters) and the
  transition check are the likely critical paths after placement.
