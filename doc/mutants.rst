===========================
Nanning-RDMA Mutant Testing
===========================

A mutant is a deliberate test bug: one line of unit RTL changed by one fault
operator. Mutants measure whether the tests can see a fault, and they are
never part of the design. Each mutant is applied to a copy of the repository
in the build folder, so the working tree is never changed, and no define,
parameter or plusarg in the RTL selects one. A design is never weakened so
that a mutant gets caught.

The mutants are kept in one table, ``dv/mutants/mutants.tsv``. The first
draw gave 30 rows (M01 to M30). Two of them later left the table and came
back as M31 and M32 (section 3.1), so the table holds 32 rows, 30 of them
live. Each row names the test that must catch its mutant, and the mutant is
killed when that test fails by its own checks on the mutated copy. CI runs
every row (``make mutants`` in ``.ci/run``) and prints the counts.

1. Table
========

1.1 Columns
-----------

The table is tab-separated, with one header line. Its columns are listed
below.

============  ===================================================================
Column        Content
============  ===================================================================
``id``        ``M01`` upward, never reused
``unit``      Unit folder of the line (``nr_cmd`` to ``nr_pkt``)
``file``      RTL file, relative to the repository root
``line``      Line number in the current RTL
``old``       The exact line before the fault, indentation included
``new``       The exact line after the fault
``kind``      ``control`` or ``data``
``operator``  Fault operator from section 1.3
``test``      Test that must catch the mutant, as ``name:seed``
``status``    ``pending``, ``ci``, ``equivalent``, ``waived`` or ``known``
============  ===================================================================

A test name is either a unit testbench (``nr_ctx``, ``nr_rtx``, ``nr_tmr``,
``nr_rsp``, ``nr_rdat``, ``nr_mpt``, ``nr_dma``) or a top-level test of the
suite list. Rows of units without a testbench of their own name a top-level
test.

1.2 Drawing
-----------

``dv/mutants/nr_mutant_draw.py`` draws the rows with ``shuf``. Its random
source is a byte stream made from SHA-256 of a seed string, so a draw from the
same RTL and seed gives the same rows. The first draw used the seed
``nr-mutants-1``.

A candidate line is a statement line in one of the twelve unit folders under
``rtl/``. Packages, the common blocks and ``nr_top`` are not drawn. Lines in
comments, port lists, type definitions, declarations, parameter overrides,
loop headers, elaboration checks and the ``ifndef SYNTHESIS`` assertion
section are not drawn either, nor are lines that test ``rst_n``. A line is
a candidate only if at least one operator changes it.

A line is ``control`` when it is an ``if`` or ``case`` condition, or when it
drives a state, a handshake, a counter or pointer, an enable, or any
single-bit flag. Every other line is ``data``. The classification is made
from names and declarations, and a handful of rows sit on the border (a
multi-bit flag vector is counted as data).

The draw shuffles the unit order, then fills 30 slots in turn over the
shuffled units, so that six units get three rows and six get two. Kinds
alternate over the slots, which gives exactly 15 control and 15 data rows. A
unit that runs out of one kind gives a line of the other.

1.3 Operators
-------------

Each row takes its fault from the fixed list below. The operators are tried
in list order, starting at the row number modulo 17, and the first one that
changes the line is used. Only the first match on the line is changed.

=====================  ===========================================================
Operator               Change
=====================  ===========================================================
``invert_condition``   ``if (x)`` becomes ``if (!(x))``
``eq_to_ne``           ``==`` becomes ``!=``
``ne_to_eq``           ``!=`` becomes ``==``
``lt_to_le``           ``<`` becomes ``<=``
``gt_to_ge``           ``>`` becomes ``>=``
``ge_to_gt``           ``>=`` becomes ``>``
``and_to_or``          ``&&`` becomes ``||``
``or_to_and``          ``||`` becomes ``&&``
``swap_bit_const``     ``1'b0`` and ``1'b1`` are swapped
``enable_to_zero``     The value driven onto an enable or handshake becomes ``1'b0``
``plus_to_minus``      Binary ``+`` becomes ``-``
``minus_to_plus``      Binary ``-`` becomes ``+``
``and_to_or_bits``     Bitwise ``&`` becomes ``|``
``or_to_and_bits``     Bitwise ``|`` becomes ``&``
``xor_to_or``          ``^`` becomes ``|``
``drop_negation``      A ``!`` or ``~`` is removed
``off_by_one``         A decimal or sized constant is increased by one
=====================  ===========================================================

1.4 Rules
---------

The table is committed before any of its rows is run. A later draw (with a
new seed) only appends rows, skipping lines already in the table. When the
RTL around a row changes, the row follows the line that now does the job of
its line, with the same operator on it, and its old and new text are updated.
A row whose job is gone from the design entirely leaves the table. A row that
once left the table while its job was still in the design comes back as a
new row (section 3.1).

A row is ``pending`` until its named test passes on the unmodified design. It
becomes ``ci`` in the change where that happens. A ``ci`` row must be killed.
A surviving row gets a new test that kills it, or is proved equivalent with
eqy and marked ``equivalent``. At most two rows may be ``waived``, each with
its reason in section 3. A survivor left after a real effort is marked
``known`` and listed with the known issues of the README. Every row is run
whatever its status, and only ``ci`` rows fail the run.

2. Running
==========

``make mutants`` runs ``dv/mutants/nr_mutant_run.sh $(BUILD)/mutants`` with
``JOBS`` rows at once. Row identifiers given after the folder restrict the
run to those rows. ``.ci/run`` calls it after ``make test``. The script works
as follows:

1. The tracked and untracked, not ignored, files of the repository are copied
   into the output folder. Every later step works on copies of that folder.
2. Every test that a row names is run once on the unmodified copy. Its
   testbench is taken from the build folder named by ``NR_MUTANT_REUSE``
   (``make mutants`` names ``$(BUILD)``) when make finds it up to date there
   and the caller supplies the compiler cache, and is otherwise built from
   the copy. A test that does not pass judges no mutant, and its rows are
   reported as not judged. With ``MUTANT_LOGS`` set to the log folder of a
   whole suite run on that build (``.ci/run`` gives ``build/logs``), a test
   whose one suite line passed there is not run again when its testbench was
   taken from the build folder and its log is newer than the testbench. Its
   log gives the run time and the cycles of the baseline. A unit test needs
   no suite line, because the suite runs every unit testbench with the same
   arguments.
3. The old text is compared with its line. When the line has moved, the old
   text must occur exactly once in the file, and that line is used.
   Otherwise the row is reported as line gone.
4. The mutated copy is built with the same Makefile target and the test is run
   once, with its seed, through the suite runner.

The rows of top-level tests are started first, because their builds take
longest. A mutant build is given the cores that the running rows leave
free, shared among the rows that start at that moment, and at least one.

Every build goes through ccache, and ``.ci/run`` puts the cache in the build
folder, so the mutant builds reuse the objects of the CI build. A mutant that
leaves the generated C++ headers unchanged recompiles only the few objects
that hold its unit's code. Verilator inlines every unit into the engine class
``nr_top``, and every object of the top-level testbench includes that class
header through the precompiled header and the symbol table. A mutant that
lets Verilator fold a signal away (M18 and M23) removes members from the
header and renumbers its temporaries, so its build misses the cache for every
object and compiles the whole testbench.

Each result line ends with the CPU seconds of the row's build and run, and
the script ends with the sums over the row builds, the row runs and the
baseline runs. The costs of the rows are listed below.

The run of ``make mutants`` on this tree with two rows at once (``JOBS=2``,
load average 4 to 22) took 4,812 s of CPU time and 57.5 minutes. Its rows
are listed below by kind.

=============================================  ====  ====================  ========
Rows                                           Rows  Builds                Runs
=============================================  ====  ====================  ========
Top-level, engine class header unchanged       14    1,555 s, 95 to 137 s  187 s
                                                     a row
Top-level, engine class header changed (M18,   2     982 and 960 s         3 s
M23)
Unit testbench                                 14    898 s, 5 to 131 s     84 s
                                                     a row
=============================================  ====  ====================  ========

About 75 s of each top-level row's build is Verilator on the whole design.
The runs of the baseline took another 135 s, because that run had no suite
logs for the top-level tests. M09 and M20 still survived their unit
testbenches (``nr_mpt`` and ``nr_dma``) on this tree, so no further row can
name a unit testbench in place of its top-level test.

A top-level run of a mutant gets a cycle watchdog of four times the cycles
of the unmodified run plus 20,000, given as ``+watchdog``, so that a hang
ends as a failure reported by the testbench. The unit testbenches have
watchdogs of their own. The wall-clock and CPU limit of a run, ten times the
unmodified run time plus 300 s, only stops a run that no watchdog ends, and
is not a kill.

The result of each row is classified from its log as shown below. Only
``killed`` counts as a kill.

===============  ===========================================================================
Result           Condition
===============  ===========================================================================
``killed``       The log holds ``RESULT: FAIL`` (the test's own checks, the packet check or
                 the cycle watchdog), or a failed design or testbench assertion and no
                 ``RESULT: PASS``
``survived``     The log holds ``RESULT: PASS`` and no failure
``build-error``  The mutated copy did not build
``time-out``     The wall-clock or CPU limit was reached
``no-result``    The run ended without a result line, for example by a crash
``line-gone``    The old text is no longer in the file
``not-judged``   The test does not pass on the unmodified design
===============  ===========================================================================

The log decides, not the suite runner's exit status, because the suite runner
passes a failing test whose name is on the known-issue list. The script
writes ``results.tsv`` in the output folder, prints one line per row and the
count of each result, and exits non-zero if any ``ci`` row has a result
other than ``killed``.

3. Results
==========

3.1 Rows changed since the draw
-------------------------------

Two rows left the table as line gone while their job was still in the
design. They are back as new rows, with the same operator on the line that
does the job, as listed below.

=====  ========  ====================================================  ====================================
Row    Back as   Line at the draw                                      Line now
=====  ========  ====================================================  ====================================
M02    M32       ``nr_sched.sv``: the tracked-slot vector was the OR   ``nr_sched_hold.sv``: the hold
                 of a bit per tracker entry (``|`` to ``&``)           vector is the OR of the busy and
                                                                       tracked flops (``|`` to ``&``)
M17    M31       ``nr_rdat_exec.sv``: beats of a Read piece for the    ``nr_rdat_fetch.sv``: buffer rows
                 response buffer, with the width ``BufPtrW + 1``       of a Read packet; the line holds no
                 of its cast (``+`` to ``-``)                          width sum, so the operator is applied
                                                                       to its first ``+`` as the draw does
=====  ========  ====================================================  ====================================

M17 survived its only judged run. M02 was never run before it left.

Other rows followed the RTL, with the same operator on the line that does
the job. M03, M12, M13, M14, M15, M24, M27 and M28 moved into the files
split from their units. The text of five rows changed with the code, as listed
below. M03, M19, M24 and M27 changed in indentation only.

=====  =====================================================================
Row    Change of the line
=====  =====================================================================
M07    The placement guard ``!mid_empty_job`` became ``!answers_done`` when
       the placement began counting its translation answers
M12    The LRU helper became ``ctx_age_index(Ways, low, high)``
M14    The doorbell queue write was guarded by ``if (db_push)`` with the
       merge inside. The split doorbell block writes under
       ``if (push && merge)`` and then ``else if (push)``, and the fault
       is on the first of the two
M26    The pacing bucket count moved from stage 3 to stage 2 and gained the
       ``g2_wait`` select
M28    The stale flag ``expiry_stale_q`` became ``stale_q`` in the expiry
       file
=====  =====================================================================

M09's text occurs twice in its file, in the reset branch and as the default
clear. The row was drawn on the reset branch, so it carries that line number.
No fault and no operator was changed.

Two rows name another test than at the draw, because the named test never
reaches the faulted behaviour. M13 (the optional attributes of a move from
RTS to RTS) names ``qp_transitions`` in place of ``send_basic``, which never
modifies a QP in RTS. M30 (the size of a CQ ring) names ``cq_overrun`` in
place of ``send_basic``, which never fills a CQ.

Two more rows name the testbench of their unit in place of a top-level test,
because a unit build costs a small part of a top-level one. M08 names
``nr_dma`` in place of ``backpressure`` and M21 names ``nr_mpt`` in place of
``write_unaligned_pages``. In a run of the four rows of those units against
their unit testbenches, M08 was killed by the assertion ``ar_in_page`` and
M21 by the testbench's own checks, while M09 and M20 survived. M09 and M20
therefore keep their top-level tests.

3.2 Results on the current RTL
------------------------------

The table below gives the run of ``make mutants`` in a whole ``.ci/run`` on a
clean clone of the code of commit ``b06353c`` on eight cores, beside ``make
formal``, with the baseline taken from the suite's logs. 28 of the 30 rows
were killed, 2 survived (M26 ``known`` and M27 ``waived``), and no ``ci`` row
was left alive. Formal and the mutant rows took about 20 minutes of that
run, which took 43.3 minutes in all. The two top-level mutant builds that
change the header of the inlined engine class (M18 and M23) compile the
whole testbench. Seen gives what stopped the run.

=====  ========  ===========================  ========  ========  ======================================
Row    Unit      Test                         Status    Result    Seen
=====  ========  ===========================  ========  ========  ======================================
M01    nr_cmd    ``send_basic:1``             ci        killed    cycle watchdog
M03    nr_req    ``send_write_sweep:1``       ci        killed    assertion ``response_slot_matches``
M04    nr_tmr    ``nr_tmr:1``                 ci        killed    own check
M05    nr_rdat   ``nr_rdat:1``                ci        killed    own check
M06    nr_cq     ``send_basic:1``             ci        killed    own check
M07    nr_rtx    ``nr_rtx:1``                 ci        killed    testbench watchdog
M08    nr_dma    ``nr_dma:1``                 ci        killed    assertion ``ar_in_page``
M09    nr_mpt    ``write_unaligned_pages:1``  ci        killed    assertion ``mr_done_expected``
M10    nr_rsp    ``nr_rsp:1``                 ci        killed    testbench watchdog
M11    nr_pkt    ``loss_random:1``            ci        killed    assertion ``release_only_used``
M12    nr_ctx    ``nr_ctx:1``                 ci        killed    own check
M13    nr_cmd    ``qp_transitions:1``         ci        killed    own check
M14    nr_sched  ``send_write_sweep:1``       ci        killed    cycle watchdog
M15    nr_req    ``send_write_sweep:1``       ci        killed    assertion ``pend_within_depth``
M16    nr_tmr    ``nr_tmr:1``                 ci        killed    assertion ``not_ready_in_sweep``
M18    nr_cq     ``send_basic:1``             ci        killed    assertion ``a_write_queue_room``
M19    nr_rtx    ``nr_rtx:1``                 ci        killed    own check
M20    nr_dma    ``backpressure:1``           ci        killed    assertion ``beat_has_read``
M21    nr_mpt    ``nr_mpt:1``                 ci        killed    own check
M22    nr_rsp    ``nr_rsp:1``                 ci        killed    testbench watchdog
M23    nr_pkt    ``loss_random:1``            ci        killed    own check
M24    nr_ctx    ``nr_ctx:1``                 ci        killed    assertion ``release_counted``
M25    nr_cmd    ``send_basic:1``             ci        killed    cycle watchdog
M26    nr_sched  ``static_rate_pacing:1``     known     survived  passed
M27    nr_req    ``send_write_sweep:1``       waived    survived  passed
M28    nr_tmr    ``nr_tmr:1``                 ci        killed    own check
M29    nr_rdat   ``nr_rdat:1``                ci        killed    assertion ``last_matches``
M30    nr_cq     ``cq_overrun:1``             ci        killed    own check
M31    nr_rdat   ``nr_rdat:1``                ci        killed    assertion ``rows_match_beats``
M32    nr_sched  ``send_write_sweep:1``       ci        killed    assertion ``granted_slot_held``
=====  ========  ===========================  ========  ========  ======================================

3.3 Survivors
-------------

Three rows survived a run of the test they named first. Each is listed below
with what was done.

=====  ======================================================================
Row    Outcome
=====  ======================================================================
M13    Survived ``send_basic``, which never moves a QP from RTS to RTS.
       Killed by ``qp_transitions``, which refuses a modify with a wrong
       current state (status 3 where 2 is expected)
M26    Survived ``send_write_sweep``, which has no paced QP. It names
       ``static_rate_pacing``, whose rate check can see a pacing delay two
       buckets short. It survived there too,
       and ``paced_sl_mix`` in a run outside CI. The calendar offset only
       sets when a paced QP is looked at again, and the grant stage decides
       from its own count whether the QP may send, so the fault cannot make
       a QP send above its rate. It makes the QP slower instead: the paced
       QP of ``static_rate_pacing`` sent 1.126 bytes a cycle, where the
       unmodified design sends 2.395 against a limit of 2.462. Neither the
       interface specification (section 7.3) nor any test bounds a paced
       QP's rate from below, so the row is ``known`` and listed with the
       known issues
M27    Survived ``send_write_sweep``, and is waived (below)
=====  ======================================================================

M27 removes the slice row write of a grant that stops on SQD, on a WQE to
be read again or on the message limit, so the grant sequence of the QP is not
advanced at such a stop. WQE reads of the stopped grant that are still in
flight are dropped anyway by the live-grant flag, and the next grant advances
the sequence itself and starts its reads at the stopped WQE, whose fetch
index a returning read must match. The fault can only show when the 4-bit
sequence wraps after 16 advances while a read of an old grant is still in
flight, which no test reaches. An eqy proof on ``nr_req_decide`` alone cannot
show this, because the row write enable is an output of the module, and no
sequential proof at the ``nr_req`` level was made. M27 is the only waived
row.
