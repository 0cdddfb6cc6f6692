# Nanning-RDMA

Nanning-RDMA is a RoCE v2 reliable-connection transport engine for a 200 Gb/s
RDMA NIC, written in SystemVerilog. It serves 65,536 queue pairs with 2,048
contexts cached on chip, moves 512 bits a cycle each way at 400 MHz between an
Ethernet MAC and the PCIe host fabric, and recovers from loss with go-back-N
retransmission on hardware timers.

## Block diagram

```
                 s_axil (registers, mailbox, doorbells)          msix
                        |                                          ^
                 +------v------+        +--------+                 |
                 |   nr_cmd    |------->| nr_cq  |-----------------+
                 +--+---+---+--+        +---^----+
          commands  |   |   | SQ doorbells  | completions
                 +--v---+-+ |  +----------+ |
                 | nr_ctx |<+->| nr_sched | |
                 +--+--+--+    +----+-----+ |
       slices, pins |  | RX         | grants|
     +--------------+  |       +----v-----+ |      +--------+
     |                 |       |  nr_req  |<+----->| nr_rtx |<--> nr_tmr
     |                 |       +----+-----+ |      +---^----+
     |   +--------+    |  requests  |       |          | ACK, NAK,
     |   | nr_rsp |<---+------------+-------+----------+ read responses
     |   +---+----+    |            |       |
     |       | ops     |            |       |
     |   +---v----+    |            |       |
     |   | nr_rdat|    |            |       |
     |   +---+----+    |            |       |
     |       | responses, ACKs      |       |
     |   +---v----------v-----------v--+    |     +--------+     +--------+
     +-->|           nr_pkt            |    +---->| nr_mpt |---->| nr_dma |--> m_axi
         +--+-----------------------^--+          +--------+     +--------+
            | m_axis_tx             | s_axis_rx
            v                       |
                     200G Ethernet MAC
```

## Features

- RC transport over RoCE v2 (IPv4 and IPv6, optional VLAN tag), with the
  header layouts and opcodes that Wireshark's InfiniBand dissector and
  scapy's RoCE layer decode, and the ICRC generated and checked at 64 bytes a
  cycle.
- Send, Send with Immediate, RDMA Write, RDMA Write with Immediate, RDMA Read,
  Compare and Swap and Fetch and Add.
- 2,048-slot, 8-way context cache backed by host memory, with pinning, an RX
  park queue and deferred doorbells for fully pinned sets.
- SL-weighted deficit round robin charged by the bytes each grant used, with
  QPs that have a restart pending, and QPs in SQ Error or Error for their
  flush, granted ahead of the SL lists, static-rate
  pacing per packet (a paced grant sends one packet of a message and the QP
  waits on the pacing calendar for that packet's time), and up to 16 Read and
  Atomic requests outstanding per QP each way.
- WQE fence: a fenced WR starts only once every earlier Read and Atomic of its
  QP has retired.
- Automatic path migration on retry exhaustion and on a peer's migration
  request.
- Go-back-N retransmission from any PSN inside a message, with ACK timeout and
  RNR backoff timer wheels for every QP. The ACK timer runs only while a sent
  PSN is unacknowledged and is re-armed by every ACK or read response that
  makes progress, so a long Read is not restarted while its responses arrive.
  An RNR NAK releases the QP's tracker records, parks the QP in the scheduler
  until the RNR timer expires, and the WQEs are fetched again after the
  backoff.
- WQE batch reads kept in flight in chains per grant, and restart walks of
  different QPs served side by side.
- The flush done event follows the write response, or the drop, of every
  send completion of the QP up to the last WR below the producer index seen
  by the move to SQ Error or Error.
- Read responses streamed packet by packet through a 40 KB response buffer,
  for Reads of any length up to 2^31 bytes.
- 4,096-entry memory key table and a 1,024-entry non-blocking translation cache
  for 4 KB, 2 MB and 1 GB pages, with page walks of several requests in
  flight. `DEREG_MR` completes only after every host
  access translated under the key has completed, counted per translation
  epoch from the answer on.
- AXI4 512-bit host master with 64 IDs, 48 KB of reads in flight and a reorder
  buffer whose room is taken per admitted read, with a reserve for each
  client.

The register map, host memory formats and every error outcome are specified
in `doc/interface.rst`. The register header is `sw/nr_regs.h`.

## Repository

| Path | Contents |
|---|---|
| `rtl/` | Package, common blocks, the twelve units and `nr_top`, file list `rtl/nr_top.f` |
| `dv/tb/` | Top-level testbench: two engines, link, host memory, MAC, MSI-X and driver models |
| `dv/refmodel/` | C reference model called over DPI |
| `dv/unit/` | Unit testbenches (`nr_ctx`, `nr_rtx`, `nr_tmr`, `nr_rsp`, `nr_rdat`, `nr_dma`, `nr_mpt`, common blocks) |
| `dv/murphi/` | rumur models of the retry protocol and the responder pipeline |
| `dv/formal/` | SymbiYosys property harnesses |
| `dv/mutants/` | Mutant table (deliberate test bugs), its draw script and its runner |
| `dv/tests/cases/` | Test list and known-issue list |
| `doc/` | Interface specification, unit documents, review findings, verification |
| `syn/` | Elaboration, synthesis and layout scripts |
| `sw/` | Register header |

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with
bitwuzla and ABC, tshark, ccache and Python with scapy. `.ci/run` installs
tshark, ccache and scapy when they are missing, runs the test command, the
proofs and then every row of the mutant table:

```
make lint elab test
make formal
make mutants
```

`make mutants` applies each row of `dv/mutants/mutants.tsv` to a copy of the
repository, builds it, runs the row's test and prints the count of each
result (`doc/mutants.rst`). It fails if a row in CI is not killed. Its builds
go through ccache, so a mutant build recompiles only the objects of its unit,
except a mutant that changes the header of the inlined engine class (M18,
M23), which recompiles the whole top-level testbench. The rows of top-level
tests start first, each build gets a share of the cores left free by the
running rows, and the unmodified baseline runs on the main build's
testbenches when make finds them up to date. `.ci/run` also gives it the
suite's log folder (`MUTANT_LOGS=build/logs`), so a named test that passed on
its one suite line is not run again.

`make test TEST=name SEED=n` runs one test. `make formal` runs the proofs.
`.ci/run` runs them after the suite, beside `make mutants`, because the
proofs run one at a time. `make model` runs the rumur models, `make soak` a long
run of 50,000 messages under link faults, and `make synth` and `make pnr` the
physical flow. These last four run outside CI. `make soak` also runs the full forms of the two
suite tests that CI runs shortened: `xlat_thrash` (1,024 pairs and both
rounds, CI runs 512 pairs and the first round) and `cache_churn` (4,096 pairs
in 256 sets, CI runs 2,176 pairs in 256 sets with one message each way). The
test sequences of the top-level testbench and the longest unit testbench
sequence are compiled without optimization (`dv/tb/nr_tb_build.mk`,
`dv/unit/nr_unit_build.mk`). Each top-level test runs in a fork of its own,
so Verilator makes it a function of its own and the sequences spread over
many small files, where one function of every test took GCC over half an
hour. The top rule passes `--output-groups 0` so that the sequences never
share a file with design code, and compiles the design code at -O1 and the
unoptimized objects without exception handling. The unit testbenches compile
their design code at -O1 too. `make top_asap7`
builds the same testbench on the ASAP7 macro build (`NR_ASAP7` with the macro
models), and a suite line whose name ends in `@asap7` runs its test there.
`make top_reduced` and `make top_reduced_asap7` build it with both engines at
the reduced configuration (`NR_CFG_REDUCED`, the layout configuration), a
name ending in `@reduced` or `@reduced_asap7` runs there, and `make reduced`
runs the lines of `dv/tests/cases/reduced.txt` on them. These two builds are
outside CI.
`.ci/run` builds the top, the macro top, the unit testbenches, lint and elab
in one `make` call. Every test runs under a 600-second CPU limit and a
900-second wall-clock limit, and its result line gives both times. A line of
`dv/tests/cases/suite.txt` may carry `limit=seconds` to raise the
wall-clock limit of one test. `.ci/run` sizes its jobs from `nproc`.

## Measured results

The figures below were measured by the make target named in each row. A
target of the requirements that has not been met or measured is listed under
Known issues, never here.

| Figure | Result | Make target |
|---|---|---|
| Verilator `-Wall` and slang, shipped build and ASAP7 macro build | No warning | `make lint` |
| Yosys structural check of every module (reduced configuration) | No latch, loop, undriven or multiply driven net | `make elab` |
| Unit testbenches `nr_ctx`, `nr_rtx`, `nr_tmr`, `nr_rsp`, `nr_rdat`, `nr_rdat_reduced`, `nr_rdat_order`, `nr_dma`, `nr_mpt`, `nr_common`, `nr_common_asap7`, seeds 1 to 3 | Pass | `make test` |
| Top-level tests with random initial state, the running invariant checks and the packet check: `ack_behind_read_place`, `ack_past_dropped_read`, `ack_past_room_drop`, `ack_timer_long_read`, `ack_timer_read_cut`, `atomic_ack_lost_nak` (seeds 1 and 2), `atomic_answer_always_lost` (seeds 1, 2, 3 and 5), `atomic_answer_lost` (seeds 1 and 2), `atomic_dup_after_later`, `atomic_host_error`, `atomic_replay_room_drop`, `atomics`, `backpressure` (seeds 1 and 2), `cache_churn`, `command_limits`, `cq_arm_msix`, `cq_overrun`, `cqe_write_error`, `credit_wait_flush` (seeds 1 and 6), `ctx_fetch_error`, `ctx_writeback_error`, `dereg_during_read_place` (seeds 1 and 2), `dereg_during_walk`, `dereg_in_flight`, `dereg_queued_writes`, `dereg_reuse_va`, `destroy_reuse`, `dr01_doorbell_during_grant`, `dr02_credit_wake_race`, `dr18_pinned_set`, `dr23_rnr_duplicate_nak`, `dr23_rnr_sequence_nak`, `dr24_read_posted`, `dr24_read_reservation`, `dr25_write_error_after_ack`, `dr27_paced_message`, `dr28_rnr_park`, `drr_sl_shares`, `dup_read_patch_atomic` (seeds 1, 2, 10 and 14), `error_after_refused_record` (seeds 1 and 2), `evict_timer_read`, `fatal_nak_order`, `fence_after_atomics` (seed 2), `fence_after_read`, `fence_flush_error`, `fence_read_restart` (seeds 1 and 2), `fence_rnr_rewind` (seeds 1 and 2), `flush_done_fetched`, `flush_done_order`, `gather_read_error`, `held_flush_debt`, `held_flush_fence`, `held_flush_paced`, `held_flush_read_limit`, `held_flush_records`, `held_flush_rnr`, `held_flush_sqd`, `held_flush_window`, `imm_wire_order`, `key_checks`, `lkey_error`, `loss_random` (seeds 1 to 8), `mig_request` (seeds 1 and 2), `modify_checks`, `modify_near_internal_error`, `paced_sl_mix`, `packet_filters` (seeds 1 and 2), `page_table_error`, `path_migration`, `perf_nak_restart`, `perf_nak_window` (seeds 7, 9, 13, 14 and 16, and the eight-read case on seeds 1 to 5), `perf_read_64k`, `perf_resend_burst`, `place_write_error`, `post_after_reset`, `psn_wrap_mid_message`, `qp_transitions`, `read_basic`, `read_cut_by_error`, `read_cut_by_reset`, `read_cut_timeout` (seeds 1 and 2), `read_depths`, `read_dup_order`, `read_duplicates`, `read_nak_mid_response`, `read_replay_room_drop`, `read_response_error`, `read_rsp_lost_nak` (seeds 1 and 2), `read_sweep`, `recv_flush_cut_send`, `recv_sges`, `recv_too_small`, `remote_access_error`, `request_loss_replay` (seeds 1, 3 and 4), `resend_gather_error`, `reset_first_cycle`, `reset_idle`, `reset_mid_traffic`, `reset_reuse_qp`, `retry_exhausted`, `rnr_exhausted_in_flight`, `rnr_flush_in_flight`, `rnr_infinite_modify_error`, `rnr_psn_wrap`, `rnr_record_starvation` (seeds 1 and 2), `rnr_retry`, `rsp_write_error`, `rx_room_host_timing` (seeds 1, 2 and 5), `rx_room_lost_answers` (seeds 1, 2, 5, 7, 8, 10, 11, 12, 13, 14, 16, 20, 22, 26 and 30), `send_basic`, `send_imm`, `send_write_sweep` (seeds 1 and 2), `signaling_mixed`, `sqd_drain`, `static_rate_pacing`, `tx_gapless_lanes`, `unkind_host_timing`, `window_hold_flush`, `window_wait_flush`, `wqe_read_error`, `write_basic`, `write_imm`, `write_unaligned_pages`, `xlat_thrash`, and on the ASAP7 macro build (`top_asap7`) `send_basic@asap7`, `backpressure@asap7`, `tx_gapless_lanes@asap7` and `perf_nak_window@asap7` (seeds 7 and 9, the eight-read case on seed 1), all seed 1 unless named | Pass | `make test` |
| Sequence-error NAK to first retransmitted packet, PMTU 4096, one-packet 4 KB Writes with 16 records acknowledged by the NAK and no gather read in flight at the NAK, from the NAK's last beat on `s_axis_rx` to the first beat on `m_axis_tx` (target 200 cycles plus one 480-cycle host read) | 633 cycles, seeds 1 to 4 | `make test TEST=perf_nak_restart` |
| The same NAK figure on the ASAP7 macro build | 633 cycles, seeds 1 to 4 | `make test TEST=perf_nak_restart@asap7` |
| The same NAK figure with gather reads of the same message in flight: one 160 KB Write at PMTU 4096, one packet lost, the NAK held 0 to 63 cycles by the seed (target as above) | 617 to 650 cycles over seeds 1 to 16; 617 for seeds 7 and 9 on the ASAP7 macro build | `make test TEST=perf_nak_window SEED=n` |
| The same with the NAK held on the link until the request lane has issued eight 4 KB gather reads of later packets within the last 480 cycles | 630 cycles, 17th packet lost, seeds 1 to 16 and seed 1 on the ASAP7 macro build | `make test TEST=perf_nak_window SEED=n` with `+window_lost_packet=17 +window_nak_after_reads=8` in `NR_SIM_ARGS` |
| Resend of 32 one-packet Writes of 256 bytes after a sequence-error NAK, from the NAK to the first beat of the first and of the 32nd resent packet (the test's bounds are the NAK target, and for the 32nd that target plus the wire time of 31 packets, 866 cycles) | 562 and 750 cycles, met | `make test TEST=perf_resend_burst` |
| Six pairs both ways with unkind host timing and host write responses after 1,500 cycles (`unkind_host_timing` seed 3 with `+recovery_messages=24 +mem_write_latency=1500`, not a suite line) | Every WR completes | `make test TEST=unkind_host_timing SEED=3` with those plusargs |
| Soak of 1,024 messages from A over 64 QPs with random link faults (`soak` seed 1, the first round of `make soak`) | Every message completes at cycle 394,497, with 309 CQEs at engine a and 440 at engine b checked against the reference model and 263 restarts, no retry limit reached. The link dropped 77 of 12,594 frames, duplicated 61, delayed 78 and damaged the ICRC of 19, and the packet check passes (74 s of CPU) | `make soak TEST=soak SOAK_MESSAGES=1024` |
| Egress payload of 64 KB Reads answered for 16 QPs (no target of its own) | 93.86 % of bus capacity over a window of 59,325 cycles | `make test TEST=perf_read_64k` |
| Read-response placement of `nr_rtx`, one 64-packet Read at PMTU 256 answered back to back, 16 placement jobs with the write outcome of each (no target of its own) | The Read reaches its CQE in 391 cycles with 1 SGE and 404 with 16 SGEs | `make test TEST=nr_rtx` (placement rate case) |
| Proofs of FIFO, skid buffer, arbiter (unbounded), `nr_cq` (13 cycles), `nr_tmr` (28 cycles), `nr_mpt` (14 cycles, with `dereg_after_drain` and `no_translation_after_dereg`), cover traces of each, and the Verilator runs of the harnesses | Every task passes (27 of 27), exit status 0, 281 s on a host with a load average of 17 to 25 | `make formal` |
| rumur retry-protocol and responder-pipeline models, each variant with its planted rule change | No error and every cover hit: `nr_retry` 6,433,410 states in 37 s, `nr_rsp_pipe` 3,007,728 states in 80 s, `retry_fatal` 394,515 states. Each of the ten rule variants fails with its expected error. 2 min 48 s in all, with two checker threads on a host with a load average of 17 to 25 | `make model` |
| Line and branch coverage of the unit testbenches (seeds 1 to 3) and 135 top-level runs of `dv/tests/cases/coverage.txt`, RTL and tests of commit 3f4e662, with the exclusions of `dv/tests/cases/coverage_waivers.txt` (each with its reason) | 96.8 % of line points (1,637 of 1,691) and 97.3 % of branch points (3,232 of 3,322); 92.7 % and 96.7 % with only the checker code and the ASAP7 models left out; 111 of 117 cover bins; every run passed | `make coverage` |
| Every row of the mutant table (30 live rows, one build per row), in the CI run below | 28 rows killed (12 by a design assertion, 3 by a testbench cycle watchdog and 13 by the tests' own checks), M26 survives (listed as known) and M27 survives (waived), no CI row left alive | `make mutants` (run by `.ci/run`) |
| Two-engine simulation speed, `write_basic` (47,200 cycles to the end of the run), design code at -O1, in the suite of the CI run below with eight tests at once | About 6,300 cycles a CPU second (7.5 s of CPU time) | `make test TEST=write_basic` |
| Suite of this tree, eight tests at once, in the CI run below | 217 passed, 0 failed, 9 known failures (`perf_write_4k`, `perf_small_writes`, `fence_after_atomics` seed 1, `rx_room_read_resend` seeds 1, 2, 3 and 5, `read_dup_held` seeds 1 and 4) | `make test` |
| Whole CI run (`lint`, `elab`, both top builds and the unit builds, every test, then `formal` beside every mutant row) on a clean clone of the code of this tree (before its last text edits) with an empty HOME, on eight cores with nothing else running | Passed in 32.9 minutes, with 193.4 minutes of user and 16.1 of system CPU time; mutant rows 28 of 30 killed, M26 (known) and M27 (waived) survive | `.ci/run` |
| Whole CI run on two cores (`taskset -c 0,1 .ci/run`) | Not measured. Estimated at about 106 minutes, over the 60 allowed, from parts measured on this host that add up to about 12,700 CPU seconds: a `top` build from an empty cache about 930, `top_asap7` about 930, the unit builds 791, lint and elab 114, the top-level suite runs about 4,080 (from the eight-core run), the unit runs about 168, the packet checks about 420, formal 604 and the mutant rows 4,812 (top-level verification document, section 4.4) | `.ci/run` |

Synthesis at the shipped configuration (ASAP7 slow corner, 2,500 ps clock,
before placement, RAMs mapped to the kit's macros) is run unit by unit with
`make synth` and `NR_SYNTH_TOPS` set to the unit. Area includes the macros.
Each row gives the commit whose tree was synthesized, taken as the parent of
the commit that recorded the figure where the run itself named none, so most
rows are of RTL older than this tree. The `nr_cq` row was taken with the port
drive, load, clock latency and timed reset of `syn/constraint.sdc`. At that
run hold is -7.9 ps at 14 endpoints (macro read addresses fed straight from
inputs), recovery +2,173.1 ps, and removal -35.4 ps at the 5,484 pins of the
reset net, which is not buffered before placement. The other rows were taken
with no clock latency, port drive or load, a minimum output delay of -25 ps,
and setup timed alone. The physical design document describes the
`nr_tmr` run.

| Unit | Commit | Cells | Area (um2) | Macros | Worst setup slack (ps) | Failing endpoints |
|---|---|---|---|---|---|---|
| `nr_pkt` | 1f385f7 | 211,597 | 83,337.5 | 8 fakeram7_256x256, 9 fakeram7_2048x39 | +884.3 | 0 |
| `nr_cq` | 56c6430 | 60,730 | 14,432.2 | 16 fakeram7_128x64, 2 fakeregfile_128x64 | +650.2 | 0 |
| `nr_cmd` | ca60399 | 73,763 | 30,585.6 | 3 fakeram7_2048x39, 32 fakeregfile_128x64, 18 fakeregfile_32x46 | +175.0 | 0 |
| `nr_mpt` | 1f385f7 | 138,922 | 67,031.2 | 16 fakeram7_256x256, 16 fakeregfile_128x64, 5 fakeregfile_32x46 | +526.6 | 0 |
| `nr_rsp` | 1f385f7 | 176,150 | 69,665.2 | 16 fakeram7_256x256, 5 fakeregfile_64x64 | +597.6 | 0 |
| `nr_ctx` | ca60399 | 144,528 | 25,363.5 | 1 fakeram7_256x256, 4 fakeregfile_128x64, 10 fakeregfile_64x64 | +661.0 | 0 |
| `nr_rtx` | ca60399 | 149,760 | 124,484.8 | 384 fakeregfile_128x64 | -5,150.3 | 7,371 |
| `nr_sched` | 04e9f8d | 104,860 | 44,536.0 | 112 fakeregfile_128x64 | -1,091.3 | 3,832 |
| `nr_tmr` | e528c3b | 68,241 | 45,557 | 132 fakeregfile_128x64 | +491.5 | 0 |
| `nr_dma` | 04e9f8d | ABC did not finish in 99 minutes on a host with a load average of 24 to 35 (241,046 gates handed to it) | | | | |
| `nr_req` | 31420fe | ABC did not finish in 60 minutes (427,574 cells handed to it) | | | | |
| `nr_rdat` | 31420fe | ABC did not finish in 48 minutes (201,131 cells handed to it) | | | | |
| `nr_top` | | not run | | | | |

## Known issues

Each line names an issue and its reason. The tests listed in
`dv/tests/cases/known_issues.txt` still run in `make test` and are reported as
known failures. That file gives the outcome seen in each and what is known of
its cause.

Hangs, lost requests and wrong outcomes, with what is known of each cause:

- Answers to the engine's own requests that `nr_pkt` drops for RX buffer room (COUNTERS[14]) or descriptor room (COUNTERS[15]) are recovered only by retransmission, and each such restart takes a retry. Answers have an 8 KB answer area of the RX buffer and a descriptor queue of their own, which the peer's requests never take, and reach `nr_ctx` on a port of their own (`nr_pkt` datasheet, section 8). An answer is still dropped when the engine's own answers waiting for placement fill the area and the shared rows have no room at their head, or, without payload, when the answer share of its queue is full. Nothing keeps room for the copy of a dropped answer, so under slow placement the same answer can be dropped on several resends: in `rx_room_read_resend` (twelve pairs, host writes of engine a after 8,000 cycles) seed 5 engine a dropped one Read response of QP 0x000201 four times at one PSN, and with the peer's Sends unpaced (seed 2) a QP of engine a still ends in RETRY_EXC_ERR with its answers dropped on pass after pass (known failures below). At the reduced configuration the room case (`rx_room_read_resend@reduced`, seeds 1 to 24 of the peer's-Sends form and 1 to 12 and 24 of the mixed form on the generic build, seeds 1 to 9 of the peer's-Sends form on the macro build, run before the duplicate Read change of `nr_rdat` and the ACK timeout hold of `nr_rtx`, and not since) dropped no answer of engine a more than three times at one PSN and ended no QP of engine a, and its failures are requests of the peer (next item). The shared rows are taken in order from a head pointer, so a row held by a slow consumer stops the shared head while other rows are free: in `rx_room_host_timing` engine b dropped 305 frames for space with at most 315 of 512 shared rows in use.
- A request of the peer that `nr_pkt` drops for space can be dropped again on every resend, and the peer's QP then ends in RETRY_EXC_ERR on a link that lost nothing. In the room case of `make reduced` (reduced configuration) with the peer's Sends only, seeds 1, 7, 11, 15, 16 and 17 of 1 to 24 end a QP of engine b this way on the generic build, and seeds 1 and 7 of 1 to 9 on the macro build, with the same drops at the same cycles where both were run: engine a drops one Send of B for space on the first pass and on all seven resends (`make reduced`, lines of seeds 17 and 1 listed as known). The same ends a QP of engine b in `rx_room_read_resend` seeds 1, 3 and 5 at the shipped configuration (known failures below), where engine a's host writes answer after 8,000 cycles and its shared rows stay full of Send payload waiting for placement. Nothing gives a request of the peer room in the shared rows within its retry count, and why the shared rows have no room for that one frame on every pass was not analysed.
- Resends of PSNs already acknowledged. A go-back restart can wait in the owed-restart table, in the restart queue or behind an earlier walk while acknowledges retire the records it names. The walk of `nr_req` skips a record that retired after the restart was decided (`nr_rtx` keeps a retired flag per record until the record is taken again), and the retransmission lane drops every resend packet whose PSN lies before its slot's oldest unacknowledged PSN, which `nr_rtx` reports to a table in `nr_req` on every slice write (interface specification, section 9.4). The testbench fails a request at a PSN of a WR whose CQE was written more than 1,024 cycles before, and none is seen in the suite. A Read request already in the retransmission lane is sent whole when responses of that Read are taken while it waits there, because the oldest unacknowledged PSN stays at a Read's first PSN until the Read retires. Responses taken between a restart's decision and its walk reading the Read's record would have the same effect (not seen in a run). Moving a reissued Read request to its slot's read progress as it leaves the lane would mend both, and is not built. The responder answers every such request as a duplicate, so no data is lost or written twice. The interface specification (section 9.4) lets a Read whose answers were taken but not yet written be sent, and the testbench's restart check accepts a restart that waited from its cause's PSN, so no test fails on this fault: the pcap of `rx_room_lost_answers` seed 13 shows its 20-response Read at PSN 0x8dfe99 sent twice whole.
- A hang has been reported after an ACK covered a Read whose responses the engine had dropped for receive buffer room while a restart of that Read was pending. It has not been reproduced. In `nr_rtx` the oldest unacknowledged PSN cannot pass a Read or Atomic still owed responses, the ACK timer stays armed while a sent PSN is unacknowledged (both asserted), and an ACK at or past the recovery PSN restarts the Read at once. The `nr_rtx` unit cases of the reported sequence pass, and so do `ack_past_room_drop`, `atomic_replay_room_drop` and `read_replay_room_drop`, in which the engine drops a Read's responses for room while ACKs cover that Read.
- A QP of `request_loss_replay` seeds 4, 8, 10 and 12 ended in RETRY_EXC_ERR after its peer had acknowledged every PSN, on a tree older than this one. The QP sent nothing for 50,000 cycles while its oldest unacknowledged PSN stayed put, and the ACKs did not retire its records. The cause was not analysed. Seed 4 runs in the suite and passes on this tree, and seeds 8, 10 and 12 are not in the suite.

Known failing tests, by name and seed:

- `perf_write_4k` seed 1 and `perf_small_writes` seed 1 complete with every CQE correct and fail only their figures (targets missed, below). The pages of `perf_write_4k` are compared as well.
- `fence_after_atomics` seed 1 fails only its fence wake bound, after every CQE and the wire order of every fenced WR have been checked. The final memory compare does not run after the failure. Under link loss, a fenced Read with five SGEs leaves 2,209 cycles after the last response of the fenced Read ahead of it, against a bound of 2,004 cycles (one WQE read and one read of its further SGEs, interface specification, section 5.1). The 205 cycles over the bound come from a second read of the fenced WQE in `nr_req`. A read of a later multi-SGE WQE, left in flight by the grant that the fence refused, holds the SGE park when the woken grant's WQE arrives, so that grant ends with its whole quantum and the WQE is read again under a new grant. Seed 2 passes.
- `rx_room_read_resend` seeds 1, 3 and 5 end a QP of engine b, the peer, in RETRY_EXC_ERR on a link that lost nothing, because engine a drops that QP's Sends for space on every resend (the item on the peer's requests above). No QP of engine a ends in these seeds, because an ACK timeout waits for the answers stored before it. Seed 2 with the peer's Sends unpaced (plusargs in the suite) still ends a QP of engine a: its answers are dropped for space on pass after pass, and in an earlier trace of this line engine b answered copies of a Read late, because a copy of a Read already sent runs behind every entry of b's response pool, which drains at the rate of a host read channel busy in 97 % of the cycles.
- `read_dup_held` seeds 1 and 4 (engine b's host reads after 1,500 to 2,500 cycles, copies of Read requests made by the link and by engine a's timeouts) complete every WR with SUCCESS and fail the Read copy check: engine b sends some Read responses twice although every copy of that Read reached it before any response at or after the copy's PSN (seed 1: QP 0x001201, Read at PSN 0x938612, copies at cycles 27,427 to 31,652, the whole Read sent again from 35,892). A probe of the execution stage shows each such copy running in a pool entry of its own because its Read lost its restart index word (next list): the index folds slot bit j onto end PSN bit j into 256 words, so live Reads of different QPs share a word (the testbench's slots are multiples of 8), every copy of either misses and files the word again, and both entries send. A two-way index would mend it (not built).

Targets missed, with the best figure:

- RDMA Write at PMTU 4096 over 64 QPs: 71.60 % of bus capacity against 92 % (`make test TEST=perf_write_4k`). Every CQE and page is correct. The flow probe of engine a shows the host read channel busy in 71.7 % of the cycles and gather reads held at the `nr_dma` port in 46.4 % of them while they wait for their place on R, with 18.4 beats on average in the reorder buffer and 54.1 in the TX payload buffer of `nr_req`. R is idle in 28 % of the cycles, so `nr_req` presents its gather reads in bursts with gaps between them. Which stage of `nr_req` makes the gaps (its read cutter waits for room in the 48 KB TX payload buffer or its read-info queue) was not analysed.
- 64-byte Writes spread over 1,024 QPs: 7.10 cycles per packet against 3, with each Write rung by a doorbell of its own, round after round over the QPs, and every eighth Write signaled (`make test TEST=perf_small_writes` with `+perf_spread=1` and the suite line's other arguments in `NR_SIM_ARGS`, seeds 1 and 2, windows of 65,425 cycles, and the same on the ASAP7 macro build). When every QP's twelve Writes are posted under one doorbell and leave in one grant, the figure is 7.00 on both builds (seeds 1 to 4, window of 64,505 cycles, the test without `+perf_spread`). The flow probe of the one-doorbell form places the limit at `nr_rtx`, which takes record allocations, SGE writes and sent reports one every 7 cycles each and refuses them in 85.7 % of the cycles. The target needs about 1.33 such operations a cycle (reasoned), and the re-pipelining of the tracker that it calls for is not built.

Design items not built, or built another way:

- Per-packet pacing (review case DR-27) resumes a paced message at its next grant by reading its WQE again, not from its record in `nr_rtx`. A paced QP therefore sends at most about one packet per host-read round trip (reasoned), and `dr27_paced_message` measures about 1.06 bytes a cycle against limits of 4.571 and 6.400. A go-back-N restart inside a paced message resends the rest of the message at port rate (5.604 bytes a cycle against 2.000 in a run of `static_rate_pacing` with 5 % link drop, not a suite line). Each paced packet is charged one extra 64-byte block for its headers, which is 14 bytes short over IPv6 (reasoned about 4 % over the rate at PMTU 256).
- A duplicate Read inside a Read that `nr_rdat` has fetched, of which nothing at or after the duplicate's PSN has been handed to the response lane, sends nothing, and the Read sends those responses once. A duplicate inside the head Read that has handed one on cuts it and restarts it in its own pool entry. When an Atomic was fetched after that Read, or the Read lies further back than the pool reaches, or the head Read is already cut at or before the duplicate's PSN, the duplicate runs in a pool entry of its own, and later Reads of the same QP can leave before it. A duplicate whose Read lost its restart index word to a later Read and is not at the head also runs in its own entry, so the Read's responses from the duplicate's PSN are sent twice. The index has one word for each of 256 folds of slot and end PSN, so Reads of different QPs in flight together can take each other's word on every copy (`read_dup_held`). A duplicate whose Read becomes the head of the pool between the lookup and the decision also runs in its own entry. Responses leave in pool order over all QPs, so the cancelled entries of a QP moved to Error or Reset leave the pool only behind the entries of other QPs allocated before them.
- A duplicate Read that restarts no Read is answered at once, in a pool entry of its own behind the QP's entries. A duplicate Atomic takes a pool entry at once, and its ring read waits in a 32-entry replay table until the QP's last earlier new Read or Atomic has been freed, that is until its ring write has its response (rule 8), where the architecture (section 4.3) has a duplicate wait until every pool entry of the QP is freed. Responses leave in pool order, so the wire order is the one that wait would give. This change of the architecture has not been through the design review that the requirements ask for, and the protocol model (rule 4 of the protocol models document) still has the wait.
- Translation answers are matched by tag for the Read responder and per slot for placement. The gather, restart and read-response placement clients take answers in request order, because `nr_req_gather` and `nr_rtx_place` pack or place bytes in that order, so a miss holds their later answers of every QP for one walk time. The walks of several requests overlap.
- Grant-order emission (review case DR-30) is built in the scheduler, where a QP with a restart pending is granted from its own list ahead of the SL lists. `nr_req` emits whole messages in the order it accepts them. No test checks a retransmission that overtakes a held grant on the wire.
- The RNR park (review case DR-28) reaches the scheduler on the grant-return path (`park_only` returns of `nr_req`), not on the ordered wake path of `nr_rtx`.
- The fence returns the grant with the Read/Atomic limit reason, because the grant return's reason field has no free code. The behaviour is the one the architecture states.
- Atomics are issued one at a time on the host bus, about 500 cycles each, because all use one AXI ID.

Weaknesses found by reading, by probes or by the models:

- A restart from a PSN before the oldest unacknowledged PSN was seen at the shipped configuration in a form of `rx_room_read_resend` with six pairs and Reads at PMTU 1024 (a test form not in this tree): in seed 4 engine a QP 0x000205 restarted from PSN 0xc9aaa7 at cycle 85,596 while the answers the tracker had acted on left 0xc9aab9 as the oldest unacknowledged PSN, before any answer of the run was dropped, and the restart PSN check failed. It was run on the tree before the duplicate Read change of `nr_rdat` and the ACK timeout hold, not since. The cause was not analysed.
- A go-back-N resend of a four-packet Write in `path_migration` seed 1 left as two packets and then two more about 500 cycles later, on a tree in which the resend did not yet re-arm the ACK timer. The cause in `nr_req` was not found, and whether the split still happens on this tree was not checked.
- `nr_rtx` claims restart room only for an RNR NAK, whose rewind must reach `nr_req` before the RNR timer can wake the QP. Other go-back restarts are owed per QP when the queue is full, a later one of the same QP replaces it, and a record release of the QP drops it, so the rest of a partly acknowledged restart is recovered by the ACK timer. A restart in the queue but not yet taken lets an ACK timeout count a retry. A loop waits for room in the wake queue to `nr_sched`, and whether `nr_sched` can stop taking wakes while `nr_req` refuses its grants was not checked. A record request that must retry holds the one-entry request queue for every slot until its own list empties. The owed table adds two RAMs of 2,048 entries (34 and 11 bits), whose macro mapping and timing were not checked.
- The engine can hold answers between its receive port and `nr_rtx` for longer than the ACK timeout under slow host writes (9,800 to 16,000 cycles in the `rx_room` tests against 8,192), because the head of the `nr_rtx` response queue issues a Read response only with a free placement place, the 16 places wait for host writes, and every answer behind, ACKs of other QPs too, waits in order. An ACK timeout therefore waits until every answer stored before it has been acted on or discarded (interface specification, sections 7.2 and 9.4), so such an answer counts as progress ahead of it. The counts that carry this treat the answer path as one queue, so an answer parked in `nr_ctx` for a context fetch can be overtaken and its QP's timeout acted on ahead of it. While 16 ACK timeouts wait, every timer of the engine fires late (reasoned, no test fills that queue). No test bounds the delay itself. When the retransmission lane leaves out the packet at a restart's own PSN because it was acknowledged meanwhile, the resend arms no timer and the timer runs from that acknowledge (interface specification, section 9.4), so the rest of the resend gets less than a whole timeout (5,794 cycles of 8,192 in `rx_room_lost_answers` seed 8). A sequence-error NAK or response gap that is progress arms the timer again, and after an ACK timeout the timer stays idle until a packet of the resend (a PSN before the recovery PSN) is reported sent, so a resend that waits in the restart queues takes no second retry before it leaves and a first send reported meanwhile cannot arm it. This relies on every timeout restart giving a sent report of a resend packet or an acknowledge that passes the recovery PSN (reasoned, not tested). An answer counts as progress when the tracker acts on it, so an answer waiting in the tracker's input queue when the timer runs out does not stop that restart (it then reloads the retry count).
- An ACK or sequence-error NAK of a newer PSN reloads the retry count even where the pops stop at a Read or Atomic that has not had its answers, also while a restart is pending and the ACK lies before the recovery PSN, where it restarts nothing. The interface specification, section 9.4, states this rule. With every atomic acknowledge lost, such ACKs that arrive just after the first implicit NAK let the QP restart the atomic once more than its retry count in all, and never more than the retry count after the last progress (`atomic_answer_always_lost` seed 3).
- Restart-pending lasts until the whole remaining Read has arrived, in the RTL and in the retry model. An answer at or past the recovery PSN acts at once, but a second loss inside the resent part of a long Read is recovered only by the ACK timer. A packet at the recovery PSN can leave before `nr_req` takes the restart, and an ACK of it then restarts a Read whose resent answers are still on the way, at the cost of one retry (reasoned, not seen). A narrower rule would need the model's counterexample of its protocol document (section 4.1) ruled out first.
- `nr_rtx` holds an ACK, RNR NAK, sequence-error NAK or response gap that acts past a head Read still writing its last response until that Read retires. The first hold of an ACK or sequence-error NAK that acknowledges a new PSN arms the ACK timer again and reloads the retry counts, because section 9.4 of the interface specification counts it as progress when it arrives. Answers queued behind the held one are taken only once it issues, so the timer can run out up to that queueing time earlier than that rule allows. What the held ACK and the read responses taken meanwhile acknowledged is kept in the slice, and the pass that follows the Read's last placement pops those records. While one is held, responses of every other QP wait behind it for at most one placement's write response.
- `nr_rtx` accepts an ACK only up to the newest sent PSN, so an ACK at a later PSN of a Read whose request is the newest packet sent is dropped and counted as unexpected. An ACK past such a Read whose responses were lost is recovered by the ACK timer rather than as an implicit NAK.
- The `nr_rtx` placement continues from a kept walk position only for a record that owns its entry in an 8-entry table indexed by the low record bits. Other responses walk the whole SGE list.
- The `nr_rtx` placement of a long Read at PMTU 256 runs below line rate, which is one response every 5 cycles. A 64-response Read answered back to back reaches its CQE in 391 cycles with 1 SGE and 404 with 16 SGEs, about 6.1 and 6.3 cycles a response (`make test TEST=nr_rtx`, placement rate case). Placement keeps at most 16 jobs waiting for their write responses, which decide the WR's status, so with 1,500-cycle host writes it completes about one response every 94 cycles, although the rows are released earlier.
- A record of `nr_rtx` is released, resent or placed only once its SGE plan is stored, and after reset that means once the SGE pool has finished loading. The flag lookups on the record read and release paths, and the restart decision that `nr_rdat` makes between its probe key RAM and its intake RAM write, have not been timed.
- The DEREG_MR drain holds only while every client reports the bytes of each translated piece it drops. A missed drop path would leave the epoch busy and hang the next DEREG_MR, and nothing checks for bytes never used. The drop paths of `nr_rdat` for a failed or cancelled QP are checked against the translated bytes in its unit testbench. The QP-error drop path of `nr_rsp` is not exercised by the tests. An atomic counts 8 bytes, so an unaligned atomic split over two pages under two epochs would not drain. DEREG_MR also waits for accesses translated under other keys before the flip.
- A request parked in `nr_mpt` for want of an answer credit passes the key check again on replay, so a DEREG_MR in between can answer its first pieces and refuse the rest. The entry reserve per client is zero at the formal size and is not proved.
- `nr_ctx` decides a deferred fill on the pending-doorbell row, not on the QPN's own bit, so some QPs without a deferred doorbell get a fill with the deferred bit and a wake that does nothing. A MODIFY of a QP whose fill kept its index back can queue it in `nr_sched` without the seven-way check (read from the code). The map loader takes the lowest marked QPN of a row and tries only a set with a way no unit holds. A dropped inbound request gets no claim on the next way to come free.
- A slice bus operation needs all six owners ready, so one stalled owner stops every fill and command. RX descriptors arrive in one ordered stream, so a response waiting for `rx_rsp` holds back the requests behind it.
- The receive descriptor queue of `nr_pkt` holds one entry per RX buffer row plus a quarter share for frames without payload (640 entries in a RAM), so a frame with payload is dropped only for buffer room. In `rnr_record_starvation` seed 1 no frame is dropped for the share without payload, and engine b drops 240 frames for buffer room, none of them answers.
- The `nr_pkt` header build has no spare cycle at one packet every 3 cycles.
- The `nr_req` TX payload buffer reads a row without checking that it has been written and relies on timing. The assertion `row_read_after_write` checks it and has not fired. Its whole-packet promise waits for the packet's last row to be written, which can delay a frame start by a few cycles.
- `nr_req` drops the WQE reads in flight when a grant ends by its quantum, so one QP alone restarts its read window every 128 Writes. A multi-SGE WQE costs two host reads in a row. A second restart of the same QP holds the restart queue for other QPs. A move to SQ Error or Error waits in `nr_cmd` while its 16-entry flush done table is full, and no test fills the table. A rewind of the `nr_req` fetch index by an RNR NAK or a refused record that lands between the query and the modify of a move is not seen, so the flush done event can come before the CQE writes of the WRs fetched again in flush mode. If the last WR below the producer index was unfetched at the query and then completed unsignaled before the move reached `nr_rtx`, its flush done entry is never released (reasoned, a window of a few cycles).
- An assertion of `nr_cmd` checks one flush done per flush watch entry, but no top-level test was seen to release one entry in the same cycle as another entry is dropped.
- A WR that fails in `nr_req` gets an error record, which `nr_rtx` does not refuse behind a refused request of its slot. `nr_req` writes it only while the slot has no record request outstanding and no refusal waiting to be rolled back (assertion `error_record_alone`), so it never passes a refused WQE. An error record that arrives after a fatal NAK halted the QP, or after an RNR NAK released the failed WR, completes nothing, and the flush completes that WR once in posting order, with `WC_WR_FLUSH_ERR`, so in the RNR case no CQE carries the failure's own status (the QP error event reports it). These two orders run only in the `nr_rtx` unit testbench. After an RNR NAK the flush reads from the rewound index only if the rewind reaches `nr_req` before the grant of the flush, which holds unless the rewind waits behind a restart of another QP (reasoned, not tested). An error record of a resend whose WR an acknowledge of its first copy completed meanwhile is taken as the record of a listed WR. With later records listed it leaves the send queue stopped in `nr_req` while the QP is neither halted nor moved to Error (a hang), and with the list empty it completes the WR twice (reasoned from the code, not tested). With exhausted retries an error record still completes its WR with its own status after `WC_RETRY_EXC_ERR`, not with `WC_WR_FLUSH_ERR`.
- The resend drop compares each resend packet's PSN with a table read in the candidate stage of the TX payload buffer, in front of its row-read address path. The 24-bit compare was not synthesized, and the 2,048 by 24-bit two-port table was not checked for its macro tiling in the ASAP7 build.
- `nr_dma` gives the gather and Read-responder clients one shared reserve of the reorder buffer, on the argument that both book their own downstream buffer before they issue a read and so always take their data. No test stalls one of them. Every 4 KB read waits about 16 cycles while its blocks are taken one a cycle.
- `nr_dma` admits a gather read only while the beats admitted and not yet due on a schedule of one R beat a cycle, with its own, stay within 65, and holds gather and Read-responder reads from a restart taken by `nr_req` until its first restart read, for at most 64 cycles (`nr_dma` datasheet, section 2.6). The hold starts when `nr_req` takes the restart, less than 23 cycles before the restart read, so a gather read issued 18 to 26 cycles after the NAK still goes ahead of it (the 650-cycle seeds of `perf_nak_window`; about 662 cycles is the worst case for one QP estimated from a sweep of 130 runs, not proved). Read-responder reads are held but not paced, so a burst of them issued before a restart still queues ahead of the restart read. The hold stops the gather and responder reads of every QP for up to 64 cycles per restart. The schedule ignores gaps on R and atomic beats, and gather reads can wait for good if other clients' reads alone keep R full (no test drives that case). The restart reads stay on one ID until it is full, so the NAK bound assumes a host that returns one ID's reads in order. While a request-lane packet that a restart made stale waits for the port, the retransmission lane starts no new packet, so that packet leaves ahead of the resend that also carries it. This can hold other QPs' resends for about two frames, and no RTL assertion checks the order of the two copies (the testbench's restart check does). None of these paths has been timed.
- Restart reads in `nr_dma` have a 32-entry order queue and three read IDs, one taken from the receive WQE client. A restart walk reads one record every six cycles for one SGE and three more for every further SGE, the pace of the record reader of `nr_rtx`, so a resend of one-packet messages shorter than 256 bytes runs below the port rate. The `nr_dma` bus writer's block-table lookup has not been timed.
- `nr_sched` counts grants out per SL and needs exactly one return per grant. An SL in debt pays one quantum per grant turnaround of another SL, so DRR is not work-conserving for SLs in debt. The scheduler charges a multi-SGE WQE only its first SGE's length and keeps the grant start in 32 bits, which wraps after about 10.7 seconds.
- A QP moved to SQ Error or Error while it was listed in its SL stays linked there, so its SL is served past its debt until that QP is popped, and the other QPs popped from it meanwhile are granted and charged as usual, which can exceed the share bound of the interface specification for that time. The exemption is counted against the SL the QP has at the move. A QP waiting in the pacing calendar at the move is flushed when its bucket comes due, up to 63 `PACE_TICK` periods later.
- A QP already on an SL list when it is parked for an RNR backoff is granted once more, and `nr_req` returns that grant at once without sending. A restart wake of a QP already on an SL list does not move it to the restart list.
- `nr_tmr` needs 4,097 cycles after reset to clear its entry words, during which its request port is not ready. A run of re-arms to one slot goes at one every four cycles. Each bucket holds two lists walked in turn, so the walk keeps one entry a cycle only while the two lanes are balanced, and relinks can cost up to one extra cycle per entry. A request that moves a deadline later during a backlog can make its entry walked once more.
- A QP cancelled in `nr_rdat` by a move to Error or Reset reads from host memory up to 8 packets that were already translated, and drops their data. A QP that has already answered with a fatal NAK keeps its Read and Atomic work on a move to SQ Error or Error, so that the requests ahead of the NAK complete, even a 2 GB Read.
- The response lane of `nr_rdat` waits at a duplicate Atomic whose value has not arrived, which holds the later responses of every QP; ring reads go one at a time; a replay whose QP was cancelled still waits for its ring read; and more than 32 waiting replays hold the execution stage, and with it the receive path of every QP (`rsp_op`). An obligation of a restarted slot that waits for its cancelled entries holds every QP too. A duplicate Read restarts a Read that the fetch stage has taken only when the pool entry found was allocated for the fetch stage, but nothing asserts that the fetch stage returns only to an order position whose entry is still held in the pool, and the path that rewrites a Read not yet fetched relies on the fetch stage and the response lane staying in step. A queued Read restarted in place writes its ring entry from the duplicate's PSN, and a fetched Read restarted in its own entry writes its whole range. The replay table adds 16 `fakeregfile_128x64` and two further macros, not timed.
- A copy of the design with separate rings for answers in `nr_pkt` stopped `unkind_host_timing` seed 3 (`+mem_write_latency=1500`) on the `nr_rdat` assertion `patch_unsent` (a rewrite of a pool entry already sent) at about cycle 199,155, on a tree older than this one. That drop pattern brings out a fault of `nr_rdat` whose cause was not found, and whether it remains in this tree is not known.
- If a QP stopped by a responder placement error were evicted and filled again before its move to Error, the fill would clear the stop latches of `nr_rsp`, and the move would write a second CQE for the WR of the cut Send (reasoned, not tested, and whether the eviction can happen was not established).
- In `nr_rsp` a responder QP stays in the Loading state of a migration if the read of the alternate path fails, and skips the source path check until a MODIFY with PATH_MIG_STATE or a move to Reset.
- The responder placement queue retires in order across QPs, so one QP's slow write response delays other QPs' ACKs.
- A MODIFY_QP of a QP that `nr_req` stopped on its own is checked against Error and completes the move itself, raising the QP error event once. `modify_near_internal_error` passes, but on seed 1 every MODIFY runs after the internal move, so the case where the command wins the race is not covered.
- The slices treat the AV attribute as loading the P_Key index and timeout too. `nr_cmd` supplies the current values for a MODIFY without those attributes.
- `nr_cq` error tags rely on CQE write responses returning in order, which the flush done hold of `nr_cmd` also relies on and an assertion checks. After a CQE write error the ring has a hole that software sees only through the CQ error event.
- The fence wake takes 680 to 2,209 cycles from the last response of the Read or Atomic ahead to the first packet of the fenced WR in `fence_read_restart`, `fence_rnr_rewind`, `fence_flush_error` and `fence_after_atomics`, and 2,370 cycles in `fence_after_read` seed 1. The tests measure at the engine's receive port, so a response that the engine drops inside would make a wake look longer. In `fence_after_atomics` seed 1 no response is dropped inside the engine.
- The RAM wrappers of the macro build hold one-port read data in a register and apply two-port writes one cycle late. The added flops and muxes were timed only in `nr_cq`, and `make elab` checks the generic build only, so the macro wrappers are checked by lint alone.

Sign-off:

- Every unit is timed with one SDC whose port budgets assume a 200 ps clock insertion delay. The minimum input delay of 250 ps and the minimum output delay of -250 ps meet at one point, so a path between two units is checked for hold by the two units' runs. The maximum budgets (500 ps each side) do not add up, so setup between units is not timed. Ports carry an 18 fF load and a BUFx4 driver with a 60 ps input slew. On a unit, `rst_n` is a timed input, and `make synth` checks recovery and removal against an ideal reset net, while the layout flow checks them through the unit's buffered tree. The route from the synchronizer of `nr_top` to the units is not timed.
- `nr_rtx` misses the 2,500 ps clock before placement by 5,150 ps at 7,371 endpoints (commit ca60399, table above). The slice RAM address comes straight from the issue arbiter with no register and drives 384 regfile tiles, and the loop-continue and stage-2 source decode nets fan out to the whole next-slice mux. Deciding the non-loop issue a cycle early and registering the slot, with one address copy per 128-entry row group, registering a one-hot source decode in stage 1, and splitting the loop pass into a pop stage and an update stage with forwarding would address those paths (reasoned). None of it is built.
- `nr_sched` misses the clock before placement by 1,091.3 ps at 3,832 endpoints (commit 04e9f8d, table above). Its failing paths have not been analysed.
- Synthesis gives figures for nine units (table above), most of them of trees older than this one. `nr_dma`, `nr_req` and `nr_rdat` did not finish ABC, and `nr_top` was not run. The gate-level check (`make gls`) has not been run, although its reset testbench checks every ready and valid just after `rst_n` falls and 16 edges later. `make pnr UNITS=nr_cq` was stopped after 96 minutes in the pin access of global routing, on a host with a load average of about 23. Placement was done, setup was clean after clock tree synthesis, and hold after the clock tree failed at 1,715 endpoints, which repair fixed with 6,708 buffers. No DRC count and no slack after routing exist. The fast-corner library of the kit links a later release whose XOR, XNOR and half-adder arcs do not match the slow-corner one, and the macros have one corner only, so fast-corner hold through them may not use fast-corner data.
- Coverage runs outside CI, although the requirements ask for it in CI, because with it the run would not fit the 60 minutes that CI allows on two cores. At a load average of 20 to 25 the builds of `make coverage` take 42 minutes and its 168 runs 23 minutes. Without coverage the run needs about 12,700 CPU seconds, about 106 minutes on two cores (measured results), so `.ci/run` does not meet the 60 minutes allowed on two cores. The simulations of the top-level suite alone take about 68 CPU minutes, the mutant rows about 80 (two rows recompile the whole top-level testbench, and each other top-level row spends about 75 seconds in Verilator) and the builds about 46. Profiles of three top-level tests put 76 to 80 % of a simulation in the design's own evaluation and 9 to 10 % in the sampling for its concurrent assertions. The two-core run was not measured.
- Coverage was measured on the RTL and tests of commit 3f4e662, older than this tree. `nr_mpt` (89.4 %) and `nr_sched` (89.7 %) have the lowest line figures. 6 of the 117 cover bins are not hit: the invalid-request, access and operational NAKs sent (`aeth_sent`), the local length completion, 16 receive SGEs and a Read response whose PSNs wrap. The engines send those NAKs, write the local length completion and take 16-SGE receive WQEs in other tests, so the cover module seems to miss them (cause not found), and no test sends a Read whose response PSNs wrap. `make coverage` therefore reports a failure for the unhit bins.
- Every mutant row is run in CI. M27 is waived, because its fault shows only when a 4-bit grant sequence wraps with a stale WQE read in flight (reasoned, not proved, mutant testing document, section 3.3). M26 (the pacing calendar offset two buckets short) survives `static_rate_pacing` and `paced_sl_mix`. It halves the rate of a paced QP (1.126 bytes a cycle where the design sends 2.395), and neither the interface specification nor any test bounds a paced QP's rate from below. It is listed as `known` in the table.
- `make model` passes as a whole, and each model finishes inside the script's 5-minute limit at a load average of 17 to 25. At a load average near 25 both models have also been seen to reach the limit, so a pass on a busier host is not assured.
- `no_translation_after_dereg` and `dereg_after_walks` are proved to 14 cycles only. An unbounded run of the `nr_mpt` harness outside `make formal`, on a tree older than this one, proved `dereg_after_drain` and `done_after_accept` and left the other two undecided.
- `make soak` has not been run with its full 50,000 messages, nor with the full forms of `xlat_thrash` and `cache_churn`. Its shortened run of 1,024 messages passes (measured results).

Verification:

- Verilator 5.052 reports a concurrent assertion whose property joins two implications with `and` as failed when both sides fail in the same cycle, even while its `disable iff` holds. Such assertions are written as two assertions of one implication each, so that the random register values of the reduced configuration's slot fields before the first reset edge no longer fire them.
- The unit testbenches were written by the units' designers. The reference model and top-level tests were written from the specification alone. The running PD check can only require that an access lies in some area the driver registered, because the AXI port does not name the QP.
- `nr_mpt` is checked in its unit testbench against an independent page-table model in each client's answer order, and `nr_dma` with nine read clients against an interleaving slave. Neither drives writes, atomics, error responses or reset in `nr_dma`.
- Several directed tests fix run-time values that the requirements ask to randomize (listed in the top-level verification document). The perf tests use IPv4 only.
- Every request with immediate data is checked on the wire against its WQE. The bytes must be in WQE byte order, and SE must equal the WR's solicited flag.
- `ack_behind_read_place` removes the Write's own ACK on the link, as a responder that coalesces it would, because the engine's own responder acknowledges each Write. `unkind_host_timing`, `ack_past_dropped_read` and `request_loss_replay` drop no received frame for room (COUNTERS[14] stays 0). `rx_room_host_timing` and `rx_room_lost_answers` run the same traffic with host write responses after 1,100 cycles and reach those drops. A test whose link loses none of an engine's requests or answers marks that engine, and any RETRY_EXC_ERR there fails.
- The running retry check sets its acknowledged PSN to the PSN before every restart, so an ACK that repeats a PSN counts as progress there, a restart past a PSN that was not answered has its counts cleared there, and a QP that loops without RETRY_EXC_ERR is caught only by the completion limit. It counts a resend after an RNR NAK as an RNR retry only when the QP's send queue was read again after the NAK, and takes every ACK at the receive port as progress, so an ACK that the engine drops inside is still counted. It clears its counts on an ACK or sequence-error NAK past a Read or Atomic still owed answers when its PSN is newer than every PSN acknowledged before.
- The restart PSN check catches a restart from another PSN than the oldest unacknowledged one, counted from the answers that reach the decision stage of the `nr_rtx` tracker, where the probe that feeds it is bound, so it takes the tracker's own timing of each answer and does not catch a tracker that holds answers back. A drop inside `nr_rtx` before that stage is not seen. It accepts the cases that the interface specification leaves open (75 of 315 restarts checked in 53 runs), and resends after an RNR NAK and on a migrated path are not checked. It models neither restart-pending nor the recovery PSN, so a NAK or an ACK past an owed answer before the recovery PSN still counts as a cause, and it does not bound a cause in time (a timeout cause listed 27,000 cycles earlier is taken in `rx_room_host_timing` seed 1). A Read with all its answers stays in its list of answers that may still be writing until a restart passes it, so its timer view can run where the engine's is cancelled. A resend that goes on past PSNs acknowledged meanwhile is accepted when every PSN before its landing is acknowledged in the answers the engine took, counted at the cycle the check sees the request, so an acknowledge taken while the packet waited for the port also counts. A resend that lands exactly at the oldest unacknowledged PSN looks the same at the port as a new restart there, so an early ACK-timer restart at that PSN inside a resend would pass.
- `error_after_refused_record` and `dereg_during_read_place` also pass without the RTL mends of the faults they are named for, so they serve as regression tests only.
- `dr28_rnr_park` probably passes without the scheduler's RNR park flag too, because `nr_req`'s own RNR-wait flag also refuses the grants it checks (reasoned, not run).
- The flow probe sees only the unit ports. Tracker records, RX buffer use and space reserved but not yet filled in the reorder and payload buffers are not probed.
- The AXI5 `AtomicCompare` data placement in `nr_dma` and in the host memory model follows the engineers' reading of the AXI5 rules, not a check against the specification text.
- The ASAP7 `fakeregfile` write mask is assumed active high.

Style:

- `nr_tmr.sv` has about 742 lines of logic, past the split guideline of about 600. `nr_rtx` and `nr_req` use private packages beside `nr_pkg`.
