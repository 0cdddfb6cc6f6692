=====================
Nanning-RDMA Coverage
=====================

1 Measurement
=============

Coverage is measured by ``make coverage``, outside CI. It rebuilds every unit
testbench and the top-level testbench in ``build/cov`` with Verilator's line
coverage and user coverage (``--coverage-line --coverage-user``), with toggle
coverage off. The top-level build also contains the covergroups of
``nr_tb_cover.sv`` (section 3). The target then runs every unit testbench on
seeds 1, 2 and 3, and the top-level tests listed in
``dv/tests/cases/coverage.txt``, each with the seed and plusargs of its line
and followed by the packet check. Each run writes its own data file, and the
data of the passing runs is merged with ``verilator_coverage``. ``JOBS`` sets
the compile jobs of each build, and ``NR_TEST_JOBS`` the runs started at once.
A build is kept from the previous run while its command is the same and no
source under ``rtl/`` or its own testbench folders (``dv/unit`` for the unit
testbenches, ``dv/tb`` and ``dv/refmodel`` for the top) is newer than it.
``NR_COVERAGE_SUITE`` names another list of top-level runs.

The top-level runs are the lines of the suite that pass in a short run. The
following suite lines are left out.

==============================  ===================================================
Suite lines                     Reason
==============================  ===================================================
Known issues                    A failing run is not merged, so it would cost time
                                and add nothing
``perf_write_4k``,              Measuring runs of many QPs and long windows. The
``perf_small_writes``,          paths they take are reached by shorter tests
``perf_read_64k``,
``read_sweep``
``cache_churn``,                Load runs of thousands of QPs, each close to the
``xlat_thrash``                 CPU limit of a run in the coverage build
``rnr_record_starvation``       A run with a watchdog of 8,000,000 cycles, not
                                tried in the coverage build
Lines ending in ``@asap7``      The top level is built with the flop RAMs. The
                                macro wrappers are reached by the
                                ``nr_common_asap7`` unit testbench
==============================  ===================================================

A new suite line that passes is added to the coverage list unless one of
these rows applies to it.

Only sources under ``rtl/`` are counted. A point reached in any testbench
counts once for its source position, so a block that a unit testbench reaches
and the top level does not is still covered. Verilator 5.052 has no separate
branch option. Its line coverage records the following points.

=============  ==========================================================
Point type     What one point is
=============  ==========================================================
Line           One block of statements, including each arm of an
               ``if``/``else`` chain and each ``case`` item
Branch         One arm of an ``if`` without ``else``, or of a conditional
               operator
=============  ==========================================================

The target is 90% of the line points and 90% of the branch points of the
whole RTL after exclusions, and every bin of the cover points of section 3.
The script fails when either figure is under 90%, when a bin is unhit, when a
testbench does not build, when a run fails that is not on the known-issues
list, when a passing run leaves no coverage data, or when a module file of
the design has no point from any passing run. A module file that holds no
procedural block and no conditional operator (only instances and plain
assignments, as ``nr_rtx_queues`` and ``nr_rdat_read``) gives Verilator
nothing to count, so it is named in the report and not failed. A known-issue failure is
reported and its data is not merged. The figures are printed in every case.

The following outputs are placed in ``build/cov``.

==================  ======================================================
File                Contents
==================  ======================================================
``merged.dat``      Merged coverage data of the passing runs
``annotate/``       Annotated sources from ``verilator_coverage``
``uncovered.txt``   Every unhit RTL point that is not excluded
``suite.log``       Result line of every run
``logs/``           Log of every run
==================  ======================================================

2 Results
=========

``make coverage JOBS=3`` was run with ``NR_TEST_JOBS=3`` at ``nice -n 15``
on the shared build host, under a load average of 20 to 25, on the RTL and
tests of commit ``3f4e662``. The builds of every testbench took 42 minutes
(19 for the unit testbenches, 23 for the top level). With the builds kept,
the 168 runs (the unit testbenches on seeds 1, 2 and 3 and the 135 top-level
runs) and the merge took 23 minutes. Every run passed, so no data was left
out. The target reports a failure only for the 6 unhit cover bins.

The following table gives the figures printed by the target.

==========  ===============  =======  ===============  =======  ========
Unit        Line points hit  Line     Branch points    Branch   Excluded
                                      hit
==========  ===============  =======  ===============  =======  ========
common      31 of 31         100.0%   62 of 62         100.0%   41
nr_cmd      167 of 181       92.3%    218 of 236       92.4%    5
nr_cq       48 of 51         94.1%    74 of 76         97.4%    2
nr_ctx      192 of 196       98.0%    312 of 320       97.5%    5
nr_dma      110 of 110       100.0%   201 of 202       99.5%    56
nr_mpt      76 of 85         89.4%    130 of 130       100.0%   0
nr_pkt      176 of 178       98.9%    338 of 340       99.4%    34
nr_rdat     145 of 146       99.3%    404 of 408       99.0%    7
nr_req      170 of 172       98.8%    444 of 458       96.9%    6
nr_rsp      161 of 162       99.4%    293 of 298       98.3%    3
nr_rtx      180 of 186       96.8%    389 of 412       94.4%    4
nr_sched    104 of 116       89.7%    223 of 236       94.5%    0
nr_tmr      76 of 76         100.0%   144 of 144       100.0%   3
nr_top      1 of 1           100.0%   0 of 0           100.0%   0
Total       1637 of 1691     96.8%    3232 of 3322     97.3%    166
==========  ===============  =======  ===============  =======  ========

Both totals meet the target of 90%. Of the 166 excluded points, 72 lie in
checker code and in the ASAP7 macro models, and the other 94 are the
unreachable points of section 4. With only the first 72 left out, the same
data gives 92.7% of the line points (1,637 of 1,765) and 96.7% of the
branch points (3,232 of 3,342), with ``nr_dma`` at 70.5% of its lines,
because 46 of its line points lie in functions that only size its queues
while the design is elaborated. ``nr_rtx_queues`` and ``nr_rdat_read`` hold
only instances and plain assignments and have no points.

``nr_sched`` and ``nr_mpt`` are the lowest units in lines. ``nr_mpt`` misses
the 2 MB and 1 GB arms of its page mask and page index functions, although
``key_checks`` translates through 2 MB and 1 GB pages and passes, and why
was not looked into. The unhit points of every unit are listed in
``build/cov/uncovered.txt`` (144 points).

The runs hit 111 of the 117 cover bins. The following bins were not hit.

======================  ===========================================================
Covergroup              Bins not hit
======================  ===========================================================
``aeth_sent``           Invalid request, remote access and remote operational
                        NAKs
``completion``          Local length
``psn_wrap``            Read response
``receive_sge``         16 SGEs
======================  ===========================================================

Every bin of ``aeth_received`` was hit, so the engines did send those NAKs,
and ``recv_too_small`` and ``recv_sges`` pass with the CQEs the model
predicts. The covergroups that sample the NAKs sent, the local length
completion and the 16-SGE receive WQE do not see those events, and why was
not looked into. No test sends a Read whose response PSNs wrap, so the
``psn_wrap`` bin of Read responses is a hole of the tests.

3 Cover points
==============

The cover points are covergroups in the top-level testbench file
``nr_tb_cover.sv``, bound into ``nr_top`` and ``nr_rsp_xlat``, so that the
design and the other testbench files are left unchanged. They are built into
the coverage build of the top-level testbench only. Verilator does not apply
``binsof``, and ``get_coverage()`` returns 0, so the bins are read from the
coverage data. Every bin must be hit at least once, summed over both engines.

The following table lists the covergroups and their bins.

======================  ==========================================================
Covergroup              Bins
======================  ==========================================================
``opcode_sent``         Every RC opcode, on any transmit lane
``opcode_received``     Every RC opcode, at the receive parser
``path``                Payload of first and middle packets at 256, 512, 1024,
                        2048 and 4096 bytes, crossed with IPv4 and IPv6
``send_sge``            Send WQE with 1, 2 to 15 and 16 SGEs
``receive_sge``         Receive WQE with 1, 2 to 15 and 16 SGEs
``aeth_sent``           ACK, RNR NAK, and the PSN sequence error, invalid
                        request, remote access and remote operational NAKs
``aeth_received``       The same syndromes, received
``resend``              Retransmitted Send, Write, Read request and atomic
``restart_point``       First packet after a restart at the start of a message
                        or inside one
``psn_wrap``            PSN 0 on a middle or last packet of a Send, Write or Read
                        response
``unit_event``          QP error, retry exceeded, SQ drained, CQ overrun and
                        flush done
``completion``          Success and each error status of the interface
                        specification
``command``             Every command opcode, and every command status
======================  ==========================================================

Send with Invalidate has no bins because no send WQE opcode produces it. The
invalid RD request NAK has no bin because it belongs to the RD transport.
Completion statuses outside the error table of the interface specification
have no bins.

4 Exclusions
============

Exclusions are listed in ``coverage_waivers.txt`` among the test cases, one a
line, with a file pattern, a line range or a regular expression on the source
line, and a reason. The script refuses an entry without a reason and notes
an entry that matches no point.

The following exclusions are in force. The checker code and the macro
models of the first two rows run in simulation, so their points are hit.
None of the points removed by the other rows was hit in the run of section
2.

======================================  ===================  ==================================================
Files                                   Lines                Reason
======================================  ===================  ==================================================
``rtl/*``                               Under ``ifndef       Assertion and checker code that is not
                                        SYNTHESIS``          synthesized
``rtl/common/asap7/*``                  All                  Behavioural models of the ASAP7 macros,
                                                             replaced by the macros in synthesis
``rtl/*``                               ``default:`` arms    The case lists every state of its enum, and the
                                        that load an idle    state register is reset and only loaded with
                                        state                named states (ten state machines in
                                                             ``nr_cmd``, ``nr_ctx``, ``nr_rdat``, ``nr_rsp``
                                                             and ``nr_rtx``)
``nr_dma_rob_space``, ``nr_dma_rob``,   Bodies of sizing     Evaluated only while the design is elaborated,
``nr_pkt_crc``, ``nr_pkt_icrc_view``    and table functions  to size queues and build the CRC matrices and
                                                             ICRC masks
``nr_dma_rob_space``, ``nr_dma_rob``,   Case arms of         Called only with a constant client number, so
``nr_dma_rd``                           ``max_beats``,       the simulator resolves the case when the model
                                        ``out_depth``,       is built. The entry point of each is hit on
                                        ``id_weight``        every call
======================================  ===================  ==================================================

The line ranges are given by number in the waiver file, so an edit above
them moves them. The script notes a waiver that matches no point.
