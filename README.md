# Hualalai-NVMe

Hualalai-NVMe is the NVMe I/O command and data path of a PCIe Gen5 x4 SSD
controller, written in SystemVerilog for one 480 MHz clock on ASAP7. It
fetches SQEs, runs Read, Write and Flush on I/O queues in hardware, moves the
data between host memory and the drive's data buffer, and completes commands
with a CQE and an MSI-X request. Admin commands and everything unusual go to
firmware, which completes them through the same path.

```
 AXI4-Lite --> regs, recovery --> queue state --> arbiter --> SQ fetch
                                                                 |
 firmware <-- routed FIFO <-- context table <-- parser <---------+
                                   |
 back end <--> dispatcher <-- descriptor prefetch
                   |
            segment walker --> DMA c2h, h2c <--> data buffer AXI4
                                     |
 host AXI4 <------------------- host port <-- completion engine --> MSI-X
```

## Features

- 128 I/O queue pairs plus the admin pair, up to 4,096 entries each, with
  doorbell value and queue checks reported to firmware.
- Round robin, or weighted round robin with strict admin and urgent classes
  and per-queue bursts, fetching up to eight SQEs per host read. Contexts,
  staging and SQE read slots are reserved at the grant.
- 1,024 commands in flight, with field checks (namespace, MDTS, LBA range,
  PSDT, PRP offsets) and routing of admin, fused and other commands, and of
  namespaces marked by firmware, to a firmware FIFO.
- PRP lists that chain at page ends, and SGL Data Block, Bit Bucket, Segment
  and Last Segment descriptors, prefetched into a descriptor pool before a
  command reaches the back end.
- 256-bit host AXI4 master with 64 data reads reassembled by ID and 64 data
  writes, requests inside one 512-byte block, dword-unaligned addresses on
  both sides.
- Back-end command, transfer and response channels with protocol checks, and
  firmware transfer, descriptor fetch and completion requests.
- Controller enable, gated after a reset by a firmware tags-clear bit,
  disable drain, SQ and CQ deletion, SQE fetch error halt and resume.
- Completion engine with per-CQ pending lists, CQ-full backpressure that
  holds only its own CQ, phase tags, CQE writes only after every data write
  of the command is acknowledged, and MSI-X only after the CQE write is
  acknowledged. CQ slots are reserved at the SQ grant.
- Per-vector interrupt coalescing with threshold, timer and disable.

The design is described in `doc/architecture.rst`, the ports and registers in
`doc/interface.rst`, and the register map for software in
`include/hnv_regs.h`.

## Layout

| Path | Contents |
| --- | --- |
| `rtl/` | RTL, file lists `hnv.f` and `hnv_common.f`, lint waivers |
| `rtl/common/` | FIFOs, RAM wrappers and their shape package, arbiter, register slice, slot pool |
| `dv/unit/` | Unit testbenches, each with `files.f` and `tests.txt` |
| `dv/top/` | Top-level testbench, behavioral models and reference model |
| `dv/gate/` | Gate-level tests of unit netlists and models of the RAM macros |
| `include/` | Register header for host and firmware software |
| `doc/` | Architecture, interface, verification, design review, known issues |
| `model/` | Murphi models of the completion ordering |
| `syn/` | OpenROAD flow configuration, SDC and the timing and Liberty scripts it uses |
| `scripts/` | Test, mutation and gate-level runners, layout check |
| `formal/` | SymbiYosys proofs |

## Running

```
make lint elab formal mutants coverage   # the checks that CI runs
make test-one T='dma_c2h_throughput dma_h2c_throughput'
make coverage              # line, branch and cover-point coverage of the make test suite
make acceptance JOBS=4     # 200,000 random commands in 16 jobs of fixed seed
make model                 # needs rumur
make synth                 # needs FLOW_HOME set to the OpenROAD flow scripts
make pnr SYN_TOP=hnv_irq_coalesce
make gate SYN_TOP=hnv_irq_coalesce   # after make synth of the same unit
```

`make synth` and `make pnr` take the whole design by default. `SYN_TOP`,
`SYN_F` and `SYN_PARAMS` select another block, file list or parameter set
from the same configuration and SDC. The whole block is far above 40,000
cells, so it is synthesized and timed whole, and laid out unit by unit at
full size (`SYN_TOP` set to a unit of `hnv_top`). `make gate` runs a unit's
netlist in Icarus against its test in `dv/gate`. `doc/synthesis.rst` gives
what was run.

## Verification

`make test` runs the unit testbenches in `dv/unit` and the top-level
testbench in `dv/top`, which has its own reference model and was written from
the specification. `make formal` proves the FIFOs, the arbiter, the context
update pipeline, the completion engine's pending lists, the tag allocator and
the descriptor pool's free chunks unbounded with SymbiYosys, and checks the
completion engine's CQE crediting to a bounded depth (`doc/formal.rst`).
`make mutants` runs the 30 drawn
faults of `dv/mutants.tsv`, and `make model` checks the completion protocol in
Murphi. `make coverage` and `make acceptance` run outside CI because of their
run time (see `doc/verification.rst`). Open items are listed in
`doc/known_issues.rst`.

## Measured results

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| QD1 4 KiB read, cycles added by the block, worst of five seeds | at most 120 | 119 (119 on each seed) | `make test`, `top_latency_s1` to `_s5` |
| Urgent SQE, doorbell to fetch, full WRR load, worst of five seeds | at most 256 cycles | 24 cycles (19 to 24) | `make test`, `top_urgent_latency_s1` to `_s5` |
| 4 KiB random reads, 64 queues at QD 32, back end 60 us | 3.0 M/s | 3.72 M/s | `make test`, `top_perf_reads` |
| 128 KiB sequential reads, host latency 1 us | 13.5 GB/s | 15.36 GB/s | `make test`, `top_perf_seq_read` |
| 128 KiB sequential writes, host latency 1 us | 13.5 GB/s | 15.32 GB/s | `make test`, `top_perf_seq_write` |
| Disable, last request start after the CC.EN = 0 B | at most 2 cycles (`N_stop`) | 0 cycles, worst of eight disable tests | `make test`, `top_disable`, its five port variants, `top_disable_full_cq`, `top_disable_routed_fifo` |
| Disable, last response owed to the last CSTS poll with RDY = 1 | at most 82 cycles (`T_drain`) | 21 cycles, worst of the same eight tests | `make test`, the same eight tests |
| 4 KiB Read behind a 1 MiB Read split into 512-byte transfers, added wait | at most 420 cycles | 368 cycles | `make test`, `top_hol_blocking` |
| Acceptance, random commands with every check passing | 200,000 | 200,000 in 16 of 16 jobs on `52efc84`, 53 minutes with 8 jobs at a time | `make acceptance JOBS=8` |
| RTL line coverage | 90 % | 99.7 % (3,989 of 4,003) on `772dcc9` | `make coverage` |
| RTL branch coverage | 90 % | 99.6 % (4,588 of 4,608 arms) on `772dcc9` | `make coverage` |
| Cover points of the test plan hit | all | 40 of 40 on `772dcc9` | `make coverage` |
| Synthesis setup slack, whole block | 0 or more | WC +305.7 ps, BC +615.3 ps on `703f70f` (537,124 cells), not repeated on the RTL that landed after it | `make synth` (see `doc/synthesis.rst`) |
| Unit layouts at full size with every net routed, no DRC, no negative setup or hold slack at WC and BC | every unit | 6 of 16 units pass on their current RTL (`hnv_recovery` and `hnv_host_port` on `703f70f`, `hnv_regs` on `2605c8a`, `hnv_seg_walk` and `hnv_dispatch` on `2c8793c`, `hnv_irq_coalesce` on `ae3ce7b`), and `hnv_fw_queue` passes on `703f70f`, before its event port gained the firmware bit; the others not finished | `make pnr SYN_TOP=<unit>` (see `doc/synthesis.rst`) |
| Netlist of the laid-out configuration started from X: control outputs known after reset, and one top-level test passing | one top-level test | routed `hnv_recovery`, `hnv_host_port`, `hnv_regs`, `hnv_seg_walk`, `hnv_dispatch`, `hnv_irq_coalesce` pass; synthesized `hnv_fw_queue` passes their unit gate tests, ending on the same cycle as the RTL; no top-level test has run on a netlist | `make gate` (see `doc/synthesis.rst`) |


The `make test` figures come from one `.ci/run` on a clean clone of
`772dcc9` (159 tests passed). The definitions of the top-level figures are in
`doc/verification.rst`. DMA
throughput in data beats per cycle on the 256-bit path, from the unit
testbenches:

| Figure | Result | Measured by |
| --- | --- | --- |
| Device to host, aligned, zero-latency memories | 1.000 | `make test`, `dma_c2h_throughput` |
| Host to device, aligned, zero-latency memories | 1.000 | `make test`, `dma_h2c_throughput` |
| Device to host, random dword offsets | 0.948 | `make test`, `dma_c2h_throughput_offset` |
| Host to device, random dword offsets | 0.993 | `make test`, `dma_h2c_throughput_offset` |
| Device to host, 128 KiB transfers, host B after 1 us | 1.000 | `make test`, `dma_c2h_latency` |
| Host to device, 128 KiB transfers, host R after 1 us | 0.984 | `make test`, `dma_h2c_latency` |
