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

The figures of the last run, the tree and the list they were measured on,
are given in the Nanning-RDMA Top-Level Verification datasheet, section 6.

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

The following exclusions are in force. None of the points they remove was
hit in the run given in the Nanning-RDMA Top-Level Verification datasheet,
section 6.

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
