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
- SL-weighted deficit round robin, static-rate pacing, and up to 16 Read and
  Atomic requests outstanding per QP each way (the top-level tests of pacing,
  SL shares and the Read limit fail today, see Known issues).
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
into one function that GCC takes most of an hour to optimize.

## Measured results

The figures below were measured by the make target named in each row. A
target of the requirements that has not been measured is listed under Known
issues, never here.

| Figure | Result | Make target |
|---|---|---|
| Verilator `-Wall` and slang, shipped build and ASAP7 macro build | No warning | `make lint` |
| Yosys structural check of every module (reduced configuration) | No latch, loop, undriven or multiply driven net | `make elab` |
| Unit testbenches `nr_ctx`, `nr_rtx`, `nr_tmr`, `nr_rsp`, `nr_rdat`, `nr_rdat_reduced`, `nr_common`, `nr_common_asap7`, seeds 1 to 3 | Pass | `make test` |
| Top-level tests with random initial state, the running invariant checks and the packet check: `reset_idle`, `reset_first_cycle`, `reset_mid_traffic`, `send_basic`, `write_basic`, `send_imm`, `write_imm`, `send_write_sweep` (seeds 1 and 2), `psn_wrap_mid_message`, `write_unaligned_pages`, `backpressure`, `loss_random` (seeds 1, 2 and 4 to 8, with Reads and atomics), `retry_exhausted`, `remote_access_error`, `rnr_retry`, `rnr_infinite_modify_error`, `rnr_flush_in_flight`, `rnr_exhausted_in_flight`, `rnr_psn_wrap`, `dr23_rnr_duplicate_nak`, `dr23_rnr_sequence_nak`, `atomics`, `atomic_dup_after_later`, `read_nak_mid_response`, `read_duplicates`, `dr24_read_reservation`, `dr24_read_posted`, `dr01_doorbell_during_grant`, `dr02_credit_wake_race`, `dr25_write_error_after_ack`, `rsp_write_error`, `ctx_writeback_error`, `cqe_write_error`, `cq_overrun`, `cq_arm_msix`, `signaling_mixed`, `modify_checks`, `recv_sges`, `dereg_in_flight` | Pass | `make test` |
| Sequence-error NAK to first retransmitted packet, PMTU 4096, 16 records acknowledged by the NAK, from the NAK's last beat on `s_axis_rx` to the first beat on `m_axis_tx` (target 200 cycles plus one 480-cycle host read) | 629 cycles, met | `make test TEST=perf_nak_restart` |
| rumur retry-protocol model with the RNR wait, 6,429,904 states | No error | `make model` |
| rumur responder-pipeline model with ACKs that wait on write responses, 3,007,728 states | No error | `make model` |
| Proofs of FIFO, skid buffer, arbiter (unbounded), `nr_cq` (13 cycles), `nr_tmr` (20 cycles), `nr_mpt` (14 cycles) | Pass; the `nr_cq` and `nr_mpt` tasks were run again alone after their latest changes | `make formal` |
| Line and branch coverage of the unit testbenches (35 of 75 RTL files), measured before the changes listed in this file | 89.4 % lines, 94.4 % branches | `make coverage` |
| Two-engine simulation speed, `write_basic` on an idle host | About 3,400 cycles a second | `make test TEST=write_basic` |
| Whole CI run (`lint`, `elab`, unit and top builds, every test) on a 2-core host | 11 to 16 minutes | `.ci/run` |

Synthesis at the shipped configuration (ASAP7 slow corner, 2,500 ps clock,
before placement, RAMs mapped to the kit's macros) is run unit by unit with
`make synth` and `NR_SYNTH_TOPS` set to the unit. The `nr_cq` and `nr_sched`
rows were taken on the RTL before the latest changes to those units, and the
`nr_cmd` and `nr_ctx` rows earlier still.

| Unit | Cells | Area (um2) | Worst setup slack (ps) | Failing endpoints |
|---|---|---|---|---|
| `nr_cmd` | not recorded | not recorded | +1,255 | 0 |
| `nr_ctx` | not recorded | not recorded | +739.6 | 0 |
| `nr_cq` | 45,043 | 11,675 | +1,009.2 | 0 |
| `nr_sched` | 98,843 | 34,470 | -454.5 | 3,585 |
| `nr_tmr` | ABC did not finish within 60 minutes | | | |
| Other seven units and `nr_top` | not run | | | |

## Known issues

Each line names an issue and its reason. Tests in `dv/tests/cases/known_issues.txt`
still run in `make test` and are reported as known failures; that file gives
the outcome seen for each.

Hangs and wrong data, with what is known of each cause:

- `perf_write_4k`: with 25 or more QPs each writing 64 KB at PMTU 4096 the requester stops after six packets of its first QP, while 1, 4, 12 and 24 QPs complete. The probable cause, from reading `nr_dma_rob` and not confirmed by a trace, is that the reorder buffer frees its main region in allocation order across clients, so the WQE reads of every granted QP hold space that the gather needs while their consumer waits on the gather.
- `perf_small_writes`: after the warm-up round of 1,024 QPs engine A sends no more Writes (1,018 CQEs still owed). The stalled stage is not found.
- `read_basic`, `perf_read_64k`: the responder answers the 70,000-byte Read in full, but the requester neither completes the WR nor retransmits. The stalled stage on the requester side is not found.
- `gather_read_error`, `page_table_error`, `lkey_error`: a WR whose gather, page-table read or lkey check fails never completes, and neither does the WR behind it, because the gather error outcome is not built in `nr_req` and `nr_rtx`.
- `evict_timer_read`: a command gets no result while both cache sets are filled during an outstanding Read (not analysed, see the `nr_ctx` wait cycle below).
- `rnr_record_starvation`: `nr_req_lanes` changes a sent report while `nr_rtx` stalls it (assertion `sent_stable`), with 1,024 QPs in RNR wait.
- `recv_too_small`: engine B's memory differs from the model in 100 bytes after a receive buffer too small for the Send (not analysed).
- Possible hang, found by reading: `nr_ctx` keeps one pipeline for requests, responses and context commands, and `nr_rtx` and `nr_rsp` stop taking descriptors while their event queues toward `nr_cmd` are nearly full. With about 13 unit events outstanding, `nr_cmd` waits on a context command that waits behind a descriptor that waits on `nr_rtx` or `nr_rsp`, which wait on `nr_cmd` (`doc/nr_ctx.rst`, section 5.1). Not fixed and not reproduced.

Other failing tests, each with its seen outcome in the known-issue file:
`read_sweep` and `loss_random` seed 3 (RETRY_EXC_ERR one restart away from
the count the running retry check expects), `read_depths` (a second Read
leaves at max_rd_atomic 1), `read_response_error`, `ctx_fetch_error`,
`wqe_read_error`, `key_checks`, `destroy_reuse`, `path_migration`,
`packet_filters`, `dr18_pinned_set`, `static_rate_pacing`, `drr_sl_shares`,
`sqd_drain`.

Design items not built:

- Review case DR-26: `nr_ctx` ignores host error responses on context reads and writebacks. The outcomes are specified in `doc/interface.rst` but not built, so no device-fatal event (8) is ever raised.
- `DEREG_MR` waits for page walks under the key, but not for host accesses that other units issue with pieces translated before the command (the per-epoch count in `nr_dma` is not built).
- `nr_rtx` completes the error records that `nr_req` writes for WQE read errors as `WR_FLUSH_ERR` with wr_id 0 and raises no QP error.
- A duplicate Read inside a Read that is queued but not yet sending is run again in full after the original instead of restarting it in place.
- `nr_rdat` sends responses in pool order over all QPs, so a Read whose translation misses holds up later Reads of other QPs. At PMTU 256 its 64 packet records limit Read data in flight to 16 KB.
- `nr_req` keeps one record request per QP in flight, so one QP with many queued 64-byte Writes is not expected to reach one packet every 3 cycles.
- No unit raises `UEV_FLUSH_DONE`, so the flush done event (7) is never seen.

Weaknesses found by reading or by the models:

- Translation answers are kept in request order per client across every slot (only responder placement matches answers by tag), which fixed a payload swap between QPs under loss. One gather miss therefore holds back the gathers of every QP until its walk returns, which may cost the 64-byte Write target. The architecture's section on keys states order per client and slot.
- A client of `nr_mpt` that stops taking answers blocks the shared cutter for every client, and with it responder placement and ACKs.
- Around an RNR wait one fault can cost two retries, because the wait drops responses of requests that a duplicate let through (retry-protocol model).
- A fatal NAK during the RNR wait gives its status to the saved WR whatever PSN it names. A rewind that reaches `nr_req` after an Error flush started from the old index could complete later WRs first (narrow race, untested).
- The flush after an RNR rewind reads the WQEs again from host memory, one host read per WQE for strides above 64 bytes.
- Restart reads in `nr_dma` have four descriptors, so a go-back-N resend needing more host reads waits one host read per four.
- The `nr_tmr` lateness bound under full buckets assumes a ready consumer, and `nr_rtx` takes expiries at about one every 3 cycles.
- The responder placement queue retires in order across QPs, so one QP's slow write response delays other QPs' ACKs. With ACKs waiting on write responses about 487 of 1,024 tracker records are in use at the 64-byte Write target (calculated, not measured).
- `nr_cq` error tags rely on CQE write responses returning in order. After a CQE write error the ring has a hole that software sees only through the CQ error event.
- The `nr_pkt` header build has no spare cycle at one packet every 3 cycles.
- Interface specification and architecture disagree on whether a CQ overrun moves the affected QPs to Error.

Targets and sign-off:

- Two of the three performance targets are unmeasured because their tests hang (above): egress payload of Writes at PMTU 4096 over 64 QPs, and 64-byte Writes over 1,024 QPs.
- Synthesis covers four units (table above). `nr_sched` misses 400 MHz by 454.5 ps on a path from `grant_ready` to the DRR phase flops, 1,053 ps of it on one net of fanout 36 that is unbuffered before placement. `nr_tmr` did not finish technology mapping within 60 minutes. The other seven units and the full-size `nr_top` have not been synthesized or timed, layout (`make pnr`) has passed for no unit, and the gate-level check (`make gls`) has not been run.
- `make formal` exits non-zero: the Verilator run of the `nr_tmr` harness stops on the unit's own `walk_not_early` assertion. The proofs pass when each task is run alone. There are no proofs for `nr_dma`, `nr_ctx` or `nr_rtx`.
- Coverage was measured on the unit testbenches only and before the changes above. Top-level coverage and the cover points have not been measured.
- Mutants: the table holds 28 rows, because the lines of M02 and M17 are gone, and no rows have been drawn to replace them. 12 rows were killed at their last run; the others wait for their tests and have not been run against the current RTL. Coverage, formal and mutants are not run by CI.
- `make soak` has not been run to its end.

Verification:

- The unit testbenches were written by the units' designers. The reference model and top-level tests were written from the specification alone. The running PD check can only require that an access lies in some area the driver registered, because the AXI port does not name the QP.
- The AXI5 `AtomicCompare` data placement in `nr_dma` and in the host memory model follows the engineers' reading of the AXI5 rules, not a check against the specification text.
- The ASAP7 `fakeregfile` write mask is assumed active high.

Style:

- `nr_ctx.sv`, `nr_sched.sv` (727 lines of logic), `nr_rtx.sv` (784), `nr_tmr.sv` (703) and `nr_req_pipe.sv` (643) are past the split size. `nr_rtx` and `nr_req` use private packages beside `nr_pkg`.
