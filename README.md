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
  Atomic requests outstanding per QP each way.
- Go-back-N retransmission from any PSN inside a message, with ACK timeout and
  RNR backoff timer wheels for every QP.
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
| `dv/unit/` | Unit testbenches (`nr_ctx`, `nr_rtx`, `nr_tmr`, `nr_rsp`, common blocks) |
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
models, `make formal` the proofs, `make synth` and `make pnr` the physical
flow. These last four run outside CI.

## Measured results

The figures below were measured by the make target named in each row. A
target of the requirements that has not been measured is listed under Known
issues, never here.

| Figure | Result | Make target |
|---|---|---|
| Verilator `-Wall` and slang, shipped build and ASAP7 macro build | No warning | `make lint` |
| Yosys structural check of every module (reduced configuration) | No latch, loop, undriven or multiply driven net | `make elab` |
| Unit testbenches (`nr_ctx`, `nr_rtx`, `nr_tmr`, `nr_rsp`, `nr_rdat`, common blocks), seeds 1 to 3 | Pass | `make test` |
| Top-level tests passing with random initial state and the packet check: `send_basic`, `write_basic`, `send_imm`, `write_imm`, `psn_wrap_mid_message`, `write_unaligned_pages`, `retry_exhausted`, `remote_access_error`, `rnr_retry`, `rnr_infinite_modify_error`, `read_nak_mid_response`, `atomics`, `atomic_dup_after_later`, `dr01_doorbell_during_grant`, `reset_idle` | Pass | `make test` |
| Sequence-error NAK to first retransmitted packet, PMTU 4096 (target 200 cycles plus one 480-cycle host read) | 615 cycles | `make test TEST=perf_nak_restart` |
| rumur retry-protocol model, 4,000,358 states | No error | `make model` |
| rumur responder-pipeline model, 826,656 states | No error | `make model` |
| Proofs of FIFO, skid buffer, arbiter (unbounded), `nr_cq` (13 cycles), `nr_tmr` (20 cycles), `nr_mpt` (14 cycles) | Pass; the `nr_mpt` cover task fails | `make formal` |
| Line and branch coverage of the unit testbenches (35 of 75 RTL files) | 89.4 % lines, 94.4 % branches | `make coverage` |
| Worst setup slack at 400 MHz, slow corner, before placement: `nr_cmd`, `nr_ctx` | +1,255 ps, +739.6 ps | `make synth` with `NR_SYNTH_TOPS` set to the unit |

## Known issues

Each line names an issue and its reason. Tests in `dv/tests/cases/known_issues.txt`
still run in `make test` and are reported as known failures.

Failing tests, each with its reason in `dv/tests/cases/known_issues.txt`:

- `read_basic`: the 70,000-byte Read is now answered in full, but the requester writes no completion afterwards (cause on the requester side not found).
- `dr24_read_reservation`: all eight Reads complete, but the requester places bytes of one QP's response inside another QP's buffer (not analysed).
- `loss_random`: with random drops, duplicates and delays, the host memory of one engine differs from the model on seeds 1 and 2 (data corruption under loss, not analysed), and seed 3 trips the `nr_pkt` frame assertion below.
- `send_write_sweep`: seed 1 leaves 2,213 wrong bytes in host memory (not analysed), and seed 2 does not finish in time.
- `dr02_credit_wake_race`: its MODIFY_QP to RTS is refused with `BAD_MASK` (not analysed).
- `reset_first_cycle`: after engine A is reset alone, engine B's Write to it ends in `RETRY_EXC_ERR` (not analysed).
- `reset_mid_traffic`: after reset, `nr_cmd` takes AXI4-Lite write data one edge after the address, and the test expects both at the first edge.
- `backpressure`, `perf_write_4k`, `perf_small_writes`: do not finish within the wall-clock limit.

Design:

- A duplicate Read inside a Read that is queued but not yet sending is executed again in full after the original, instead of restarting it in place.
- `nr_rdat` sends responses in pool order over all QPs, so a Read whose translation misses holds up the responses of later Reads of other QPs.
- An RNR NAK keeps the QP's tracker records through every backoff, so QPs in endless RNR retry can hold the whole record pool (review case DR-20, not built).
- `DEREG_MR` waits for page walks under the key, but not for host accesses that other units issue with pieces translated before the command.
- `nr_rtx` returns a popped record to the pool before its SGE release walk has read the record's first-SGE pointer. With the pool nearly empty the record can be reallocated first (found by reading, not tested).
- `nr_rtx` pops one acknowledged record every 4 cycles, not one per cycle, so the NAK-to-retransmission budget of the stated case is expected to be missed by about 48 cycles (not measured at the top level).
- A send WR whose lkey check fails is completed through a flush record, so its CQE carries `WR_FLUSH_ERR` and wr_id 0 instead of `LOC_PROT_ERR`.
- Host error responses are ignored by `nr_ctx`, by `nr_rsp` payload writes and by `nr_req` WQE reads, and `LOC_QP_OP_ERR` is never written. `nr_cmd` does not report a failed ring clear or alternate-path write, does not check that a new QP's CQs exist, and drops `UEV_FLUSH_DONE`.
- `nr_req` keeps one record request per QP in flight, so 64-byte Writes with three WQEs queued per QP took 3.67 cycles per packet in its own bench (target 3). Not measured at the top level.
- `nr_pkt` drops `tvalid` inside a frame when a lane delivers payload more than 3 beats late, which an assertion reports (seen in `loss_random` seed 3).
- `nr_tmr` fires within one tick of the deadline only while the buckets of one step drain within a tick.
- `nr_ctx` keeps one pipeline for requests and responses, so a stalled response output also holds back requests.
- `nr_cq` drives `cq_cmd_ready` and `ev_msix_ready` high during reset. No transfer can happen, because both senders are in reset too.

Targets and sign-off:

- Two of the three performance targets have not been measured: `perf_write_4k` and `perf_small_writes` do not finish within the test's wall-clock limit. The NAK-to-retransmission figure takes the NAK's arrival as its send time plus the link latency.
- Synthesis finished for `nr_cmd` and `nr_ctx` only. The other ten units and the full-size `nr_top` have not been synthesized or timed. Layout (`make pnr`) has passed for no unit: `nr_cq` reached detailed routing and was stopped when the machine ran out of memory. The gate-level check (`make gls`) has not been run.
- Coverage was measured on the unit testbenches only (89.4 % of lines, under the 90 % target). Top-level coverage and the cover points have not been measured.
- `make formal` exits non-zero: the `nr_mpt` cover task never reaches an answer to a marked request, so `no_translation_after_dereg` is checked only in Verilator. There are no proofs for `nr_dma`, `nr_ctx` or `nr_rtx`.
- Mutants: 12 of the 30 rows are in CI and killed. The 18 rows of units without a testbench of their own wait for their top-level tests to pass, and row M17's line is gone from `nr_rdat_exec.sv`.
- Coverage, formal and mutants are not yet run by CI, because not every unit passes its top-level tests.

Verification:

- The unit testbenches of `nr_ctx`, `nr_rtx`, `nr_tmr`, `nr_rsp` and `nr_rdat` were written by the units' designers. The reference model and top-level tests were written from the specification alone.
- No tests exist yet for path migration, SQD and the drained event, CQ overrun, host error responses, eviction with a timer armed, `DEREG_MR` during a walk at the top level (`dereg_during_walk`) and RNR record starvation (`rnr_record_starvation`).
- The AXI5 `AtomicCompare` data placement in `nr_dma` and in the host memory model follows the engineers' reading of the AXI5 rules, not a check against the specification text.
- The ASAP7 `fakeregfile` write mask is assumed active high.

Style:

- `nr_ctx.sv` (about 700 lines of logic) and `nr_req_gather.sv` are past the split size. `nr_rtx` uses a private package `nr_rtx_pkg` beside `nr_pkg`.
