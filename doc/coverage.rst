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

The top-level runs are a subset of the suite, chosen to reach every unit in a
short run. The following tests are run.

==========================  ===================================================
Test                        Reason for its place in the list
==========================  ===================================================
``psn_wrap_mid_message``    PSN wrap inside a message in both directions
``loss_random`` seed 1      Every opcode under drops, duplicates, delays and
                            ICRC damage, with Reads and atomics
``atomics``                 Compare-and-swap and fetch-and-add
``read_nak_mid_response``   NAK inside a multi-packet read response
``retry_exhausted``         ACK timeout, go-back-N and retry exhaustion
``remote_access_error``     Remote access NAK, Error state and flushes
``cq_arm_msix``             CQ arming and MSI-X requests
==========================  ===================================================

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
list, or when a passing run leaves no coverage data. A known-issue failure is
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

``make coverage JOBS=2`` was started on this tree at low priority on the
shared build host, with ``NR_TEST_JOBS=3``. It built the eight unit
testbenches in about 30 minutes. The coverage build of the top-level
testbench had then compiled 39 of its 281 C++ files after another 30
minutes, so none of the top-level runs of section 1 has been made and no
cover point has been measured. The unit testbenches were run on seeds 1, 2
and 3 by the suite script from the target's builds (24 runs, all passing),
and their data was merged and reported by the last two steps of the
target's script.

The following table gives the figures of the 24 unit runs. A unit without
data has no unit testbench that reaches it.

==========  ===============  ===========  ===============  =============  ========
Unit        Line points hit  Line         Branch points    Branch         Excluded
                                          hit
==========  ===============  ===========  ===============  =============  ========
common      24 of 24         100.0%       46 of 46         100.0%         41
nr_ctx      202 of 212       95.3%        303 of 310       97.7%          2
nr_rdat     121 of 124       97.6%        340 of 344       98.8%          0
nr_rsp      159 of 162       98.1%        279 of 296       94.3%          0
nr_rtx      139 of 150       92.7%        301 of 338       89.1%          0
nr_tmr      59 of 59         100.0%       99 of 100        99.0%          12
nr_cmd      no data
nr_sched    no data
nr_req      no data
nr_mpt      no data
nr_dma      no data
nr_cq       no data
nr_pkt      no data
nr_top      no data
Measured    704 of 731       96.3%        1368 of 1434     95.4%          55
==========  ===============  ===========  ===============  =============  ========

The measured total leaves out the 58 design files that no unit testbench
reaches, so it is not the coverage of the RTL, and the script fails on them
and on the missing cover point data. ``nr_rtx_queues``, ``nr_rdat_read``
and the units without a testbench of their own are reached only by the
top-level runs.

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

None of these bins has been measured yet. The covergroups pass a Verilator
lint run together with the design and the rest of the testbench. The runs of
section 1 contain no CQ overrun, no SQ drain and no host memory error, so the
``cq_overrun``, ``sq_drained``, ``local_qp_operation`` and
``nak_remote_operational`` bins are expected to stay unhit with that list.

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
