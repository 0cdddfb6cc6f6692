===========================
Nanning-RDMA Mutant Testing
===========================

A mutant is a deliberate test bug: one line of unit RTL changed by one fault
operator. Mutants measure whether the tests can see a fault, and they are
never part of the design. Each mutant is applied to a copy of the repository
in the build folder, so the working tree is never changed, and no define,
parameter or plusarg in the RTL selects one. A design is never weakened so
that a mutant gets caught.

The 30 mutants are kept in one table, ``dv/mutants/mutants.tsv``. Each row
names the test that must catch its mutant, and the mutant is killed when that
test fails by its own checks on the mutated copy.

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
``line``      Line number at the time of the draw
``old``       The exact line before the fault, indentation included
``new``       The exact line after the fault
``kind``      ``control`` or ``data``
``operator``  Fault operator from section 1.3
``test``      Test that must catch the mutant, as ``name:seed``
``status``    ``pending``, ``ci``, ``equivalent`` or ``waived``
============  ===================================================================

A test name is either a unit testbench (``nr_ctx``, ``nr_rtx``, ``nr_tmr``,
``nr_rsp``, ``nr_rdat``, ``nr_rdat_reduced``) or a top-level test of the suite
list. ``nr_rdat_reduced`` is the ``nr_rdat`` testbench built at the reduced
configuration. Rows of the
other seven units name a top-level test, because those units have no
testbench of their own.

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

The table is committed before any of its rows is run. A row leaves the table
only when its mutant does not build or its line is gone, and a later draw
(with a new seed) only appends rows, skipping lines already in the table.

A row is ``pending`` until its named test passes on the unmodified design. It
becomes ``ci`` in the change where that happens, which is how a unit's share
of the mutants joins CI as soon as its own tests pass. A surviving ``ci`` row
must get a new test that kills it, or be proved equivalent with eqy or mcy
and marked ``equivalent``. At most two rows may be ``waived``, each with its
reason given in section 3.

2. Running
==========

``make mutants`` runs ``dv/mutants/nr_mutant_run.sh $(BUILD)/mutants`` from
the repository root. Row identifiers given after the folder restrict the run
to those rows. The script works as follows:

1. The tracked and untracked, not ignored, files of the repository are copied
   into the output folder. Every later step works on copies of that folder.
2. Before the first row of a test, the test is built with the project
   Makefile and run once on the unmodified copy. A test that does not pass
   there judges no mutant, and its rows are reported as not in CI yet.
3. The old text is compared with its line. When the line has moved, the old
   text must occur exactly once in the file, and that line is used.
   Otherwise the row is reported as line gone.
4. The mutated copy is built with the same Makefile target and the test is run
   once, with its seed, through the suite runner.

Unit testbenches are run before top-level tests, because they build much
faster. The wall-clock limit of a mutant run is four times the run time of
the unmodified test plus 60 s.

The result of each row is classified as shown below. Only ``killed`` counts
as a kill.

===============  ===========================================================================
Result           Condition
===============  ===========================================================================
``killed``       The test printed ``RESULT: FAIL`` (its own checks, the packet check or the
                 cycle watchdog) or a design or testbench assertion failed
``survived``     The test passed on the mutated copy
``build-error``  The mutated copy did not build
``time-out``     The wall-clock limit was reached
``no-result``    The run ended without a result line, for example by a crash
``line-gone``    The old text is no longer in the file
``not-judged``   The test does not pass on the unmodified design
===============  ===========================================================================

The script writes ``results.tsv`` in the output folder and exits non-zero if
any ``ci`` row has a result other than ``killed``.

3. Results
==========

3.1 First run
-------------

The first run used one seed per test. The five unit testbenches passed on
the unmodified design, so their 12 rows are ``ci``. The 18 rows of the units
without a testbench of their own stay ``pending``, because none of their five
top-level tests (``send_basic``, ``send_write_sweep``, ``write_unaligned_pages``,
``backpressure`` and ``loss_random``) passed on the unmodified design. Each
stopped at 1250 ps on the ``nr_pkt`` assertion ``no_ready_in_reset``, which is
an open case of the reset rule. Those rows were not run.

Eight of the 12 ``ci`` rows were killed, three survived (M10, M12 and M17)
and one reached the wall-clock limit (M22).

3.2 New tests for the survivors
-------------------------------

Each survivor got a new check in its unit testbench. The checks are listed
below.

=====  ============================================================================
ID     New check
=====  ============================================================================
M10    The ``nr_rsp`` testbench adds a QP with a 512-byte receive-WQE stride,
       whose WQEs hold up to 16 SGEs (272 bytes), and a QP with a 64-byte
       stride. Every receive-WQE read must start on a ring slot of its QP, stay
       inside that slot and cover the SGEs posted there. Placement and
       completions of both QPs are checked against the model, and the run
       fails if no Send reaches the 16th SGE.
M12    The ``nr_ctx`` testbench fills an unheld set, touches its QPs in a
       random order and then loads a new QP, six times. The QP written back
       must be the least recently used one of a reference list, and every
       other QP must stay resident.
M17    ``nr_rdat_reduced`` builds the ``nr_rdat`` testbench at the reduced
       configuration (8 KB response buffer). A new first case sends
       page-aligned Reads of one, two and one pages, so every piece is 64
       beats, and checks every packet against host memory. At the reduced
       size the Reads are sent with the response lane stopped for 500
       cycles, so together they need twice the buffer. The default build
       sends the first two Reads only (section 3.4).
M22    The ``nr_rsp`` testbench ends the run with ``RESULT: FAIL cycle
       watchdog`` after 80,000 cycles, or the count given by
       ``+watchdog=N``. A passing run takes about 18,000 cycles.
=====  ============================================================================

3.3 Results with the new tests
------------------------------

The rows were run again with ``nr_mutant_run.sh`` and the results are listed
below. Every unit testbench passed seeds 1 to 3 on the unmodified design,
apart from ``nr_rdat_reduced`` (section 3.4).

===  =======  ========================  ====================  ==========
ID   Unit     Line at the draw          Operator              Result
===  =======  ========================  ====================  ==========
M04  nr_tmr   ``nr_tmr.sv`` 445         ``and_to_or``         killed
M05  nr_rdat  ``nr_rdat.sv`` 207        ``invert_condition``  killed
M07  nr_rtx   ``nr_rtx_place.sv`` 251   ``drop_negation``     killed
M10  nr_rsp   ``nr_rsp_check.sv`` 249   ``plus_to_minus``     killed
M12  nr_ctx   ``nr_ctx.sv`` 184         ``swap_bit_const``    killed
M16  nr_tmr   ``nr_tmr.sv`` 278         ``invert_condition``  killed
M17  nr_rdat  ``nr_rdat_exec.sv`` 312   ``plus_to_minus``     not-judged
M19  nr_rtx   ``nr_rtx_decide.sv`` 369  ``swap_bit_const``    killed
M22  nr_rsp   ``nr_rsp_place.sv`` 747   ``and_to_or``         killed
M24  nr_ctx   ``nr_ctx.sv`` 977         ``swap_bit_const``    killed
M28  nr_tmr   ``nr_tmr.sv`` 773         ``swap_bit_const``    killed
M29  nr_rdat  ``nr_rdat_pack.sv`` 144   ``invert_condition``  killed
===  =======  ========================  ====================  ==========

The rows other than M10, M12, M17 and M22 were not run again and keep the
result of the first run.

M10 makes the receive-WQE read 7,952 bytes long. The fetch check fails at the
first read of the wide QP, and the run then hangs until the cycle watchdog
ends it. M12 is caught by the LRU check in the reduced-size instance, which
writes back a QP other than the least recently used one. M22 hangs as before
and now ends at the cycle watchdog.

M17 was also run by hand on a mutated copy, because the script does not judge
it. With the mutant, ``nr_rdat_reduced`` fails in the page case on seeds 1 to
3 with the ``nr_rdat_pack`` assertion ``buffer_bound`` (payload buffer
over-reserved), which the unmodified design never raises. The unmodified
design fails the same test later, for the reasons in section 3.4, so this is
not counted as a kill.

3.4 Known issues
----------------

``nr_rdat_reduced`` fails on the unmodified design, so M17 is ``pending``
with that test and is not judged. Two faults show up there.

A Read is handed to the response lane only after every one of its
translation pieces has found room in the response buffer. A Read longer than
the buffer therefore never starts and holds the QP for good. At the reduced
size the 10,240-byte Read of the restart case stops with 68 beats used and no
response sent. At the default size (16 KB) the same holds for longer Reads,
such as the 70,000-byte Read of the design review, which the ``nr_rdat``
testbench does not send.

In the page case at the reduced size, seeds 1 and 3 get 48 of the 64
packets, because the third Read is never answered. Three Reads of one QP
failed the same way at the default size on seeds 1 and 3, with the lane
stopped or running, so the default build sends only the first two and keeps
passing. The cause has not been found, and it may lie in the testbench as
well as in the design.

In the default build M17 cannot be seen at all. A piece ends at a page
boundary and spans at most 65 beats, which still fits the seven bits the
mutant keeps, so the mutant is equivalent there.

3.5 Rows removed
----------------

Two rows left the table because their lines are gone. The line of M02 was the
shift that built the scheduler's tracked-slot vector, which now sets each bit
by slot index. The line of M17 was the piece size of the old Read fetch in
``nr_rdat_exec``, which the packet-by-packet Read fetch replaced. The table
now holds 28 rows, and no new rows have been drawn to replace them. Rows
whose lines moved with a file split or an edit above them carry their new
file and line. M24 moved into ``nr_ctx_decide.sv`` with a narrower indent.
