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
  each way (the top-level tests of pacing, SL shares and the Read limit fail
  today, see Known issues).
- Automatic path migration on retry exhaustion and on a peer's migration
  request (its top-level test fails today, see Known issues).
- Go-back-N retransmission from any PSN inside a message, with ACK timeout and
  RNR backoff timer wheels for every QP. An RNR NAK releases the QP's tracker
  records and the WQEs are fetched again after the backoff.
- Read responses streamed packet by packet through a 40 KB response buffer,
  for Reads of any length up to 2^31 bytes.
- 4,096-entry memory key table and a 1,024-entry non-blocking translation cache
  for 4 KB, 2 MB and 1 GB pages.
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
last five run outside CI. The test sequences of the top-level testbench are
compiled at -O0 (`dv/tb/nr_tb_build.mk`), because Verilator inlines them
into one function that GCC takes most of an hour to optimize. The top rule
passes `--output-groups 0` so that this split holds for any `JOBS`. A line
of `dv/tests/cases/suite.txt` may carry `limit=seconds` to raise the
wall-clock limit of one test above the default of 900 seconds.

## Measured results

The figures below were measured by the make target named in each row. A
target of the requirements that has not been measured is listed under Known
issues, never here.

| Figure | Result | Make target |
|---|---|---|
| Verilator `-Wall` and slang, shipped build and ASAP7 macro build | No warning | `make lint` |
| Yosys structural check of every module (reduced configuration) | No latch, loop, undriven or multiply driven net | `make elab` |
| Unit testbenches `nr_ctx`, `nr_rtx`, `nr_tmr`, `nr_rsp`, `nr_rdat`, `nr_rdat_reduced`, `nr_common`, `nr_common_asap7`, seeds 1 to 3 | Pass | `make test` |
| Top-level tests with random initial state, the running invariant checks and the packet check: `reset_idle`, `reset_first_cycle`, `reset_mid_traffic`, `send_basic`, `write_basic`, `send_imm`, `write_imm`, `send_write_sweep` (seeds 1 and 2), `psn_wrap_mid_message`, `write_unaligned_pages`, `backpressure`, `loss_random` (seeds 1 to 5, 7 and 8, with Reads and atomics), `retry_exhausted`, `remote_access_error`, `rnr_retry`, `rnr_infinite_modify_error`, `rnr_flush_in_flight`, `rnr_exhausted_in_flight`, `rnr_psn_wrap`, `dr23_rnr_duplicate_nak`, `dr23_rnr_sequence_nak`, `read_basic`, `read_response_error`, `atomics`, `atomic_dup_after_later`, `read_nak_mid_response`, `read_duplicates`, `dr24_read_reservation`, `dr24_read_posted`, `dr01_doorbell_during_grant`, `dr02_credit_wake_race`, `dr18_pinned_set`, `dr25_write_error_after_ack`, `rsp_write_error`, `ctx_fetch_error`, `ctx_writeback_error`, `cqe_write_error`, `cq_overrun`, `cq_arm_msix`, `signaling_mixed`, `modify_checks`, `qp_transitions`, `recv_sges`, `recv_too_small`, `destroy_reuse`, `evict_timer_read`, `packet_filters`, `sqd_drain`, `dereg_in_flight`, `dereg_during_walk` | Pass | `make test` |
| Sequence-error NAK to first retransmitted packet, PMTU 4096, 16 records acknowledged by the NAK, from the NAK's last beat on `s_axis_rx` to the first beat on `m_axis_tx` (target 200 cycles plus one 480-cycle host read) | 629 cycles, met | `make test TEST=perf_nak_restart` |
| rumur retry-protocol model with the RNR wait, 6,429,904 states (model not updated for the read-response progress rule added since) | No error | `make model` |
| rumur responder-pipeline model with ACKs that wait on write responses, 3,007,728 states | No error | `make model` |
| Proofs of FIFO, skid buffer, arbiter (unbounded), `nr_cq` (13 cycles), `nr_tmr` (20 cycles), `nr_mpt` (14 cycles, with `dereg_after_drain`) | Pass when each task is run alone; the `nr_tmr` and `nr_mpt` tasks were run alone after their latest changes | `make formal` |
| Line and branch coverage of the unit testbenches (38 of 88 RTL files) | 95.8 % lines, 95.4 % branches | `make coverage` |
| Two-engine simulation speed, `write_basic` | About 3,500 cycles a CPU second | `make test TEST=write_basic` |
| Whole CI run (`lint`, `elab`, unit and top builds, every test, with `cache_churn` the longest at about 25 minutes) on a host also running synthesis and other builds | 49 minutes | `.ci/run` |

Synthesis at the shipped configuration (ASAP7 slow corner, 2,500 ps clock,
before placement, RAMs mapped to the kit's macros) is run unit by unit with
`make synth` and `NR_SYNTH_TOPS` set to the unit. Area includes the macros.
The `nr_pkt` row is of the current RTL. The `nr_mpt` row was taken before the
DEREG_MR drain was added, the `nr_rsp` row before the placement error stop
and its split, and the `nr_cq`, `nr_cmd` and `nr_ctx` rows earlier still.

| Unit | Cells | Area (um2) | Macros | Worst setup slack (ps) | Failing endpoints |
|---|---|---|---|---|---|
| `nr_pkt` | 211,597 | 83,337.5 | 8 fakeram7_256x256, 9 fakeram7_2048x39 | +884.3 | 0 |
| `nr_mpt` | 138,922 | 67,031.2 | 16 fakeram7_256x256, 16 fakeregfile_128x64, 5 fakeregfile_32x46 | +526.6 | 0 |
| `nr_rsp` | 176,150 | 69,665.2 | 16 fakeram7_256x256, 5 fakeregfile_64x64 | +597.6 | 0 |
| `nr_cq` | 45,043 | 11,675 | not recorded | +1,009.2 | 0 |
| `nr_cmd` | not recorded | not recorded | not recorded | +1,255 | 0 |
| `nr_ctx` | not recorded | not recorded | not recorded | +739.6 | 0 |
| `nr_sched`, `nr_rdat` | ABC did not finish within the script's 60-minute limit on a host with a load average of 10 to 20 | | | | |
| `nr_rtx` | stopped in ABC after 40 minutes, on RTL that has since changed | | | | |
| `nr_tmr` | restructured to decoded head and flag access; its run had not finished technology mapping when this build was landed | | | | |
| `nr_req`, `nr_dma`, `nr_top` | not run | | | | |

## Known issues

Each line names an issue and its reason. Tests in `dv/tests/cases/known_issues.txt`
still run in `make test` and are reported as known failures; that file gives
the outcome seen and what is known of the cause of each.

Hangs and lost completions, with what is known of each cause:

- `loss_random` seed 6: a deadlock between `nr_rtx_place` and `nr_mpt` in engine a. `nr_rtx_place` takes a translation answer only after the SGE walk of the job has ended, but the walk of a long Read response job needs more translations than its four-entry queue and the `nr_mpt` output hold. `nr_mpt`'s shared cutter then waits for output credit and takes no request from any client, so gathers, placements and ACKs stop and engine a sends nothing after cycle 17,616. The fix is to take answers while the walk runs.
- `perf_write_4k`: a deadlock between `nr_rtx` and `nr_req`. `nr_rtx` holds every operation while its record allocation response queue is nearly full, although only allocations push into it, and `nr_req` stops taking responses while its gather lane is full. A loop waiting for room also closes the bypass for sent reports, so the transmit lanes fill and stop. A trial build that checks that room only for allocations completed the run (not a figure of this tree).
- `gather_read_error`, `page_table_error`, `lkey_error`, `wqe_read_error`, `key_checks`: the failed WR completes with its own status, but the WR behind it never gets WR_FLUSH_ERR. `nr_req` writes Error into its own slice row, so the internal QP-error job of `nr_cmd` reads the QP back as Error and ends without the modify, and `nr_rtx` and `nr_sched` never move to Error and flush.
- `perf_read_64k`: not a hang. The responder's `nr_rdat` takes a new Read only as fast as its fetch stage cuts the one before, so the receive path of engine b drops most Read requests at its descriptor queue. The requester's ACK timeout (8,192 cycles) is shorter than a Read's wait behind the other QPs, and one QP runs out of retries. With a 32,768-cycle timeout the same seed passes.
- `read_sweep`: a 1 MB Read at PMTU 256 takes longer than the ACK timeout, so it restarts at every timeout, and between runs of in-order responses the requester fails to take one response that is on the link. Where that response is lost is not found (the receive-side drops of `perf_read_64k` may explain it, not checked).
- `perf_small_writes`: at the shipped size (1,024 QPs) the run is not hung but reaches the 900-second wall-clock limit at about cycle 1.26 million, with engine a completing about one 64-byte Write every 1,100 cycles. With 64 QPs (plusargs, outside `make test`) every CQE arrived at 69.65 cycles per packet against 3, limited by `nr_req` taking WQE data about once in 70 cycles.
- `xlat_thrash`: after 169 requests no frame leaves either engine from cycle 453,699, and a QP ends in RETRY_EXC_ERR without a resend. The stalled stage is not found; the translation deadlock of `loss_random` seed 6 is the suspect, not confirmed.
- `cache_churn`: a request of one QP gets no answer from the peer, with no link faults, and the WR ends in RETRY_EXC_ERR (a WRITE_ONLY_IMM in one run, a Send in another). The dropping stage is not found.
- `rnr_record_starvation`: with 286 QP pairs looping on RNR NAKs, a CREATE_QP on engine a gets no result. The stalled stage is not found; the `nr_ctx` pipeline, which keeps commands behind RX descriptors, is the suspect.
- `path_migration`: engine a migrates when its retries run out and engine b raises its migration request, but engine b answers nothing on the new path and engine a's retry count does not start again after the migration. Neither cause is found.

Other failing tests: `read_depths` (the test counts an ACK-timeout resend
of Read 1, same PSN, as a second Read, so the check is at fault),
`static_rate_pacing` (3.24 bytes a cycle against 2.46: the scheduler limits
the rate between grant starts, and the test measures the last message, which
leaves at line rate inside one grant), `drr_sl_shares` (0.479 against 0.65 to
0.85: with one QP per SL each SL's list is empty while its QP holds its
grant, so each QP gets one grant in turn).

Design items not built:

- A duplicate Read inside a Read that is queued but not yet sending is run again in full after the original instead of restarting it in place. `nr_rdat` sends responses in pool order over all QPs, and takes a new Read only as fast as its fetch stage cuts the previous one (see `perf_read_64k`).
- `nr_req` keeps one record request per QP in flight, so one QP with many queued 64-byte Writes sends about one Write every 67 cycles (calculated in `doc/nr_req.rst`).
- DEREG_MR waits for the host accesses `nr_dma` accepted under the old epoch, but not for a piece that a client translated before the epoch change and issues after it.
- Translation answers are kept in request order per client across every slot, and `nr_mpt` cuts pieces for every client from one queue, so one client that stops taking answers stops translation for all.
- Read responses do not move the ACK timer, so a Read whose responses take longer than the ACK timeout restarts at every timeout.
- The flush done event (7) covers the records held at the move to Error. WRs that `nr_req` fetches in flush mode afterwards complete after the event.

Weaknesses found by reading or by the models:

- The scheduler charges a multi-SGE WQE only its first SGE's length, charges a refused grant also for the messages after the refused one, and keeps the grant start in 32 bits, which wraps after about 10.7 seconds.
- Every move to Error puts two events into `nr_cmd`'s 16-entry event queue.
- A command still waits behind any RX descriptor in the `nr_ctx` pipeline, so a stalled response path blocks MODIFY to Error. QUERY_QP of a QP whose doorbell is deferred reads the older producer index.
- The slices treat the AV attribute as loading the P_Key index and timeout too. `nr_cmd` supplies the current values for a MODIFY without those attributes.
- Atomics are issued one at a time on the host bus, about 500 cycles each, because all use one AXI ID.
- Around an RNR wait one fault can cost two retries (retry-protocol model). A fatal NAK during the RNR wait gives its status to the saved WR whatever PSN it names.
- Restart reads in `nr_dma` have four descriptors, so a go-back-N resend needing more host reads waits one host read per four. The `nr_dma` bus writer's block-table lookup has not been timed.
- The responder placement queue retires in order across QPs, so one QP's slow write response delays other QPs' ACKs.
- `nr_cq` error tags rely on CQE write responses returning in order. After a CQE write error the ring has a hole that software sees only through the CQ error event.
- The `nr_pkt` header build has no spare cycle at one packet every 3 cycles.
- The running retry check accepts a restart that begins at or below the last answered PSN as a drop by the requester, so a requester that restarts from too early a PSN would not be caught.

Targets and sign-off:

- None of the three throughput targets is met. Egress payload of Writes at PMTU 4096 over 64 QPs and 64-byte Writes over 1,024 QPs are unmeasured at the shipped sizes because `perf_write_4k` and `perf_small_writes` fail (above). Runs with the QP count lowered by plusargs, outside `make test` and on the tree before the last merges, gave 48.54 % of bus capacity for 12 QPs with two 64 KB Writes each (target 92 %) and 69.65 cycles per packet for 64-byte Writes over 64 QPs (target 3).
- Synthesis covers six units (table above) and none at its current RTL except `nr_pkt`. Layout (`make pnr`) and the gate-level check (`make gls`) have not been run.
- `make formal` as a whole did not pass when last run: on a host with a load average of about 15 the `nr_cq` tasks reached the script's 600-second limit per task. There are no proofs for `nr_dma`, `nr_ctx` or `nr_rtx`.
- Top-level coverage and the cover points have not been measured.
- Mutants: the table holds 28 rows, moved to their current lines; M14, M26 and M28 were redrawn on the lines that replaced theirs. The mutants have not been run against the current RTL. Coverage, formal and mutants are not run by CI.
- `make soak` has not been run to its end. A 400-message soak found the AXI atomic ID fault, since fixed; a later run was stopped after 18 minutes without a result.

Verification:

- The unit testbenches were written by the units' designers. The reference model and top-level tests were written from the specification alone. The running PD check can only require that an access lies in some area the driver registered, because the AXI port does not name the QP.
- `cache_churn` takes about 20 minutes of setup at about 100 cycles a command, so it runs with a one-hour limit.
- The AXI5 `AtomicCompare` data placement in `nr_dma` and in the host memory model follows the engineers' reading of the AXI5 rules, not a check against the specification text.
- The ASAP7 `fakeregfile` write mask is assumed active high.

Style:

- `nr_ctx.sv` has about 1,000 lines of logic, most of them instance port maps, and is past the split size. `nr_rtx` and `nr_req` use private packages beside `nr_pkg`.
