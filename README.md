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
  staging, SQE read slots and CQ slots are reserved at the grant.
- 1,024 commands in flight, with field checks (namespace, MDTS, LBA range,
  PSDT, PRP offsets) and routing of admin, fused and other commands, and of
  namespaces marked by firmware, to a firmware FIFO.
- PRP lists that chain at page ends, and SGL Data Block, Bit Bucket, Segment
  and Last Segment descriptors, fetched into a descriptor pool before a
  command reaches the back end.
- 256-bit host AXI4 master with 64 data reads reassembled by ID and 64 data
  writes, requests inside one 512-byte block, and dword-unaligned addresses
  on both sides.
- Back-end command, transfer and response channels with protocol checks, and
  firmware transfer, descriptor fetch and completion requests.
- Controller enable gated after a reset by a firmware tags-clear bit, disable
  drain, SQ and CQ deletion, and SQE fetch error halt and resume.
- Completion engine with per-CQ pending lists, CQ-full backpressure that
  holds only its own CQ and phase tags. A CQE is written only after every
  data write of its command is acknowledged, and MSI-X is requested only
  after the CQE write is acknowledged.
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
| `doc/` | Architecture, interface, verification, synthesis, design review, known issues |
| `model/` | Murphi models of the completion ordering |
| `formal/` | SymbiYosys proofs, and in `formal/mutants/` the equivalence proofs of waived mutants |
| `syn/` | OpenROAD flow configuration, SDC, timing and Liberty scripts |
| `scripts/` | Test, mutation and gate-level runners, layout check |

## Running

```
make lint elab formal mutants coverage   # the checks that CI runs
make test-one T='dma_c2h_throughput dma_h2c_throughput'
make coverage                        # line, branch and cover-point coverage
make acceptance JOBS=4               # 200,000 random commands in 16 jobs
make model                           # needs rumur
make synth                           # whole block, needs FLOW_HOME
make pnr                             # every unit, after make synth
make pnr SYN_TOP=hnv_irq_coalesce    # one unit
make gate SYN_TOP=hnv_irq_coalesce   # after make synth of the same unit
```

The checks need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys
and bitwuzla. `.ci/run` installs the tools that Debian packages and stops if
another is missing.

`make synth` synthesizes and times the whole block. The whole block is far
above the 40,000 cells past which the requirements allow a layout by unit, so
`make pnr` lays out each of the 16 units of `hnv_top` alone, from the same
configuration and SDC, and fails if any unit misses. Every unit is laid out
at full size except `hnv_queue_state`, `hnv_cpl_engine` and
`hnv_sq_arbiter`, which are laid out with 33 queues instead of 129 through
the wrappers of `syn/hnv_reduced.f` (`hnv_queue_state_reduced`,
`hnv_cpl_engine_reduced` and `hnv_sq_arbiter_reduced`). Their full-size
timing comes from `make synth` alone. Each unit must route every net with no
router DRC or antenna violation and no negative setup or hold slack at WC
and BC, and its routed netlist must pass its gate-level testbench. `make pnr`
then runs the top-level tests of `make gate SYN_TOP=hnv_top` on the netlist
of `make synth`. Units run side by side while their detail routes fit the
memory, and a detail route holds up to 21 GB, so on 8 cores and 24 GB a full
run takes several hours. `PNR_JOBS`, `PNR_CORES`, `PNR_ROUTE_CORES` and
`PNR_MEM_GB` set the runs at a time, the cores of each step and of detail
route, and the memory budget. `make pnr SYN_TOP=<unit>` or
`PNR_UNITS='<unit> ...'` lays out the units named and skips the whole-block
netlist.

## Measured results

The methods are in `doc/verification.rst` and `doc/synthesis.rst`, and open
items in `doc/known_issues.rst`. The simulation figures come from one
`.ci/run` on a clean clone of `d3cecbd`, whose RTL is that of this release,
and are printed by the coverage build that CI runs. That run passed all 257
tests, and it took 20 minutes with `JOBS=7` on the 8-core machine. Every
figure below that an earlier run on `8872675` also measured came out the
same. Since `38fe370` each model of the testbench draws from a random
stream of its own, so the same seeds now give other stimulus and other
figures. `make test` passed all 257 tests with those streams.

| Figure | Target | Result | Measured by | Commit |
| --- | --- | --- | --- | --- |
| QD1 4 KiB read, cycles added, worst of five seeds | at most 120 | 118 | `make coverage`, `top_latency_s1` to `_s5` | `d3cecbd` |
| Urgent SQE doorbell to fetch under full WRR load, urgent SQ's CQ with an unreserved slot, worst of five seeds | at most 256 cycles | 23 cycles | `make coverage`, `top_urgent_latency_s1` to `_s5` | `d3cecbd` |
| Same with the urgent SQ's CQ shared with loaded normal SQs, worst of three seeds | at most 256 cycles | 3,477 cycles, not met (see known issues) | `make coverage`, `top_urgent_shared_cq_s1` to `_s3` | `d3cecbd` |
| 4 KiB random reads, 64 queues at QD 32, back end 60 us, worst of three seeds | 3.0 M/s | 3.72 M/s | `make coverage`, `top_perf_reads_s1` to `_s3` | `d3cecbd` |
| 128 KiB sequential reads, host latency 1 us, worst of three seeds | 13.5 GB/s | 15.36 GB/s | `make coverage`, `top_perf_seq_read_s1` to `_s3` | `d3cecbd` |
| 128 KiB sequential writes, host latency 1 us, worst of three seeds | 13.5 GB/s | 15.32 GB/s | `make coverage`, `top_perf_seq_write_s1` to `_s3` | `d3cecbd` |
| Disable, last request start after the CC.EN = 0 B (`N_stop`) | at most 2 cycles | 1 cycle, worst of 43 tests with a disable | `make coverage` | `d3cecbd` |
| Disable, last response owed to last CSTS poll with RDY = 1 (`T_drain`) | at most 82 cycles | 62 cycles, `top_drain_worst` and its `_s2` and `_s3` seeds | `make coverage` | `d3cecbd` |
| Added wait of a 4 KiB Read behind a 1 MiB Read of 512-byte transfers | at most 420 cycles | 368 cycles | `make coverage`, `top_hol_blocking` | `d3cecbd` |
| CQ head doorbell to SQE fetch of the last SQ waiting for credit | at most 387 cycles | 21 cycles | `make coverage`, `top_credit_flag_last` | `d3cecbd` |
| Same with 128 CQs regaining credit together, worst SQ | at most 1,038 cycles | 529 cycles | `make coverage`, `top_credit_flag_late` | `d3cecbd` |
| SQE read start after a Delete SQ B (`N_delete`), and reads started (`K_delete`) | at most 7 cycles, 2 reads | 4 cycles, 2 reads | `make coverage`, `top_sq_stop_late_reads` | `d3cecbd` |
| SQE read start after a failed SQE read (`N_halt`), and reads started (`K_halt`) | at most 5 cycles, 2 reads | 5 cycles, 2 reads | `make coverage`, `top_sq_stop_late_reads` | `d3cecbd` |
| SQE reads of other SQs started from an admin or urgent SQ's tail doorbell to its own SQE read, where every condition of the rule holds | at most 4 | 4 in `top_strict_reads_ahead` (110 windows), 2 in the urgent windows of `top_urgent_latency_s1` to `_s5`, worst of five seeds | `make coverage`, `top_strict_reads_ahead`, `top_urgent_latency_s1` to `_s5` | `d3cecbd` |
| Last CQE AW of a halted CQ after its failed B, where every condition of the rule holds | at most 4 cycles | 3 cycles over 24 halts | `make coverage`, `top_cqe_error_last_aw` | `d3cecbd` |
| Back-end transfers of 4 to 100 bytes with data in PRP1, cycles per transfer | at most 4 | 4.00 | `make coverage`, `top_small_xfers_read` and `_write` | `d3cecbd` |
| RTL lines hit | 90 % | 99.7 % (4,135 of 4,147) | `make coverage` | `d3cecbd` |
| RTL branch arms hit | 90 % | 99.6 % (4,773 of 4,791) | `make coverage` | `d3cecbd` |
| Cover points of the test plan hit | all | 42 of 42 | `make coverage` | `d3cecbd` |
| Mutants killed | 30, at most two waived | 43 of 44 killed, m28 waived as proved equivalent | `make mutants` | `d3cecbd` |
| Acceptance, random commands with every check passing | 200,000 | 200,000 in 16 of 16 jobs | `make acceptance JOBS=4` | `cca15ab` |
| Whole-block setup slack | 0 or more | +104.1 ps WC, +657.5 ps BC | `make synth` | `559f9a7` |
| Unit layouts with every net routed, no DRC, no negative slack at WC and BC | every unit | 15 of 16 on the RTL that ships; `hnv_dma_c2h` misses BC hold by 19.0 ps (see Layout by unit and known issues) | `make pnr` by unit | per unit |
| Whole-block netlist from X, control outputs known after reset | pass | pass | `make gate SYN_TOP=hnv_top`, `tb_gate_top` | `b5fafe6` |
| Top-level tests on the whole-block netlist, each passing and ending on the cycle of the RTL | 10 of 10 | 10 of 10 | `make gate SYN_TOP=hnv_top` | netlist of `b5fafe6`, testbench of `38fe370` |

## Layout by unit

`make pnr` lays out each unit of `hnv_top` alone. "RTL of" is the last commit
that changed a file of the unit, and every row is on the RTL that ships. A
pass has every net routed, no router DRC or antenna violation and no negative
setup or hold slack at WC and BC with the extracted parasitics, and its
routed netlist passed the unit's gate-level testbench. Since `b5fafe6`, row
pieces under 10.8 um between macros are removed before placement. Rows marked
"before" were laid out earlier and not again. Of those, `hnv_desc_fetch` loses
row pieces to that rule, so its earlier layout is not the one `make pnr` now
makes, and no row piece of the others is that short.
Details are in `doc/synthesis.rst` (Sign-off by unit).

| Unit | RTL of | Layout on | Result | Setup, ps | Hold, ps |
| --- | --- | --- | --- | --- | --- |
| `hnv_recovery` | `42a5fad` | `81cfbd2`, before | pass | 922.7 | 34.4 |
| `hnv_host_port` | `c9854c9` | `81cfbd2`, before | pass | 529.0 | 38.1 |
| `hnv_regs` | `18ce4ec` | `83d4840`, before | pass | 399.5 | 36.9 |
| `hnv_dispatch` | `1a15e2c` | `8872675`, before | pass | 190.1 | 36.4 |
| `hnv_irq_coalesce` | `11daf78` | `81cfbd2`, before | pass | 368.7 | 20.8 |
| `hnv_cmd_parser` | `6bea80e` | `83d4840`, before | pass | 668.9 | 37.7 |
| `hnv_fw_queue` | `11daf78` | `b5fafe6` | pass | 354.1 | 11.1 |
| `hnv_seg_walk` | `0d49bd9` | `81cfbd2`, before | pass | 577.0 | 15.0 |
| `hnv_sq_fetch` | `7df652d` | `7df652d`, before | pass | 378.0 | 14.7 |
| `hnv_cpl_engine` | `f340da6` | `3c75f1f`, before | pass at 33 queues | 145.2 | 19.4 |
| `hnv_sq_arbiter` | `90d9cb8` | `3c75f1f`, before | pass at 33 queues | 107.8 | 30.1 |
| `hnv_dma_c2h` | `11daf78` | `b5fafe6` | routed with no DRC, BC hold fails (see known issues) | 87.2 | -19.0 |
| `hnv_dma_h2c` | `11daf78` | `b5fafe6` | pass | 135.0 | 6.9 |
| `hnv_queue_state` | `78a082b` | `56eda21`, before | pass at 33 queues | 266.8 | 23.2 |
| `hnv_desc_fetch` | `bfd89d2` | `559f9a7`, before | pass | 61.9 | 20.5 |
| `hnv_ctx_table` | `8c468db` | `b5fafe6` | pass | 61.4 | 31.1 |

## Not run

- A full `make pnr` in one run. The units marked "before" in Layout by unit
  were not laid out again, and only `hnv_ctx_table`, `hnv_dma_h2c` and
  `hnv_fw_queue` have passed every check of `scripts/check_pnr.py` as it now stands.
- A layout of `hnv_desc_fetch` with the row rule of `b5fafe6` (taken to
  global route only).
- Simulation with back-annotated delays.
- The acceptance run on the dispatcher RTL of `1a15e2c`, which holds its
  own transfer answers behind earlier transfers, and with the testbench's
  own random streams of `38fe370`. It ran on `cca15ab`, whose other RTL is
  that of the release.
