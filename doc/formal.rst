=============
Formal Proofs
=============

SymbiYosys proves, at small sizes, the properties that random simulation is
least likely to hit: order, nothing lost or duplicated, bounded waiting, the
completion and deregistration rules of ``nr_cq`` and ``nr_mpt``, and single
firing in ``nr_tmr``. Each
proof has its own harness in ``dv/formal``, a wrapper module that instantiates
one unit with a reduced ``nr_cfg_t`` or small parameters and states its
properties at the unit's ports. No harness binds into the RTL or names an
internal signal.

1. Harnesses
============

1.1 Structure
-------------

Every harness has the same three ports: ``clk``, ``rst_n`` and a 128-bit
``stimulus`` vector. The unit's inputs are slices of ``stimulus``, so the
solver chooses them freely in every cycle. Where a unit requires a protocol
of its senders (a request held unchanged until accepted, a read answered in
request order), the harness builds that behaviour from ``stimulus`` rather
than assuming it, so the same harness is a legal environment in simulation.
Reset is assumed low in the first cycle and is free afterwards, so every
proof also covers reset in mid-traffic.

The reference state that a property needs (occupancy, a tracked item, a model
of one CQ, walks in flight per key) lives in harness flops that are reset with
the unit. A tracked item is chosen by a free bit: the first accepted item with
that bit set is followed to the output, and the properties require it to leave
once, unchanged, and after every item accepted before it. Because the choice
is free, the proof covers every position in the stream.

Each property is one Boolean expression, written twice in the same harness.
With ``FORMAL`` defined it is an immediate assertion in a clocked block, which
is the form that Yosys accepts. Otherwise it is a concurrent assertion with
``disable iff (!rst_n)``, which Verilator checks.

1.2 Running
-----------

``dv/formal/run.sh`` runs every task of every ``.sby`` file with ``sby -f``
into the build folder given as its argument. A task passes only when sby
exits with status 0 and reports PASS. A failed, undecided or timed-out task is
a failure, and the script then exits non-zero. Each task must end within
600 s. The cover tasks write their traces with the Yosys simulator
(``vcd_sim on``), because the solver's own trace output of the ``nr_mpt``
harness took longer than the search. The RTL is read through the
top-level file list with ``read_slang -f``, and ``SYNTHESIS`` is defined by
``read_slang``, so the units' own simulation assertions are not part of the
proofs.

The script then builds each harness with Verilator ``--assert`` at the
parameters of each task, drives it with ``dv/formal/nr_formal_sim.cpp`` for
200,000 cycles of random stimulus with a reset pulse about every 16,000
cycles, and fails on any assertion. In these runs the units' own assertions
are active as well.

2. Properties
=============

2.1 nr_fifo
-----------

The FIFO is proved at ``Depth`` 1, 2, 3 and 4 with a 4-bit payload. The
harness counts the entries held from the push and pop handshakes. Its
properties are listed below.

============================  ==============================================================
Property                      Statement
============================  ==============================================================
``token_in_order``            The tracked entry pops with the data it was pushed with, at the
                              pop where every entry pushed before it has left
``token_not_skipped``         While the tracked entry is inside, fewer entries are ahead of
                              it than are held
``no_pop_when_empty``         No pop while nothing is held
``no_push_when_full``         ``push_ready`` is low while ``Depth`` entries are held
``count_matches``             ``count`` equals the entries held
``count_bound``               ``count`` never exceeds ``Depth``
``pop_offered``               ``pop_valid`` is high exactly when an entry is held
``push_offered``              From the second cycle after reset, ``push_ready`` is high
                              exactly when fewer than ``Depth`` entries are held
============================  ==============================================================

2.2 nr_skid
-----------

The skid buffer is proved with a 4-bit payload. The properties
``token_in_order``, ``token_not_skipped`` and ``no_pop_when_empty`` are those
of the FIFO, stated on ``in_*`` and ``out_*``. The others follow.

============================  ==============================================================
Property                      Statement
============================  ==============================================================
``held_bound``                At most two entries are held
``out_offered``               ``out_valid`` is high exactly when an entry is held
``in_offered``                From the second cycle after reset, ``in_ready`` is high
                              exactly when fewer than two entries are held
============================  ==============================================================

2.3 nr_rr_arb
-------------

The arbiter is proved at ``Width`` 2, 3, 4 and 5. Requests are free in every
cycle, and ``advance`` is free but only asserted while a request is present,
as the arbiter requires. For each requester the harness counts the grants
taken by others, on ``advance``, while its request stays up. The count
restarts when the request drops or is granted. The properties follow.

============================  ==============================================================
Property                      Statement
============================  ==============================================================
``grant_onehot``              At most one grant bit is set
``grant_requested``           No grant without its request
``grant_given``               A grant is given whenever any request is present
``index_matches``             ``grant_index`` names the granted requester
``bounded_wait``              A held request is granted within ``Width`` grants, that is,
                              at most ``Width`` - 1 grants go to others before it
============================  ==============================================================

2.4 nr_cq
---------

``nr_cq`` is proved with ``num_cqs`` = 4 and the other fields of the reduced
configuration. Commands and CQEs name CQNs 0 to 7, so half of them lie beyond
the table. Create commands use a ring base of ``cqn << 24``, sometimes offset
by 64 bytes to make it misaligned, a log2 size of 0 to 7 and the vector
``cqn + 1``. The async event vector is 2047. The harness places the CQN of
each CQE in its ``qpn`` field, so a data beat can be traced to its CQ. Write
responses return in request order, with at most eight writes outstanding.

One CQN, taken from ``stimulus`` while reset is asserted, is modelled from
the unit description: create, destroy and doorbell effects, the producer
index, the overrun rule, the arm flag and the owner bit. The model advances
at each accepted command or CQE, and the properties below compare the ports
with it.

============================  ==============================================================
Property                      Statement
============================  ==============================================================
``one_accept``                At most one command or CQE is accepted per cycle
``request_expected``          A write request to the tracked ring is issued only for a CQE
                              that the model writes, so nothing is written for an absent or
                              errored CQ or for the CQE that overran
``data_expected``             The same for data beats that carry the tracked CQN
``waiting_bound``             At most four accepted CQEs of the tracked CQ wait for their
                              write request
``token_address``             The tracked CQE's write request comes at its place in the
                              CQ's order, at ``base | (pi mod size) * 64``, 64 bytes long
``token_data``                The tracked CQE's data beat comes at its place in the CQ's
                              order, equals the accepted CQE with the owner bit set to 1
                              on even passes of the ring and 0 on odd ones, and has every
                              ``keep`` bit and ``last`` set
``msix_after_response``       The tracked CQ's vector is requested on ``msix_*`` only while
                              a write response has returned for one of its CQEs that found
                              it armed, and one request is allowed per such response
``event_kind``                Every event on ``uevent_*`` is an overrun or a CQE write error
``overrun_event_once``        An overrun event for the tracked CQ is offered only while the
                              model owes one, and the model never owes two
``overrun_event_offered``     An owed overrun event is offered on ``uevent_*`` from the
                              second cycle after the CQE that overran
``error_event_owed``          A CQE write error event for the tracked CQ is offered only
                              while a write to its ring has returned an error response whose
                              event has not yet been taken
``command_status``            A create, destroy or query response for the tracked CQ comes
                              only in the cycle after the command was accepted, with the
                              status of the command table
============================  ==============================================================

The cover task checks that the proof depth reaches the events that the
properties are about. Its statements are the tracked CQE's write request and
data beat, a beat with the owner bit clear, a tracked MSI-X request taken, an
overrun event taken and a CQE write error event taken. Write responses carry
an error flag chosen freely at every response.

2.5 nr_mpt
----------

``nr_mpt`` is proved with 4 keys, a translation cache of 8 entries in 2 ways
and 2 walks in flight. Each key index ``k`` has its page table at
``k << 32``, so the address of a page-table read names the key index that it
walks for. Regions are 64 KB of 4 KB pages at VA 0, with a free PD and free
rights. Two clients, ``XLAT_GATHER`` and ``XLAT_RESTART``, send requests
with free key index, variant, PD, rights, one of the first 32 pages, an
offset and a length of up to 7 bytes. Commands and requests are held until
accepted. Page-table reads return in request order with a free error bit,
and every entry of a returned line holds the same free 64-bit value.

The harness counts walks in flight per key index. A request carries a marker
bit in its tag when it names the key index and variant of a ``DEREG_MR``
that was accepted two or more cycles before it is offered. The key is
invalid from that point whether or not the command succeeds, because a
failed ``DEREG_MR`` leaves the key unregistered or registered under the
other variant. To keep the marker exact, a ``REG_MR`` of a key index is not
offered while a marked request of that index is waiting or unanswered, no
request is marked while a ``REG_MR`` of its index is waiting, and any later
command of the index clears the mark. The properties follow.

==============================  ============================================================
Property                        Statement
==============================  ============================================================
``done_after_accept``           ``mr_done`` comes only for an accepted command, with its key
``dereg_after_walks``           A ``DEREG_MR`` completes without error only when no
                                page-table read of its key index is in flight
``no_translation_after_dereg``  No marked request gets an ``XLAT_OK`` response, so a
                                translation requested two or more cycles after a
                                ``DEREG_MR`` is taken fails
``dereg_after_drain``           A ``DEREG_MR`` completes without error only after the
                                unit has flipped ``dma_epoch`` and then seen
                                ``dma_epoch_busy`` low for the value it left
==============================  ============================================================

The two ``dma_epoch_busy`` inputs are free at every cycle. The cover task
looks for a completed ``DEREG_MR`` and for the last response to a marked
request.

2.6 nr_tmr
----------

``nr_tmr`` is proved with 4 slots and wheels of 2 levels of 4 buckets. The
tick lengths are 4 to 7 cycles, chosen while reset is asserted. Table writes
are free and set durations of 0 to 7 ticks for codes 0 to 3, and requests use
only those codes. Requests are held until accepted, and ``tmr_expiry_ready``
is free. For each slot and kind the harness counts accepted arms and
delivered expiries. A cancel or a re-arm may still be followed by an expiry
that was queued before it, so the count of expiries is compared with the
count of arms rather than with the armed state. The properties follow.

============================  ==============================================================
Property                      Statement
============================  ==============================================================
``expiry_in_range``           An expiry names a slot of the table
``expiry_per_arm``            For every slot and kind, expiries delivered never outnumber
                              arms accepted, so one armed entry fires at most once
============================  ==============================================================

The cover task reaches an expiry and an expiry of an entry that was armed
twice.

3. Results
==========

The results of a whole run of ``make formal`` (``dv/formal/run.sh``) on this
tree are given in the table below. Run times are the wall-clock seconds that
the script reports for each task, and under one second is given as 1. The
script ran at low priority on a machine shared with other jobs, at a load
average of about 17 to 25 on 8 cores. ``abc pdr`` proves a property for every
reachable state. A ``bmc`` result holds for every trace of up to the stated
number of cycles from reset and says nothing beyond it.

====================  =================  ==================  ========  ========
Task                  Engine             Mode and depth      Result    Time (s)
====================  =================  ==================  ========  ========
nr_cq, bmc            smtbmc bitwuzla    bmc, 13 cycles      Pass      24
nr_cq, cover          smtbmc bitwuzla    cover, 13 cycles    Pass      18
nr_fifo, Depth 1      abc pdr            unbounded           Pass      1
nr_fifo, Depth 2      abc pdr            unbounded           Pass      1
nr_fifo, Depth 3      abc pdr            unbounded           Pass      1
nr_fifo, Depth 4      abc pdr            unbounded           Pass      1
nr_mpt, bmc           smtbmc bitwuzla    bmc, 14 cycles      Pass      15
nr_mpt, cover         smtbmc bitwuzla    cover, 14 cycles    Pass      13
nr_rr_arb, Width 2    abc pdr            unbounded           Pass      1
nr_rr_arb, Width 3    abc pdr            unbounded           Pass      1
nr_rr_arb, Width 4    abc pdr            unbounded           Pass      1
nr_rr_arb, Width 5    abc pdr            unbounded           Pass      1
nr_skid               abc pdr            unbounded           Pass      1
nr_tmr, bmc           smtbmc bitwuzla    bmc, 28 cycles      Pass      32
nr_tmr, cover         smtbmc bitwuzla    cover, 28 cycles    Pass      47
====================  =================  ==================  ========  ========

Every cover statement was reached. The cycles of the first trace that reaches
each event are given in the following table, counted from the reset cycle.

==========  ==========================================  =====
Harness     Event                                       Cycle
==========  ==========================================  =====
nr_cq       Tracked CQE write request and data beat     7
nr_cq       Overrun event taken                         9
nr_cq       Beat with the owner bit clear               11
nr_cq       CQE write error event taken                 12
nr_cq       Tracked MSI-X request taken                 12
nr_mpt      Last response to a marked request           11
nr_mpt      Completed ``DEREG_MR``                      13
nr_tmr      Expiry                                      23
nr_tmr      Expiry of an entry armed twice              24
==========  ==========================================  =====

The answer to a marked request at cycle 11 shows that
``no_translation_after_dereg`` is exercised within the depth of the
``nr_mpt`` proof. The ``nr_tmr`` events lie 4 cycles inside the depth of 28.

An unbounded proof of the ``nr_mpt`` harness with ``abc pdr`` is not part of
``run.sh``. One run outside it, on a tree no later than commit ``b994fcd``,
proved ``dereg_after_drain`` and ``done_after_accept`` for every reachable
state in 1,500 s and left ``dereg_after_walks`` and
``no_translation_after_dereg`` undecided. The model has 11,162 state bits.
Those two properties are therefore proved only to the 14 cycles of the
bounded task.

Every harness was built in Verilator with ``--assert`` at the parameters of
each task and ran 200,000 random cycles without an assertion failure in the
same run of the script. The whole run of ``make formal``, proofs and
Verilator runs together, took 281 s and exited with status 0.

4. Cases found by the harnesses
===============================

The proofs and the Verilator runs of the harnesses found the following
cases in the RTL. Each is a rule of the unit, and the check named
beside it fails when the rule is broken.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Case
     - Check that finds it
     - Rule of the RTL
   * - A ``REG_MR`` is offered in the first cycle after reset, while
       ``mr_cmd_ready`` is still low. A command state machine that leaves
       idle on ``mr_cmd_valid`` alone runs the command and raises
       ``mr_done`` without a handshake, and then runs it a second time,
       which ends with ``error`` = 1 because the key is valid.
     - ``done_after_accept`` at cycle 6, and random simulation of the
       harness
     - The command state machine of ``nr_mpt`` leaves idle only on the
       handshake.
   * - A ``REG_MR`` of key index 2 completes and a ``DEREG_MR`` of the same
       key is accepted. A page-table read under key index 2 is issued in the
       cycle after the command has looked for walks and found none, and
       ``mr_done`` is raised one cycle later with the read in flight.
     - ``dereg_after_walks`` at cycle 12
     - The command waits while any entry under the key index has a walk
       queued or in flight (``nr_mpt`` datasheet, section 5).
   * - An arm waits in the request register of ``nr_tmr`` while wheel steps
       and walks take the issue slot, so its deadline falls behind the
       cursor. With its entry in the bucket being walked, the arm is taken
       as a relink, which unlinks the entry from the detached list.
     - The unit's assertion ``walk_not_early`` in the Verilator run of the
       ``nr_tmr`` harness. The bounded proof does not reach it.
     - A relink is made only when the cursor has not reached the entry's
       bucket. Otherwise the deadline is recorded and the walk reads it.

Whether a walk issued late under a deregistered key is marked dropped is not
visible at the ports of ``nr_mpt`` and is not checked.

``no_translation_after_dereg`` is stated from the acceptance of the
``DEREG_MR``, which is the point from which the unit's own description makes
the key invalid (the key table is written in the second cycle after
acceptance). A ``DEREG_MR`` completes 12 cycles after reset at the earliest,
and a request marked from the completion could not be answered within the
depth, so that form of the property would be vacuous. A marked request is
answered from cycle 11 in the stated form. The completion rule is checked by
``dereg_after_walks``.

5. Not covered
==============

* ``nr_dma`` has no proof. Its reorder buffer must hold the reserve of every
  read client, 119 blocks of 2 beats in the reduced build, and no harness of
  that size was attempted within the five-minute limit. Request
  order per client, writes completing once and the 4 KB rule are left to
  simulation, where the unit's own assertions check the last.
* ``nr_ctx``, ``nr_rtx``, ``nr_rsp``, ``nr_rdat``, ``nr_req`` and
  ``nr_sched`` have no proof. In particular, the rule that a slot whose hold
  bit is set is never chosen as a victim, and completion order in
  ``nr_rtx``, are not proved.
* ``nr_tmr`` is proved at 2 levels of 4 buckets. With ticks of at least
  four cycles, only timers of a few ticks fire within 28 cycles, so
  re-linking at a finer level and parking beyond the span are not reached.
  Expiry timing and ``hold`` are not checked.
* The ``nr_cq``, ``nr_mpt`` and ``nr_tmr`` proofs are bounded, and progress
  is not proved for them. A CQE that the model writes is not shown to be
  written eventually, a ``DEREG_MR`` is not shown to complete, and an armed
  timer is not shown to fire.
* ``nr_cq`` is proved with in-order write responses, one model CQ at a time,
  log2 ring sizes up to 7, and every ring base aligned or 64 bytes off. The
  async event path to ``msix_*`` is not checked, and its vector only keeps
  it apart from the CQ vectors.
* ``nr_mpt`` is proved with 4 KB pages only, two of its five clients, short
  requests, and no ``REG_MR`` of a key index while a marked request of that
  index is open. The translated
  addresses and the order of responses per client and slot are not checked.
  At 2 walks in flight the unit keeps no entry reserve per client, so the
  reserve is not part of the proof. Parking for want of an answer credit is,
  because ``xlat_rsp_ready`` is free.
* A proof holds for the configuration it was run at, and not for the shipped
  sizes.
