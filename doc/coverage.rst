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

``make coverage JOBS=2`` was run with ``NR_TEST_JOBS=3`` at low priority on
the shared build host, on the RTL of this tree. It took 79 minutes: about 30
for the eight unit testbenches, about 40 for the coverage build of the
top-level testbench, and about 10 for the runs and the merge. All 31 runs
passed (the unit testbenches on seeds 1, 2 and 3, and the seven top-level
runs of section 1), and their data was merged. The target fails, on the line
figure, on two files without data and on 40 unhit cover bins.

The following table gives the figures printed by the target.

==========  ===============  ===========  ===============  =============  ========
Unit        Line points hit  Line         Branch points    Branch         Excluded
                                          hit
==========  ===============  ===========  ===============  =============  ========
common      24 of 24         100.0%       46 of 46         100.0%         41
nr_cmd      112 of 163       68.7%        151 of 198       76.3%          3
nr_cq       39 of 49         79.6%        55 of 68         80.9%          2
nr_ctx      203 of 212       95.8%        303 of 310       97.7%          2
nr_dma      91 of 135        67.4%        167 of 180       92.8%          0
nr_mpt      62 of 74         83.8%        108 of 118       91.5%          0
nr_pkt      166 of 193       86.0%        316 of 336       94.0%          6
nr_rdat     121 of 124       97.6%        343 of 344       99.7%          0
nr_req      144 of 158       91.1%        322 of 360       89.4%          4
nr_rsp      159 of 162       98.1%        287 of 296       97.0%          0
nr_rtx      139 of 150       92.7%        308 of 338       91.1%          0
nr_sched    75 of 101        74.3%        134 of 174       77.0%          0
nr_tmr      59 of 59         100.0%       100 of 100       100.0%         12
nr_top      1 of 1           100.0%       0 of 0           100.0%         0
Total       1395 of 1605     86.9%        2640 of 2868     92.1%          70
==========  ===============  ===========  ===============  =============  ========

The list of section 1 was extended from ``read_basic`` on after this run, to
reach the paths and bins named below. The extended list has not been run:
a run of ``make coverage JOBS=2`` on this tree was started beside seven
other builds (load average about 40 on eight cores) and was stopped during
the unit testbench builds, so the figures above are still those of the
seven tests.

The total leaves out ``nr_rtx_queues`` and ``nr_rdat_read``, which have no
data from any run, although both are instantiated in each engine of the
top-level testbench. Why Verilator records no points for them was not
looked into. The line
figure is under the target of 90%, and the branch figure meets it. The
lowest units are those that the short top-level list reaches only in their
common paths: ``nr_cmd`` (no QUERY_QP, DESTROY_QP, DESTROY_CQ or DEREG_MR and
no refused command), ``nr_sched`` (no pacing, SQD or second SL), ``nr_dma``
and ``nr_cq``. The tests that exercise those paths are now in the coverage
list, unmeasured.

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

The runs of section 2 hit 77 of the 117 bins. The following table gives the
bins per covergroup.

======================  ========  ===========================================
Covergroup              Bins hit  Bins not hit
======================  ========  ===========================================
``opcode_sent``         20 of 21  Read response middle
``opcode_received``     19 of 21  Send only, Write last
``path``                11 of 17  2048 with either IP version, 256 and 512
                                  with IPv6, 4096 with IPv4
``send_sge``            2 of 3    16 SGEs
``receive_sge``         1 of 3    2 to 15 and 16 SGEs
``aeth_sent``           2 of 6    RNR NAK, invalid request, remote access and
                                  remote operational NAKs
``aeth_received``       3 of 6    RNR NAK, invalid request and remote
                                  operational NAKs
``resend``              4 of 4
``restart_point``       1 of 2    Inside a message
``psn_wrap``            2 of 3    Read response
``unit_event``          3 of 5    SQ drained, CQ overrun
``completion``          4 of 10   Local length, local protection, local QP
                                  operation, remote invalid request, remote
                                  operation, RNR retry exceeded
``command``             5 of 16   NOP, QUERY_QP, DESTROY_QP, DESTROY_CQ,
                                  DEREG_MR, and the statuses bad opcode, bad
                                  parameter, bad mask, bad state, bad
                                  resource and busy
======================  ========  ===========================================

The runs of section 1 contain no CQ overrun, no SQ drain, no refused
command and no host memory error, so most of these bins cannot be hit with
that list.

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

The following exclusions are in force.

======================  =======================  =========================================
Files                   Lines                    Reason
======================  =======================  =========================================
``rtl/*``               Under ``ifndef           Assertion and checker code that is not
                        SYNTHESIS``              synthesized
``rtl/common/asap7/*``  All                      Behavioural models of the ASAP7 macros,
                                                 replaced by the macros in synthesis
======================  =======================  =========================================

No unreachable default or other line has been examined for exclusion yet.
