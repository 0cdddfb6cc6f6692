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

``hold[slot]`` is high from the cycle after an arm is accepted until the entry
is cancelled or fires. The expiry queue is eight entries deep, and the wheel
stops firing while it has no room.

After reset, ``tmr_req_ready`` stays low for one cycle per entry plus one
(4,097 cycles at the shipped size) while the entry words are cleared. Ticks
and wheel steps run from the end of reset.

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
``nr_tmr``        Request register, issue, pipeline, entry RAMs and their
                  clearing after reset, commit, walk and replay registers
``nr_tmr_clock``  Duration tables, tick counters and wheel cursors
``nr_tmr_place``  Level, bucket and drain time of a placed entry
``nr_tmr_heads``  Bucket head RAM with write forwarding, head valid bits
``nr_tmr_hold``   Per-entry hold bits and the ``hold`` output
``nr_tmr_expiry`` Expiry queue with withdrawal of replaced timers
``nr_tmr_store``  Pointer and entry word RAMs, clearing after reset
``nr_tmr_ram``    Banked RAM with address registers per bank and a
                  read bypass
================= ==========================================================

Requests and wheel work share one five-stage pipeline.

===== ======================================================================
Stage Work
===== ======================================================================
Issue Pick one operation: replayed relink, wheel step, bucket walk, request.
      Load its entry into the address registers of the RAM banks.
0     Read the pointer and entry RAMs from those registers.
1     Subtract the wheel cursor from the deadline. Compare the deadline with
      the drain time of the bucket that holds the entry, and that drain time
      with the cursor.
2     Place the entry (level, bucket, drain time) and decide the commit
      (link, update, relink, fire, drop, unlink). Read the head of the bucket
      it links into or unlinks from.
3     Write the head RAM and the head valid bit, load the pointer and
      entry word writes into the bank registers, queue an expiry, release
      the hold of a fired entry. The bank registers write the RAMs at the
      end of the next cycle.
===== ======================================================================

Each pointer and entry RAM is split into banks of 512 entries (four rows of
register-file tiles), and every bank has its own read and write address
registers, loaded only when the bank is accessed. No net from the issue or
commit logic therefore reaches the tiles, and each address register drives
at most eight of them. A read in the cycle of a write to the same word
returns the written word from a bypass register, because the tile leaves
that read undefined.

A wheel step advances the cursor of one kind by one tick. It detaches the
bucket of every level whose boundary the new cursor crosses, the highest level
first, and walks its list. A walked entry that is not
armed is dropped. One whose deadline is reached fires. Any other entry is
linked again by its remaining time exactly as a new arm is, at whatever level
that time gives. Without a re-arm this is a finer level, but an arm that
moved the deadline later (the ACK timer on progress) can send the entry back
to the level it came from or higher, and it fires only at its last deadline.
An entry more than a span ahead is parked in the furthest bucket of the top
level and placed again when that bucket drains. The cursor trails the tick
count while a step is being drained, and catches up one step at a time.

The next pointer of a walked entry is in stage 1 two cycles after the entry
issues, so one list could be walked only every other cycle. Each bucket
therefore holds two lists (lanes) with a head each, and the walk issues from
the two lanes in turn, one entry per cycle. An insert takes an empty lane if
there is one and otherwise alternates between the lanes on a turn bit kept
per bucket, so the lanes of a bucket differ by at most one entry, plus one
for each entry unlinked from it by a relink. The lane of a linked entry is
kept in its entry word for the unlink. A bucket whose lanes hold *a* and *b*
entries drains in 2 max(*a*, *b*) cycles or less, which is *a* + *b* + 1 when
they are balanced.

The state is held as follows. Every array over 4,096 bits is a
``nr_ram_1r1w`` with a registered read, which maps to ASAP7 register-file
macros.

============== ============================ ========= ==============================
Storage        Contents                     Kind      Accesses per cycle
============== ============================ ========= ==============================
Next pointers  4,096 x 13 bits              1r1w RAM  1 read, 1 write
Prev pointers  4,096 x 12 bits              1r1w RAM  1 read (unlink only), 1 write
Entry words    4,096 x 79 bits: deadline,   1r1w RAM  1 read, 1 write
               drain time, level, bucket,
               lane, armed, linked
Bucket heads   512 x 24 bits: both lanes    1r1w RAM  1 read (stage 2 or a detach),
                                                      1 write
Head valid     512 x 2 bits                 flops     2 reads, 1 write and 1 clear
Lane turns     512 bits                     flops     1 read, 1 write
Holds          4,096 bits                   flops     set or clear at acceptance,
                                                      clear at an expiry
Duration table 2 x 32 x 32 bits             flops     read at acceptance
Expiry queue   8 x 13 bits: entry and       flops     1 push, 1 pop, marks on
               withdrawn mark                         acceptance
============== ============================ ========= ==============================

A link needs one write to each RAM (new entry's next pointer, old head's
previous pointer, entry word, bucket head), and an unlink one write to each
pointer RAM, the entry word and possibly the head, so one list operation
commits per cycle. A head write rewrites both lanes of the bucket, taking the
lane it does not change from the word that stage 2 read. The head RAM
returns the word of the read cycle, so a head written by stage 3 in the
cycle that stage 2 reads it is forwarded. A detach
clears the head valid bit only. The RAMs hold no reset value, so after reset
the entry words are written to zero one per cycle, clearing the armed and
linked bits, before the first request is accepted.

The armed bit in the entry word decides what a walk does with the entry. The
hold bits follow the requests instead. An arm sets the entry's bit and a
cancel clears it when the request is accepted, and an expiry clears it at
commit unless a later request for the entry has been accepted. ``hold`` is the
OR of the two kinds of each slot.

4 Rates and conflict stalls
===========================

An arm or a cancel is accepted every cycle while no wheel work is pending.
The following stalls apply.

* An operation waits while stage 0, 1 or 2 holds the same entry, so a burst
  of re-arms of one slot runs at one every four cycles. An operation in
  stage 3 does not block it, because its writes reach the RAMs at the edge
  of the new read and are returned by the bypass.
* A wheel step waits for stages 2 and 3 to be empty and blocks requests
  meanwhile. Bucket walks take the issue slot ahead of requests. The first
  entry of each lane of a detached bucket issues one cycle after the detach,
  when the head RAM returns both, and the detach of the next level waits for
  stage 2 to be empty. While one lane waits for its next pointer and the
  other is empty, a request can take the issue slot.
* A relink commits in two passes (unlink, then link). Requests stop for two
  cycles when it is decided, and it then waits for an empty pipeline and
  blocks other work for about ten cycles. The two requests issued behind
  it can be relinks too, and wait in a replay queue of three.
* A walk waits when the expiry queue has no room for the entries in flight.

A bucket of *N* entries with balanced lanes takes about *N* cycles to walk,
so an entry can fire up to *N* cycles after the start of its step, and a step
whose walks take longer than a tick leaves the cursor behind the tick count.
The one-tick bound therefore holds only while the entries drained in one step
fit in one tick. In general the lateness is bounded as follows. While steps
are pending, requests issue only in cycles that the walk cannot use. If none
issues, no entry is linked and no deadline moves, and every linked entry moves
only to finer levels until it fires or is dropped, so it is walked at most
once per level during the backlog. A step costs at most 6 *L* + 2 cycles
besides one cycle per walked entry (start, and per level the detach, the head
read, the four-cycle pipeline drain and the odd entry of a lane). With the
expiry output ready every cycle and a tick *T* of at least 2 (6 *L* + 2)
cycles, the backlog of steps shrinks by at least half a step per tick, and an
entry fires at most

    *T* + 2 (*L* *A* + 6 *L* + 2) cycles

after its deadline, where *L* is the number of levels and *A* the number of
entries linked in both wheels (at most 2 x ``Cfg.num_slots``). At the shipped
sizes (*L* = 4, *A* = 4,096) this is one tick plus 32,820 cycles (82 us at
400 MHz), about 20 ACK ticks of 4.096 us. Lanes left unbalanced by relinks
cost up to one more cycle per entry, which doubles the *L* *A* term in the
worst case. A request that issues during the backlog and moves a deadline
later can make its entry walked once more. This bound is reasoned from the
pipeline. The testbench checks the tighter figure *T* + 2 (*L* *A* + 4 *L* +
2) of the structure before the lanes (section 5). A slow expiry consumer adds
its own delay, because the wheel stops firing while the expiry queue is full.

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
minute of CPU time, and the moving-deadline phase uses 8 cycles. Seeds 1 to
3 pass. The figures below are those of seed 1, measured by
``make test TEST=nr_tmr SEED=1``, and count the cycles from the deadline to
the latest expiry.

======================================= ======== ======= ===========
Phase                                   Shipped  Reduced Two levels
======================================= ======== ======= ===========
Random, 24 armed at most                70       62      60
Random, no cap                          104      67      60
Full buckets                            964      50      86
Due together                            458      103     96
Moving deadlines (after the last one)   15       15      15
Bound of section 4 used by the check    32,868   1,108   572
======================================= ======== ======= ===========

In the due-together phase the shipped build had 766 timers in both wheels
and the reduced builds 128 each.

The top-level tests below reach the timers and pass at seed 1 in the suite,
each run by ``make test TEST=<name> SEED=1``: ``write_basic``,
``loss_random`` (its suite line), ``retry_exhausted``, ``rnr_retry``,
``rnr_infinite_modify_error``, ``rnr_flush_in_flight``,
``rnr_exhausted_in_flight``, ``dr23_rnr_duplicate_nak``,
``dr23_rnr_sequence_nak``, ``dr28_rnr_park``, ``rnr_psn_wrap``,
``evict_timer_read``, ``read_cut_timeout`` (also seed 2),
``perf_nak_restart``, ``reset_idle``, ``reset_first_cycle`` and
``reset_mid_traffic``.

6 Timing and open work
======================

The shipped build was synthesized with ``make synth NR_SYNTH_TOPS=nr_tmr``
(ASAP7 slow corner, 2,500 ps, before placement) from commit ``e528c3b``. It
meets the clock with 68,241 cells, among them 132 ``fakeregfile_128x64``
tiles, and a worst setup slack of +491.5 ps with no failing endpoint. Section
7.1 of the physical design document gives the paths. The bank address and
data registers in front of the tiles are needed for that figure, because
the nets from the issue and commit logic to 64 or 128 tiles fail the clock
when they drive the tiles directly.

The unit has not been timed after placement. The pre-placement figure treats
every net as ideal, and six pins of one net are over the slew limit of the
library.

The entry words are cleared for one cycle per entry after reset (8 cycles at
the four slots of the formal harness), so every expiry comes that much later
after reset. The cover task of ``dv/formal/nr_tmr.sby`` reaches the first
expiry in step 23 and the expiry of a re-armed entry in step 24, within its
depth of 28, and the bounded proof and the cover pass at that depth in the
run of ``make formal`` (Formal Proofs, section 3).
