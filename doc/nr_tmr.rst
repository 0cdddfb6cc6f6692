==========================================
nr_tmr: ACK Timeout and RNR Backoff Timers
==========================================

1 Design
========

``nr_tmr`` keeps one timer entry for every cache slot and kind, so a QP has
at most one ACK timeout and one RNR backoff armed at a time. An entry index is
the kind followed by the slot. Each kind runs its own hierarchical wheel of
``Cfg.tmr_levels`` levels of ``Cfg.tmr_buckets`` buckets (4 levels of 64 in
the shipped build, a span of 2^24 ticks), counted in ticks of that kind. The
tick length in clock cycles is ``csr.ack_tick`` or ``csr.rnr_tick``. A value
of 0 or 1 gives a tick every cycle.

Durations come from two tables of 32 words, written through ``tbl_wr`` at
``REG_ACK_TIMER_TABLE`` and ``REG_RNR_TIMER_TABLE`` (word ``code`` at offset
``4 * code``). A word is a duration in ticks of that kind. Reset clears both
tables. Deadlines are 34-bit tick counts and are compared as signed
differences, so every 32-bit table value is usable (ACK code 31 may hold
4.096 us times 2^31).

An arm accepted while the tick count is *n* records the deadline
*n* + duration + 1. The entry fires at the wheel step for that deadline, so
the expiry leaves between *duration* and *duration* + 1 ticks after the arm,
plus the drain time of the step described in section 4.

2 Interface
===========

The unit has the following ports besides ``clk`` and ``rst_n``.

================== ========= =====================================================
Port               Direction Use
================== ========= =====================================================
``csr``            in        Tick lengths ``ack_tick`` and ``rnr_tick``
``tbl_wr``         in        Duration table writes
``tmr_req``        in        Arm (``cancel`` = 0, ``code``) or cancel, one per cycle
``tmr_expiry``     out       Slot and kind of a timer that fired
``hold``           out       One bit per slot, set while either kind is armed
================== ========= =====================================================

The request semantics are as follows.

================= ================================================================
Request           Effect
================= ================================================================
Arm, not linked   Records the deadline and links the entry into its bucket.
Arm, linked       Records the new deadline. When the deadline falls before the
                  drain time of the bucket holding the entry and the cursor
                  has not reached that bucket, the entry is unlinked and
                  linked again, so a stale entry of a reused slot never
                  delays the new timer. A bucket the cursor has reached is
                  being walked or is about to be, and the walk reads the new
                  deadline.
Cancel            Clears the armed bit and leaves the entry linked. The entry is
                  dropped when its bucket drains.
================= ================================================================

``hold[slot]`` is high from the cycle an arm is accepted until the entry is
cancelled or fires. The expiry queue is eight entries deep, and the wheel
stops firing while it has no room.

An arm or cancel replaces any expiry of its entry that fired before the
request was accepted. Such an expiry is marked when the request is accepted,
or when it fires while the request waits to issue, and is dropped at the
queue head without being offered. The expiry already offered on
``tmr_expiry`` is not withdrawn, because its valid must stay high until the
transfer, so ``nr_rtx`` drops it when a request for the same entry was
accepted while it was offered.

3 Structure and pipeline
========================

The unit is built from the modules below.

================= ==========================================================
Module            Role
================= ==========================================================
``nr_tmr``        Request register, issue, pipeline, link RAMs, commit,
                  walk and replay registers
``nr_tmr_clock``  Duration tables, tick counters and wheel cursors
``nr_tmr_place``  Level, bucket and drain time of a placed entry
``nr_tmr_heads``  Bucket heads with four read ports and decoded writes
``nr_tmr_flags``  Armed and linked bits, slot holds
``nr_tmr_expiry`` Expiry queue with withdrawal of replaced timers
================= ==========================================================

Requests and wheel work share one three-stage pipeline.

===== ======================================================================
Stage Work
===== ======================================================================
Issue Pick one operation: replayed relink, wheel step, bucket walk, request.
      Read the link and deadline RAMs for its entry.
1     Subtract the wheel cursor from the deadline. Compare the deadline with
      the drain time of the bucket that holds the entry, and that drain time
      with the cursor.
2     Place the entry (level, bucket, drain time), update the bucket head,
      write the RAMs, update the armed and linked bits, queue an expiry.
===== ======================================================================

A wheel step advances the cursor of one kind by one tick. It detaches the
bucket of every level whose boundary the new cursor crosses, the highest level
first, and walks each list at one entry per cycle. A walked entry that is not
armed is dropped. One whose deadline is reached fires. Any other entry is
linked again by its remaining time exactly as a new arm is, at whatever level
that time gives. Without a re-arm this is a finer level, but an arm that
moved the deadline later (the ACK timer on progress) can send the entry back
to the level it came from or higher, and it fires only at its last deadline.
An entry more than a span ahead is parked in the furthest bucket of the top
level and placed again when that bucket drains. The cursor trails the tick
count while a step is being drained, and catches up one step at a time.

The state is held as follows.

============== ============================ ======== ==============================
Storage        Contents                     Kind     Accesses per cycle
============== ============================ ======== ==============================
Next pointers  4,096 x 13 bits              1r1w RAM 1 read, 1 write
Prev pointers  4,096 x 12 bits              1r1w RAM 1 read (unlink only), 1 write
Entry words    4,096 x 76 bits: deadline,   1r1w RAM 1 read, 1 write
               drain time, level, bucket
Bucket heads   512 x 13 bits                flops    4 reads (AND-OR trees), up to
                                                     3 decoded writes
Armed, linked  2 x 4,096 bits               flops    stage 2, one decoder shared by
                                                     the reads and writes
Duration table 2 x 32 x 32 bits             flops    read at acceptance
Expiry queue   8 x 13 bits: entry and       flops    1 push, 1 pop, marks on
               withdrawn mark                        acceptance
============== ============================ ======== ==============================

A link needs one write to each RAM (new entry's next pointer, old head's
previous pointer, entry word), and an unlink one write to each pointer RAM, so
one list operation commits per cycle.

4 Rates and conflict stalls
===========================

An arm or a cancel is accepted every cycle while no wheel work is pending.
The following stalls apply.

* An operation waits while stage 1 or 2 holds the same entry, so a burst of
  re-arms of one slot runs at one every three cycles.
* A wheel step waits one cycle for stage 2 to be empty and blocks requests in
  that cycle. Bucket walks take the issue slot ahead of requests.
* A relink commits in two passes (unlink, then link). It waits for an empty
  pipeline and blocks other work for about six cycles.
* A walk waits when the expiry queue has no room for the entries in flight.

A bucket of *N* entries takes about *N* cycles to walk, so an entry can fire
up to *N* cycles after the start of its step, and a step whose walks take
longer than a tick leaves the cursor behind the tick count. The one-tick bound
therefore holds only while the entries drained in one step fit in one tick.
In general the lateness is bounded as follows. While steps are pending, no
request issues, so no entry is linked and no deadline moves. Every linked
entry then moves only to finer levels until it fires or is dropped, so it is
walked at most once per level during the backlog.
A step costs at most 3 *L* + 2 cycles besides its walks (start, one detach
per level and the pipeline refill behind each). With the expiry output ready
every cycle and a tick *T* of at least 2 (3 *L* + 2) cycles, the backlog of
steps shrinks by at least half a step per tick, and an entry fires at most

    *T* + 2 (*L* *A* + 3 *L* + 2) cycles

after its deadline, where *L* is the number of levels and *A* the number of
entries linked in both wheels (at most 2 x ``Cfg.num_slots``). At the shipped
sizes (*L* = 4, *A* = 4,096) this is one tick plus 32,796 cycles (82 us at
400 MHz), about 20 ACK ticks of 4.096 us. A slow expiry consumer adds its own
delay, because the wheel stops firing while the expiry queue is full.

5 Verification
==============

The testbench (``dv/unit/nr_tmr``) runs three instances side by side: the
shipped build, the reduced build, and the reduced build with a wheel of two
levels of eight buckets whose 64-tick span lets parked timers be reached in a
short run. Each drives random arm, cancel and re-arm traffic against a model
that knows only the table values and the tick lengths. Every expiry is checked
against the armed state and firing window of its entry, and entries left armed
past their window are reported as missed.

========================= ========================================================
Phase                     Check
========================= ========================================================
Slot reuse                Long timer (ACK code 31 or over 1,024 ticks) cancelled
                          or overtaken by a short arm of the same entry fires on
                          time.
Withdrawn expiries        Three one-tick timers fire while expiries are
                          stalled. Of the two not offered, one is cancelled and
                          one armed again for longer. Neither queued expiry
                          comes out, and the re-armed timer fires on time.
Past the span             Durations of span + 3, 5 x span and more fire within
                          one tick.
Random, 24 armed at most  Never early, at most one tick plus 24 cycles late, hold
                          covers every armed slot, hold low when idle.
Full buckets              Every entry of both kinds armed for one duration
                          within a few ticks. Never early, no loss, every
                          expiry within the bound of section 4.
Due together              Both tables are loaded with falling durations, and
                          each arm takes the code that makes it fall due in
                          the same tick as the first (or the next one where
                          the arms straddle a tick edge), so each wheel drains
                          one bucket holding all its entries. Never early, no
                          loss, every expiry within the bound of section 4.
Moving deadlines          At a tick of 8 cycles, two entries of 5,000 ticks
                          (level 2 of the full wheel) and two of 100 ticks
                          (level 1) are armed again with the same code at
                          half their duration, 150 times for the short ones
                          and 3 times for the long ones, so their buckets
                          drain while the deadlines keep moving. None fires
                          during the re-arms, each fires within one tick
                          plus 24 cycles of its last deadline. In the small
                          wheel both durations are past the span.
Random, no cap            Never early, no loss, at most 16 ticks late.
Expiry backpressure       Never early, no loss.
Reset in mid-traffic      No handshake during reset, an arm presented in the first
                          cycle after reset fires with the cleared table.
========================= ========================================================

Ticks of 32 to 64 cycles are used so that a run finishes in about half a
minute. Seeds 1 to 3 pass. With at most 24 entries armed, the latest expiry
came 70 cycles after the earliest allowed time at a tick of 64 cycles, and
117 cycles without the cap. With every entry armed within a few ticks, the
latest expiry at seed 1 came 1,083 cycles after its deadline in the shipped
build (bound 32,860 with a 64-cycle tick), 50 in the reduced build (bound
1,100) and 87 in the two-level wheel (bound 568). With timers falling due
together, the latest expiry came 523 cycles after its deadline in the shipped
build (863 timers in both wheels), 91 in the reduced build and 94 in the
two-level wheel (128 timers each). With moving deadlines the latest expiry
came 13 cycles after its last deadline in the shipped build, 14 in the
reduced build and 10 in the two-level wheel. These figures were measured by
``make test TEST=nr_tmr SEED=1``. The moving-deadline phase has been run at
seed 1 only.

6 Not built
===========

Timing at 400 MHz has not been checked. The placement stage holds a 34-bit
compare, a level select and a 512-way head read in one cycle and is the likely
critical path. Every indexed access to the head array and to the armed and
linked bits is written as a decoder with an AND-OR read or a decoded write
enable, so no variable shift over the flattened arrays reaches technology
mapping. Synthesis of this structure has not been run.
