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
- SL-weighted deficit round robin charged by the bytes each grant used,
  static-rate pacing, and up to 16 Read and Atomic requests outstanding per QP
  each way (the top-level tests of pacing and SL shares fail today, see Known
  issues).
- WQE fence: a fenced WR starts only once every earlier Read and Atomic of its
  QP has retired.
- Automatic path migration on retry exhaustion and on a peer's migration
  request.
- Go-back-N retransmission from any PSN inside a message, with ACK timeout and
  RNR backoff timer wheels for every QP. An RNR NAK releases the QP's tracker
  records and the WQEs are fetched again after the backoff.
- Read responses streamed packet by packet through a 40 KB response buffer,
  for Reads of any length up to 2^31 bytes.
- 4,096-entry memory key table and a 1,024-entry non-blocking translation cache
  for 4 KB, 2 MB and 1 GB pages. `DEREG_MR` completes only after every host
  access translated under the key has completed, counted per translation
  epoch from the answer on.
- AXI4 512-bit host master with 64 IDs, 48 KB of reads in flight and a reorder
  buffer.

The register map, host memory formats and every error outcome are specified
in `doc/interface.rst`. The register header is `sw/nr_regs.h`.

## Repository

| Path | Contents |
|---|---|
| `rtl/` | Package, common blocks, the twelve units and `nr_top`, file list `rtl/nr_top.f` |
| `dv/tb/` | Top-level testbench: two engines, link, host memory, MAC, MSI-X and driver models |
| `dv/refmodel/` | C reference model called over DPI |
| `dv/unit/` | Unit testbenches (`nr_ctx`, `nr_rtx`, `nr_tmr`, `nr_rsp`, `nr_rdat`, common blocks) |
| `dv/murphi/` | rumur models of the retry protocol and the responder pipeline |
| `dv/formal/` | SymbiYosys property harnesses |
| `dv/tests/cases/` | Test list and known-issue list |
| `doc/` | Interface specification, unit documents, review findings, verification |
| `syn/` | Elaboration, synthesis and layout scripts |
| `sw/` | Register header |

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, tshark and Python
with scapy. `.ci/run` installs tshark and scapy when they are missing and runs
the test command:

```
make lint elab test
```

`make test TEST=name SEED=n` runs one test. `make model` runs the rumur
models, `make formal` the proofs, `make soak` a long run of 50,000 messages
under link faults, and `make synth` and `make pnr` the physical flow. These
last five run outside CI. `make soak` also runs the full forms of the two
suite tests that CI runs shortened: `xlat_thrash` (both rounds, CI runs the
first) and `cache_churn` (4,096 pairs in 256 sets, CI runs 2,560 pairs in 160
sets, which keeps 16 QPs to a set). The test sequences of the top-level
testbench are compiled at -O0 (`dv/tb/nr_tb_build.mk`), because Verilator
inlines them into one function that GCC takes most of an hour to optimize.
The top rule passes `--output-groups 0` so that this split holds for any
`JOBS`. Every test runs under a 600-second CPU limit and a 900-second
wall-clock limit, and its result line gives both times. A line of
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
| Unit testbenches `nr_ctx`, `nr_rtx`, `nr_tmr`, `nr_rsp`, `nr_rdat`, `nr_rdat_reduced`, `nr_common`, `nr_common_asap7`, seeds 1 to 3 | Pass | `make test` |
| Top-level tests with random initial state, the running invariant checks and the packet check: `atomic_dup_after_later`, `atomics`, `backpressure`, `cq_arm_msix`, `cq_overrun`, `cqe_write_error`, `ctx_fetch_error`, `ctx_writeback_error`, `dereg_during_walk`, `dereg_in_flight`, `dereg_reuse_va`, `destroy_reuse`, `dr01_doorbell_during_grant`, `dr02_credit_wake_race`, `dr18_pinned_set`, `dr23_rnr_duplicate_nak`, `dr23_rnr_sequence_nak`, `dr24_read_posted`, `dr24_read_reservation`, `dr25_write_error_after_ack`, `evict_timer_read`, `gather_read_error`, `key_checks`, `lkey_error`, `loss_random` (seeds 1 to 8, with Reads, atomics and link faults), `modify_checks`, `packet_filters`, `page_table_error`, `path_migration`, `perf_nak_restart`, `perf_read_64k`, `psn_wrap_mid_message`, `qp_transitions`, `read_basic`, `read_duplicates`, `read_nak_mid_response`, `read_response_error`, `recv_sges`, `recv_too_small`, `remote_access_error`, `reset_first_cycle`, `reset_idle`, `reset_mid_traffic`, `retry_exhausted`, `rnr_exhausted_in_flight`, `rnr_flush_in_flight`, `rnr_infinite_modify_error`, `rnr_psn_wrap`, `rnr_retry`, `rsp_write_error`, `send_basic`, `send_imm`, `send_write_sweep` (seeds 1 and 2), `signaling_mixed`, `sqd_drain`, `wqe_read_error`, `write_basic`, `write_imm`, `write_unaligned_pages`, all seed 1 unless named | Pass | `make test` |
| Sequence-error NAK to first retransmitted packet, PMTU 4096, 16 records acknowledged by the NAK, from the NAK's last beat on `s_axis_rx` to the first beat on `m_axis_tx` (target 200 cycles plus one 480-cycle host read) | 629 cycles, met | `make test TEST=perf_nak_restart` |
| Egress payload of 64 KB Reads answered for 16 QPs (no target of its own) | 78.18 % of bus capacity over a window of 71,467 cycles | `make test TEST=perf_read_64k` |
| Proofs of FIFO, skid buffer, arbiter (unbounded), `nr_cq` (13 cycles), `nr_tmr` (20 cycles), `nr_mpt` (14 cycles, with `dereg_after_drain` and `no_translation_after_dereg`), cover traces of each | Every task passes, 2,590 s on a host with a load average of about 30 | `make formal` |
| rumur retry-protocol model with the RNR wait and read-response progress, run without the script's time limit | No error, 6,429,904 states, 567 s | `make model` (the `nr_retry` model alone) |
| Line and branch coverage of the unit testbenches and the seven top-level tests of `dv/tests/cases/coverage.txt` | 86.9 % of lines (1,395 of 1,605, under the 90 % target, see Known issues), 92.1 % of branches (2,640 of 2,868), 77 of 117 cover bins | `make coverage` |
| Mutants of the unit-testbench rows (M04, M05, M07, M10, M12, M16, M19, M22, M24, M28, M29), on the RTL before the last changes to their units | 11 of 11 killed, M24 and M29 by an assertion of the unit | `dv/mutants/nr_mutant_run.sh` with the row names (the script of `make mutants`) |
| Two-engine simulation speed, `write_basic` | About 3,500 cycles a CPU second | `make test TEST=write_basic` |
| Whole CI run (`lint`, `elab`, unit and top builds, every test) | 35.5 minutes, with synthesis and three other builds running on the host (92 passed, 9 known failures) | `.ci/run` |

Synthesis at the shipped configuration (ASAP7 slow corner, 2,500 ps clock,
before placement, RAMs mapped to the kit's macros) is run unit by unit with
`make synth` and `NR_SYNTH_TOPS` set to the unit. Area includes the macros.
The `nr_pkt`, `nr_cq`, `nr_cmd`, `nr_ctx` and `nr_rtx` rows are of the current RTL.
The `nr_mpt` row was taken before the DEREG_MR drain and the per-client
answer credits were added, the `nr_rsp` row before the placement error stop,
its split and the migration request change.

| Unit | Cells | Area (um2) | Macros | Worst setup slack (ps) | Failing endpoints |
|---|---|---|---|---|---|
| `nr_pkt` | 211,597 | 83,337.5 | 8 fakeram7_256x256, 9 fakeram7_2048x39 | +884.3 | 0 |
| `nr_cq` | 58,654 | 13,646.4 | 16 fakeram7_128x64 | +1,029.2 | 0 |
| `nr_cmd` | 73,763 | 30,585.6 | 3 fakeram7_2048x39, 32 fakeregfile_128x64, 18 fakeregfile_32x46 | +175.0 | 0 |
| `nr_mpt` | 138,922 | 67,031.2 | 16 fakeram7_256x256, 16 fakeregfile_128x64, 5 fakeregfile_32x46 | +526.6 | 0 |
| `nr_rsp` | 176,150 | 69,665.2 | 16 fakeram7_256x256, 5 fakeregfile_64x64 | +597.6 | 0 |
| `nr_ctx` | 144,528 | 25,363.5 | 1 fakeram7_256x256, 4 fakeregfile_128x64, 10 fakeregfile_64x64 | +661.0 | 0 |
| `nr_rtx` | 149,760 | 124,484.8 | 384 fakeregfile_128x64 | -5,150.3 | 7,371 |
| `nr_sched`, `nr_tmr` | ABC did not finish within the script's 60-minute limit on a host with a load average of 25 to 30 (about 152,000 and 205,000 cells before mapping) | | | | |
| `nr_dma`, `nr_top` | not run | | | | |

## Known issues

Each line names an issue and its reason. Tests in `dv/tests/cases/known_issues.txt`
still run in `make test` and are reported as known failures; that file gives
the outcome seen and what is known of the cause of each.

Hangs, lost requests and host accesses, with what is known of each cause:

- `xlat_thrash`: the read-response placement of `nr_rtx` counts a zero-length SGE inside a response's payload as overlapping it, so it asks for a zero-length translation and issues a zero-length host write, which the `nr_dma` assertion stops (cycle 668,389 on seed 1, after 1,087 good CQEs). A build with such SGEs skipped, a one-line change not in this tree, ran past the first round without a fault. Before that stop, the gather translation port of `nr_mpt` was seen holding both requesters for about 8,000 cycles (not probed inside `nr_mpt`).
- `cache_churn`: engine b drops every copy of one request at its context cache because all eight ways of the set are pinned. A fill for an inbound request of a QP whose doorbell was deferred carries the deferred producer index, so `nr_sched` queues the QP and requester work takes the way kept for inbound requests (the DR-18 rule). The drops were seen in a probe; why the way stays taken was read from the code. Not fixed.
- `rnr_record_starvation`: a cycle of waits between `nr_rtx` and `nr_req` in engine a during setup. An RNR drop pass of `nr_rtx` waits for room in the restart queue, and while a loop waits `nr_rtx` takes only sent reports. `nr_req` takes no restart while a resume is pending, the resume waits for batch room, and the fetch behind it waits for `nr_rtx` to take its record request. Letting record requests of other slots pass a waiting loop broke the cycle in a trial build, which then lost five CQEs (not analysed), so that change was not kept.
- `read_sweep`: a 1 MB Read at PMTU 256 loses one response in each run of responses at engine a, which recovers only by an ACK timeout. The test passed in the last CI run with 215 restarts in 786 s of its 900-second wall-clock limit, and reached the limit in the run before on a more loaded host, so it stays listed. The receive path drops frames at its descriptor queue (121 at `nr_pkt` check 11 by cycle 60,022), and the `nr_rtx` placement, which reads the whole SGE list again for every response, is the suspect for the back-up.
- `perf_small_writes` at the shipped size: not a hang. The run reaches its completion limit with 123 of the 1,024 last-round CQEs owed.
- `dereg_queued_writes`: DEREG_MR completes while five placement writes under the key still wait for their write response, so a write can land after software has reused the memory. Cause, read from the `nr_dma` and `nr_mpt` datasheets and not probed: `nr_dma` counts an access for the epoch drain only from the cycle it takes the request, so a write that `nr_rsp` translated before the epoch changed and issues after it is not waited for. The fix needs the epoch carried in the translation answers and back in every client's host requests.

Wrong outcomes:

- `read_depths`: a fatal NAK for a later Read that arrives while an earlier Read of the same QP still writes its responses gives its status to the earlier Read (REM_INV_REQ_ERR instead of SUCCESS). The requester part of the test, the depth limit, passes.

Targets missed (two attempts each, with the best figure):

- RDMA Write at PMTU 4096 over 64 QPs: 65.27 % of bus capacity against 92 % (`make test TEST=perf_write_4k`, best seen 67.57 % on an earlier tree of this build). Every CQE and page is correct. Frames leave about one every 95 cycles against about 66 at line rate, and the stage that spaces them is not found (the `nr_req` gather lane and its host reads are the suspects).
- 64-byte Writes: 71.30 cycles per packet against 3 with 64 QPs (`perf_small_writes` with `+perf_qps=64 +perf_messages=100`). A probe showed the `nr_mpt` gather translation port taking one translation about every 69 cycles, with the stages behind it rarely stalled, before `nr_mpt` gained answer credits and entry reserves per client (not measured since). At the shipped size of 1,024 QPs the test reaches its completion limit, and the testbench driver, which polls about one CQE every 515 cycles, is also too slow for that size. `nr_rtx` needs about three cycles of its pipeline per small Write (reasoned, not measured).
- `static_rate_pacing`: 3.24 bytes a cycle against 2.46 for rate code 13. Pacing acts per message (a paced QP gets one message per grant, and the next grant waits for the charge), so a window that starts with the first frame of a message may hold one message more than the rate. Pacing per packet inside a message needs `nr_req` to end a grant inside a message, which is not built.
- `drr_sl_shares`: 0.531 against 0.65 to 0.85. The scheduler now grants in the ratio of the quanta (0.736 in a testbench of `nr_sched` alone), but `nr_req` holds accepted messages of both QPs while the MAC is stalled and interleaves their packets, so the wire share is set there.

Design items not built:

- A duplicate Read inside a Read that `nr_rdat` has already fetched but not yet sent runs again in full. Responses leave in pool order over all QPs.
- `nr_req` has one WQE batch read in flight per QP.
- DEREG_MR does not wait for a piece that a client translated before the epoch change and issues after it (`dereg_queued_writes`).
- Translation answers are matched by tag only for the placement client. The other clients rely on request order across all their slots.
- Read responses do not move the ACK timer, so a Read whose responses take longer than the ACK timeout restarts at every timeout.
- The flush done event covers the records held at the move to Error. WRs that `nr_req` fetches in flush mode afterwards complete after the event.

Weaknesses found by reading, by probes or by the models:

- A go-back-N resend of a four-packet Write left as two packets and then two more about 500 cycles later (`path_migration` seed 1, before the resend re-arms the ACK timer). The cause in `nr_req` is not found.
- The placement in `nr_rtx` reads the whole SGE list again for every Read response, at one SGE every two cycles. Any full queue that an `nr_rtx` loop needs stops every other source except sent reports (`rnr_record_starvation`). Sent reports of a slot whose ACK loop waits for room also wait, which could lock if the restart queue is full and `nr_req` waits for that report (not seen).
- The requester reservation of the context cache is checked only on claims and doorbell hits, and a dropped inbound request gets no claim on the next way to come free (up to five copies of one request dropped in a row in smaller `cache_churn` shapes).
- A slice bus operation needs all six owners ready, so one stalled owner stops every fill and command. RX descriptors arrive in one ordered stream, so a response waiting for `rx_rsp` holds back the requests behind it.
- `nr_sched` counts grants out per SL and needs exactly one return per grant. An SL in debt pays one quantum per grant turnaround of another SL, so DRR is not work-conserving for SLs in debt, and an SL with several QPs can run above its weight (0.733 against 0.75 with 16 QPs per SL).
- The scheduler charges a multi-SGE WQE only its first SGE's length and keeps the grant start in 32 bits, which wraps after about 10.7 seconds.
- A request parked in `nr_mpt` for want of an answer credit passes the key check again on replay, so a DEREG_MR in between can answer its first pieces and refuse the rest. The entry reserve per client is zero at the formal size and is not proved.
- In `nr_rsp` a responder QP stays in the Loading state of a migration if the read of the alternate path fails, and skips the source path check until a MODIFY with PATH_MIG_STATE or a move to Reset.
- `nr_cmd` checks MODIFY_QP transitions against the state in the `nr_req` slice, so a QP that `nr_req` stopped accepts only transitions out of Error before the internal job has run.
- The slices treat the AV attribute as loading the P_Key index and timeout too. `nr_cmd` supplies the current values for a MODIFY without those attributes.
- Atomics are issued one at a time on the host bus, about 500 cycles each, because all use one AXI ID. Restart reads in `nr_dma` have four descriptors. The `nr_dma` bus writer's block-table lookup has not been timed.
- The responder placement queue retires in order across QPs, so one QP's slow write response delays other QPs' ACKs.
- `nr_cq` error tags rely on CQE write responses returning in order. After a CQE write error the ring has a hole that software sees only through the CQ error event.
- The `nr_pkt` header build has no spare cycle at one packet every 3 cycles.
- `nr_rdat` answers a duplicate Read whose PSN lies past everything its QP has queued at once, where the architecture (section 4.3) lets a duplicate wait until the QP's pool entries are freed. A Read restarted in place writes its ring entry from the duplicate's PSN.
- The running retry check accepts a restart that begins at or below the last answered PSN as a drop by the requester, so a requester that restarts from too early a PSN would not be caught.

Sign-off:

- CI runs `lint`, `elab`, the unit and top-level builds and every test. Coverage (79 minutes), formal (43 minutes) and the mutants (one build per row) are run outside CI, because with them the run would pass CI's time limit on this host. The requirements ask for all three in CI.
- Line coverage is 86.9 %, under the 90 % target, with `nr_dma` (67.4 %), `nr_cmd` (68.7 %) and `nr_sched` (74.3 %) the lowest. 40 of the 117 cover bins are not hit. No exclusion has been added.
- The 17 mutant rows that name top-level tests have not been run. The 11 unit rows were run before the last changes to their units and their lines were found again by text.
- `make model` as a whole reports both models as failed on a loaded host, because each reached the script's 5-minute limit. The retry model then passed alone without the limit. The responder-pipeline model has not been rerun since its last pass (3,007,728 states).
- `nr_rtx` misses the 2,500 ps clock before placement by 5,150 ps at 7,371 endpoints. The worst paths run from the stage-2 operation register of its pipeline to the loop-continue slot register through two unbuffered nets of 121 and 114 loads, and from the slice read address to the 384 fakeregfile_128x64 tiles of the slice RAM. Neither is pipelined yet.
- Synthesis covers seven units (table above), five of them at their current RTL. Layout (`make pnr`) and the gate-level check (`make gls`) have not been run.
- `no_translation_after_dereg` and `dereg_after_walks` are proved to 14 cycles only. An unbounded run proved `dereg_after_drain` and `done_after_accept` and left the other two undecided.
- `make soak` has not been run to its end.

Verification:

- The unit testbenches were written by the units' designers. The reference model and top-level tests were written from the specification alone. The running PD check can only require that an access lies in some area the driver registered, because the AXI port does not name the QP.
- Several directed tests still fix run-time values that the requirements ask to randomize (listed in `doc/verification.rst`). The perf tests use IPv4 only.
- `cache_churn` takes about 20 minutes of setup at about 100 cycles a command, so it runs with a one-hour limit.
- The AXI5 `AtomicCompare` data placement in `nr_dma` and in the host memory model follows the engineers' reading of the AXI5 rules, not a check against the specification text.
- The ASAP7 `fakeregfile` write mask is assumed active high.

Style:

- `nr_ctx.sv` has 657 lines of logic and `nr_rdat_exec.sv` 781 lines, both past the split size. `nr_rtx` and `nr_req` use private packages beside `nr_pkg`.
