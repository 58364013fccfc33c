Verification
============

The top-level bench drives ``hnv_top`` only through its ports. Behavioral
models sit on every port, one transaction-level reference model predicts every
CQE and the data that must end up in host memory and on the media, and
checkers compare what the ports show against it. The bench and its model were
written from the requirements, the architecture and ``doc/interface.rst``,
without reading the RTL. Where the bench and the RTL disagree, the
specification decides which one is fixed.

The bench is ``tb_top`` in ``dv/top``. It runs on Verilator with assertions on
and random initial state, and every test prints ``TEST PASSED`` or
``TEST FAILED``. Unit benches live in ``dv/unit`` and are not covered here.

Structure
---------

Bus-level models are modules clocked with the block. The host driver, the
firmware model and the tests are methods of one class, ``hnv_env``, which
reaches the register port and the reset through a virtual interface. The
reference model is a class of static methods, ``hnv_ref_model``, that the
environment extends. All models share one package, ``hnv_tb_pkg``, that holds
the sparse memories, the queue models, the commands in flight and the knobs.

Memories are sparse arrays of 32-byte lines. A line that was never written
reads as a hash of its address, so unwritten host memory, data buffer and
media all have known and distinct contents. The back end's media and the
media that the reference model expects share one hash, so they agree on every
LBA that nobody wrote.

.. table::

   ========================  ===================================================================
   File                      Contents
   ========================  ===================================================================
   ``tb_top.sv``             Clock, the block, the models, the cycle limit and the test start
   ``hnv_tb_pkg.sv``         Memories, knobs, queue and command records, error reporting
   ``hnv_ref_model.sv``      Command builder, status prediction, CQE and data checks
   ``hnv_tb_env.sv``         Environment class: reset, processes, stall watchdog, test end
   ``hnv_tb_host.svh``       Register master, doorbells, host driver and CQE consumer
   ``hnv_tb_fw.svh``         Firmware model
   ``hnv_tb_tests.svh``      Tests
   ``hnv_tb_tests_*.svh``    Recovery, firmware and acceptance tests, one file each
   ``hnv_host_mem.sv``       Host memory and the checks that need the host address map
   ``hnv_buf_mem.sv``        Data buffer
   ``hnv_backend_model.sv``  Flash back end and media
   ``hnv_msix_sink.sv``      MSI-X sink and the interrupt ordering check
   ``hnv_tb_checks.sv``      Handshake, reset and disable checks on every port
   ``hnv_tb_if.sv``          Interface to the register port and reset
   ========================  ===================================================================

Models on the ports
-------------------

.. table::

   ===============  ==========================================================================
   Port             Model
   ===============  ==========================================================================
   Register target  One AXI4-Lite master shared by the host driver and the firmware model
                    through a semaphore, with random B and R ready
   Host memory      AXI4 slave. Read data and write responses come after a latency drawn per
                    burst (up to 960 cycles, 2 us), in order per ID and in any order across
                    IDs when reordering is on. R beats of different IDs may interleave. W
                    beats may be taken ahead of their AW. AR, AW and W ready follow a
                    probability. SLVERR or DECERR is returned for bursts that touch an
                    injected address range.
   Data buffer      AXI4 slave with its own latencies, backpressure and error ranges
   MSI-X            Ready with a probability
   Back end         Takes command requests, issues transfer requests of random length in
                    offset order with several open per tag, fills the buffer from its
                    media before a Read transfer, and writes a Write's data to the media at
                    its command response when every transfer succeeded. Commands complete in
                    random order after a latency. While ``abort_all`` is high it starts no
                    transfer and answers every command it holds. On request it offers one
                    transfer request that breaks a stated rule, which must be answered as
                    aborted, and it can log the offer and response cycle of every transfer.
   Firmware         Serves ``fw_irq_o``. It loads the namespace table, sets tags clear after
                    reset, creates and deletes queues for the admin commands it pops from the
                    routed-command FIFO, completes other routed commands with a fixed policy,
                    records every event, and acknowledges the drain after a disable once the
                    back end holds no command. A test may hand it a plan for one routed
                    command: the status and DW0 to complete with, a descriptor fetch and its
                    expected answer, and transfers with their expected status, some of them
                    sent before the fetch. Data for the host is copied into a buffer range of
                    its own from the expected media, and data from the host is copied from the
                    buffer into the media, so the usual CQE and media checks cover it.
   ===============  ==========================================================================

The host driver builds every queue through the admin queue: it enables the
controller with AQA, ASQ and ACQ, then submits Create I/O CQ and Create I/O SQ
commands that the firmware model serves. It writes SQEs into host memory,
rings SQ tail doorbells (one per SQE or in batches), finds CQEs by their phase
tag, frees SQ slots from SQHD as a host does, and writes the CQ head doorbell
after each batch it consumes.

Reference model
---------------

The builder makes each command: its SQE, its PRP list or SGL in host memory
and the ownership of every host page it uses. The model then predicts:

* the route (hardware, firmware or an immediate error), from SQID, FUSE,
  opcode and NSID,
* the status, from the parser checks in their order of priority, then the
  descriptor checks, then the injected errors (host data error or descriptor
  read error gives Data Transfer Error, a buffer error gives Internal Error, a
  back-end status is copied),
* DW0 (as the firmware model writes it for routed commands, 0 otherwise),
* whether the command reaches the back end and whether data moves,
* the data: for a successful Read, host memory over every data segment must
  equal the expected media when the CQE arrives. A successful Write copies
  the host data into the expected media at its CQE.

SQHD cannot be predicted exactly, because the head moves when SQE data
arrives. The model counts SQEs placed in each SQ and requires SQHD, read as a
count, to lie past the command's own slot and the last reported head and no
further than the tail the block has been given.

At the end of a test the expected media and the back end's media must agree
on every line that either has written. Writes cut off by a reset or a
disable leave the expected media equal to the back end's.

Checks
------

Every check below fails the test at once with a line that names the command.

* Exactly one CQE per command: a CQE for no command in flight, a second CQE,
  and a command without CQE at the end all fail.
* A CQE comes after its data: every data write of the command must have its B
  before the CQE's AW, and a Read's data must be complete in host memory. For
  a command that reached the back end, the CQE's AW must also follow a
  back-end command response of that command, so a Write is complete on the
  media before its CQE. Commands with equal back-end fields are told apart
  only by count, and each CQE takes the oldest response of its key.
* An MSI-X comes after a CQE: each request needs the B (OKAY) of a CQE of an
  interrupt-enabled CQ of that vector, from an earlier cycle and not yet
  covered. The block counts a B a few cycles after it arrives, so a request
  covers for certain only credits older than 64 cycles. A younger one may
  justify one more request, by threshold or by timer, until a later request
  has surely covered it.
* Coalescing: a request that covers no more than THR credits of a vector with
  coalescing on (CD clear, TIME not 0, vector not 0) must come at least
  (TIME - 1) x 48,000 cycles after the timer could start, because the first
  timer unit may be short. The timer starts at the first credit after the
  previous request, so we count from the B of the oldest credit not yet
  covered, or from the previous request while a credit that it may not have
  covered is held. After a FwVectorCtrl write the looser of the old and new
  settings holds until the next request.
* No CQE without its interrupt: a credited CQE that no request covered by the
  end fails.
* CQ slots: a CQE must go to the slot after the previous one, with the phase
  of that pass, into a slot freed by a head doorbell taken before its AW.
* SQE reads start at the next unfetched slot, take at most eight SQEs, stay
  inside the queue and the page, and never go past the tail doorbell.
* Host data reads and writes touch only pages of a command in flight that has
  reached the back end, writes only the bytes of its segments, and never
  another command's pages or list pages. Descriptor reads touch only list and
  segment pages of a command being fetched.
* Protocol on the host port: AxSIZE 5, INCR, AxCACHE and AxPROT 0, at most 16
  beats, no 4 KiB crossing, data requests inside one 512-byte block, descriptor
  reads qword aligned and ending by the next 512-byte boundary, IDs in range,
  a data ID reused only after its last beat or its B, WLAST on the last beat
  and no strobe below the start address.
* Protocol on the buffer port: bursts of at most 17 beats that do not cross
  4 KiB, at most eight reads and 16 writes outstanding, reads and writes only
  inside an open transfer's buffer range.
* Transfer order: the back end frees the buffer of a tag's oldest open
  transfer at each transfer response, because the response names no offset. A
  buffer read that finishes after its transfer's buffer was freed fails.
* Valid held with a stable payload until ready, on every channel the block
  drives (concurrent assertions).
* Reset: every ready and valid output is low while ``rst_ni`` is low.
* Disable: no request valid rises more than 64 cycles after the B of the
  CC.EN = 0 write. The disable tests also check the cycles seen against
  ``N_stop`` and print both.
* Back end: every command request matches a fetched command with the same
  opcode, NSID, SLBA and NLB, with FUA and the LBA size of its namespace. A
  Flush is matched by the SQE dwords 10 and 11 that it carries. Two commands
  in flight can have equal fields (for example Reads of one block from two
  SQs), and the block can send them in either order. A request therefore takes
  the first waiting command of its key, preferring one with the same FUA. A
  command that completes while still waiting had its request matched to a
  twin, and that twin then waits in its place for its own request.
* A cycle limit and a stall watchdog (no completion for 400,000 cycles while
  commands are open) end a hung test with a dump of every queue.

Measurements
------------

.. table::

   =========================  ==================================================================
   Metric line                Definition
   =========================  ==================================================================
   ``qd1_read_cycles``        QD1 4 KiB Read: cycles from the cycle in which both AW and W of
                              the SQ tail doorbell are taken to the MSI-X handshake, less the
                              128 beats on host W, with host memory, data buffer and back end
                              answering in the next cycle at full rate. Worst of eight reads
                              at idle after a warm-up read, printed with its seed index. The
                              figure reported is the worst of ``top_latency_s1`` to ``_s5``.
                              Target at most 120.
   ``disable_stop_cycles``    Cycles from the B of the CC.EN = 0 write to the last request
                              start at the host, buffer, back-end command or MSI-X port,
                              with the number of host reads and writes that started after
                              ``N_stop``.
   ``disable_drain_cycles``   Cycles from the last response owed (host R or B, buffer R or B,
                              back-end command response, MSI-X handshake, B of the firmware
                              drain acknowledge) to the AR handshake of the last CSTS poll
                              that returned RDY = 1. CSTS is polled back to back. Checked
                              against ``T_drain``.
   =========================  ==================================================================

Throughput and share figures are taken over a window in steady state.

.. table::

   ================================  ============================================================
   Metric line                       Definition
   ================================  ============================================================
   ``urgent_fetch_cycles``           Urgent SQE in WRR mode: cycles from its doorbell handshake
                                     to the AR handshake of its SQE read, with queues 1 to 127
                                     at depth 24 with Flushes that the back end holds for
                                     20,000 cycles, and one urgent Read at a time. The eight
                                     measurements start once the fetched normal commands hold
                                     the 1,000 normal contexts, less at most one read of eight.
                                     Worst of eight, printed with its seed index. The figure
                                     reported is the worst of ``top_urgent_latency_s1`` to
                                     ``_s5``. Target at most 256.
   ``read_4k_mcmds_per_s``           4 KiB random Reads, 64 queues at depth 32, back end 60 us,
                                     host latency up to 2 us, counted when the host consumes
                                     the CQE, over 60,000 cycles after 40,000 of warm-up.
                                     Target at least 3.0.
   ``wrr_all_busy``,                 SQE reads and SQEs per class over 150,000 cycles in which
   ``wrr_medium_empty``,             every host read is answered after 1,000 cycles, so the
   ``rr_shares``                     eight SQE reads in flight are the only limit and no read is
                                     cut. Each class must get N x (W + 1) / P of the N reads with
                                     an error below W + 1, and SQEs equal to its reads times
                                     2^burst, as the SQ arbitration shares state.
   ``wrr_strict``                    Doorbell-to-fetch cycles of an urgent and an admin SQE rung
                                     under that load, and the reads of the loaded classes that
                                     come first, at most the three grants already picked.
   ``hol_wait_cycles``               W_hol of every 4 KiB Read transfer offered during a 1 MiB
                                     Read of 512-byte transfers: offer to transfer response at
                                     the back-end port, less the largest such time at idle.
                                     Bound 16 x 16 + 148 + 16 = 420 cycles, from the transfer
                                     service section of the interface.
   ``arb_burst``                     SQEs and SQE reads of one burst case, which must equal the
                                     SQEs posted and the reads that the burst, the posted count
                                     and the page end give.
   ``coalesce_msix``,                MSI-X requests per vector at the end. After every CQE the
   ``shared_vector_msix``            count must equal the model's prediction from THR, TIME and
                                     CD, and a timer request must come between (TIME - 1) and
                                     TIME units, plus 64 cycles, after the first CQE B that
                                     follows the previous request.
   ``seq_read_gbytes_per_s``,        128 KiB sequential Reads, and separately Writes, on four
   ``seq_write_gbytes_per_s``        queues at depth 4, host latency 1 us, 16 KiB transfers.
                                     Data bytes moved at the host port (W strobes for Reads, R
                                     beats for Writes) over 60,000 cycles after 30,000 of
                                     warm-up. Target at least 13.5.
   ================================  ============================================================

Tests
-----

Each test is a ``+TEST`` name of ``tb_top``. The runner gives every entry of
``dv/top/tests.txt`` its own seed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it does
   * - qd1_read
     - Admin queue, one I/O pair, one 4 KiB Read
   * - qd1_write
     - 4 KiB Write and the Read of the same LBA
   * - qd1_flush
     - Flush on two namespaces
   * - qd1
     - The three above and 512-byte LBAs
   * - prp_two_pages
     - PRP1 at an offset with exactly two pages, for 4 KiB and 512-byte LBAs
   * - prp_list_chain
     - PRP lists whose last entry chains at the page end, one that fills its
       page exactly, a 1 MiB list that chains once, and chained list pages that
       start at an offset
   * - xfer_1mib_4k
     - 1 MiB Write and Read with 4 KiB LBAs, whole and split transfers
   * - xfer_1mib_512
     - The same with 512-byte LBAs
   * - prp1_offsets
     - Reads and Writes with PRP1 at every dword offset of a page
   * - doorbell_wrap
     - SQs of 8 and 5 entries and CQs of 4 and 3, wrapping many times
   * - doorbell_invalid
     - Tail and head values at or above the size, a head past the issued tail,
       an overrun of the head, doorbells of queues that do not exist, and
       doorbells while disabled
   * - parser_errors
     - Every parser status, their priority, the PRP offset checks and the
       routed commands
   * - host_errors
     - SLVERR and DECERR on host data, buffer errors, back-end status and
       descriptor read errors, each followed by a good command
   * - sgl
     - SGL data blocks, segments, last segments and bit buckets
   * - sgl_count
     - 256 Data Blocks and 256 segments pass, 257 of either end with Invalid
       Number of SGL Descriptors on a Read and a Write, and 257 Data Blocks on
       a firmware descriptor fetch give EvtFetchError with that status
   * - sgl_lengths
     - Data Blocks and a Bit Bucket far longer than the data, lengths that add
       up past 32 bits, and subtype 1 on a Last Segment in the SQE, on a
       Segment inside a segment and on a Data Block, which end with SGL
       Descriptor Type Invalid
   * - cq_full
     - 32 SQs feed one 64-entry CQ that the host stops draining, 1,024 commands
   * - random_one
     - Mixed Read, Write and Flush on one queue with random sizes, offsets,
       SGLs and errors, reordering host, backpressure on every port
   * - random_many
     - The same on 4 to 16 queues that partly share CQs, RR or WRR
   * - acceptance
     - The acceptance mix (see below), 2,000 commands in ``make test``
   * - reset_only
     - Reset after bring-up, register values after reset, bring-up again
   * - reset_first_cycle
     - Register accesses and a back-end transfer request offered through reset
       and in the first cycle after it. The request must raise EvtDescNotReady
       and no EvtBackendBreach
   * - reset_mid_traffic
     - Reset in the middle of random traffic, then bring-up and traffic
   * - disable
     - Disable with 64 host reads open, host writes owing W beats, open
       transfers, CQE writes in flight, three routed commands queued and a full
       CQ with more SQEs posted behind it. Checks ``N_stop`` and ``T_drain``,
       EvtDisable, EvtDrainDone, an empty routed-command FIFO and the recovery
       state, then enables again and runs the capacity check
   * - disable_host, disable_buffer, disable_backend, disable_msix
     - The same with host R and B slow and AR, AW and W ready at 30 %, with a
       slow buffer, with command and transfer-response ready at 10 % and slow
       command responses, or with MSI-X ready at 3 %
   * - disable_desc
     - The same with six PRP list reads answering 1,500 cycles late, so that a
       descriptor read is the last response owed
   * - disable_routed_fifo
     - Twelve routed commands left in the FIFO at the disable. The FIFO must be
       empty after the drain and none of them may come back
   * - disable_full_cq
     - A full CQ holding PRP list commands at the disable, then list commands
       on four queues with coalescing vectors
   * - disable_enable_during_drain
     - New admin queues and CC.EN = 1 written while the drain waits for the
       firmware acknowledge. The recovery state must stay draining, and the
       block must finish the drain and then create the new admin queues from
       scratch
   * - reset_stale_tag
     - ``rst_ni`` alone while the back end and firmware hold tags, a CSTS read
       presented as reset ends, a stale transfer request, which must raise
       EvtDescNotReady and no EvtBackendBreach, and CC.EN = 1 before the tags-
       clear bit, which must not set RDY until firmware sets the bit
   * - delete_sq_in_flight
     - Delete SQ through the firmware window with one read of SQEs at the back
       end, six reads outstanding and one read not yet issued, then re-create
       the SQ on the same CQ and delete both SQs and the CQ through admin
       commands
   * - cqe_write_error_delete
     - SLVERR on one CQE write, the CQ halt with no CQE AW after the failed B,
       deletion of its SQ and CQ, and the capacity check
   * - sqe_fetch_error
     - SLVERR, then DECERR, on the second of several outstanding SQE reads with
       slow SQE data, and a firmware resume written at once
   * - full_cq_lists
     - A CQ of ten entries fills with 1 MiB PRP list reads while list commands
       of three other CQs complete
   * - errors_directed
     - SLVERR and DECERR on data reads, data writes, PRP list reads, SGL
       segment reads, buffer reads and writes, and SQE reads
   * - errors_random_a, _b
     - Random traffic in which a quarter of the commands meet an error and
       about one SQE in 50 fails to read, with firmware resuming
   * - xfer_order
     - SGL Reads whose second transfer lies in a bit bucket while the first
       still reads the buffer, then the same with PRP
   * - latency
     - The QD1 read latency measurement, one test line per seed index
       (``top_latency_s1`` to ``_s5``)
   * - urgent_latency
     - The urgent fetch latency measurement, one test line per seed index
       (``top_urgent_latency_s1`` to ``_s5``)
   * - perf_reads
     - The 4 KiB random read rate
   * - perf_seq_read
     - The 128 KiB sequential read rate
   * - perf_seq_write
     - The 128 KiB sequential write rate
   * - fw_routed_list
     - Routed commands with data moved by firmware transfers after a descriptor
       fetch: Get Log Page of 16 KiB with a PRP list, and with PRP1 at an
       offset and a list that chains, vendor Reads and Writes on an I/O queue
       with SGL segments, bit buckets and PRP lists, and a 256 KiB vendor Read
       beside hardware Reads
   * - fw_xfer_errors
     - Firmware transfers sent before the fetch, of zero length, with a length,
       offset or buffer address that is not a dword multiple, with a gap and
       with an overlap, all answered status 3. Fetch errors (list read SLVERR,
       list entry offset, unknown SGL type, more than 256 list entries) and a
       transfer after each. A host error and a buffer error on a transfer,
       which override the firmware status.
   * - fw_routing
     - Unsupported I/O opcodes, admin opcodes, fused pairs (with Read and
       Write) and broadcast Flush reach firmware with their SQID and SQE, and
       the CQE carries the firmware status (DNR included) and DW0. 40 routed
       commands beside hardware Reads fill the routed FIFO. A second completion
       and completions for free tags write no CQE.
   * - fw_ns_route
     - Namespace 2 marked for routing in FwNsCtrl and read back. Reads and
       Writes on it reach firmware, which moves their data after a descriptor
       fetch, and a Flush and a Read get a firmware status and DW0, while
       Reads, Writes and Flushes on namespaces 1 and 32 run in hardware on the
       same queues. An out-of-range Read and a PSDT 11b Write on the marked
       namespace also reach firmware. The mark on an inactive namespace still
       gives Invalid Namespace. Three commands held in the routed FIFO while
       the mark is cleared stay with firmware, and later commands on namespace
       2 run in hardware and read what firmware wrote.
   * - fw_window_regs
     - Every firmware window register that firmware writes, read back after
       reset, after six patterns and a walking one, and after the requests of a
       routed Read and Write, a queue create and delete, a namespace load whose
       size is checked by commands, and a transfer and a completion for a free
       tag. Unmapped offsets answer SLVERR, reserved BAR0 offsets read 0, and
       50 refused doorbells with firmware kept off the port set, clear and set
       again FwStatus bit 5
   * - fw_events
     - Back-end transfer requests of zero length, of a length or address that
       is not a dword multiple, with a gap and past the data length, each
       answered aborted with EvtBackendBreach while the command finishes with
       good data. CC.SHN 1 and 2 raise EvtShutdown, SHST and CFS written in
       FwCtrl show in CSTS, and CC.SHN = 0 raises nothing.
   * - fw_backend_tag
     - A back-end transfer request for the tag of a routed command must be
       answered aborted, with EvtDescNotReady before the descriptor fetch of
       that tag and EvtBackendBreach after it
   * - coalesce
     - One vector per case, commands one at a time, request count after each
       CQE against the model: THR 3, a CD write that sends the leftover CQEs, a
       burst of 24 after which at most THR CQEs wait, timers of 1 and 2 units
       below the threshold, started a full TIME after the previous request and
       timed from the first CQE B, CD, TIME 0, and a CQ with interrupts off on
       a vector with CD set
   * - shared_vectors
     - Four CQs and a second SQ on one vector with THR 3, one CQ with
       interrupts off, and the admin CQ on vector 0 with THR 7 and TIME 255,
       which must still raise one request per admin CQE
   * - wrr_weights
     - WRR with HPW 3, MPW 1, LPW 0 and bursts of 2, 4 and 8 SQEs on two queues
       per class, all loaded with Flushes, then with the medium class empty,
       then urgent and admin SQEs rung under that load
   * - rr_shares
     - Round robin over six loaded queues of mixed priority and burst
   * - hol_blocking
     - A 1 MiB Read cut into 512-byte transfers beside 4 KiB Reads at depth 4
       on four other queues
   * - arb_burst
     - Reads of 8 SQEs for burst 8, one read of 5 when 5 are posted, bursts of
       2, and reads cut at the 4 KiB page of a 128-entry SQ

Two more tests have a back end that sends each command response before its
transfers are answered, 1 to a few hundred cycles after the block has taken
the last transfer request of the command:

* ``cpl_early_cmd_response_waits_data_b`` runs 24 Reads with host data B 1,500
  to 3,000 cycles late. Each CQE AW must follow the last data B of its command.
* ``cpl_cmd_response_before_last_transfer_response`` runs 36 Reads and Writes
  with the back end taking transfer responses in 10 % of cycles. Each CQE AW
  must follow the last transfer response of its command.

In both, every command must complete with its data and no EvtBackendBreach
may be raised.

The firmware events of ``doc/interface.rst`` are raised and checked by these
tests.

.. table::

   ====================  ==============================================================
   Event                 Raised and checked by
   ====================  ==============================================================
   EvtDoorbellValue      doorbell_invalid
   EvtDoorbellReg        doorbell_invalid
   EvtSqeFetchError      sqe_fetch_error
   EvtCqeWriteError      cqe_write_error_delete
   EvtBackendBreach      fw_events, fw_backend_tag
   EvtDescNotReady       fw_backend_tag, reset_first_cycle, reset_stale_tag
   EvtDisable            disable and its variants
   EvtShutdown           fw_events
   EvtSqDeleted          delete_sq_in_flight, cqe_write_error_delete
   EvtFetchDone          fw_routed_list, fw_xfer_errors
   EvtFetchError         fw_xfer_errors
   EvtXferDone           fw_routed_list, fw_xfer_errors
   EvtSqResumed          sqe_fetch_error
   EvtCqDeleted          delete_sq_in_flight, cqe_write_error_delete
   EvtDrainDone          disable and its variants
   ====================  ==============================================================

Coalescing thresholds and timers are only exercised at random in
random_many and acceptance.

Recovery checks
---------------

The recovery tests add these checks to the ones above.

* Capacity after a recovery. With the back end holding every command for
  40,000 cycles, 1,024 Reads on 16 SQs must bring 1,016 commands to the back
  end at once (1,024 contexts less the eight kept for the admin queue, in
  round robin). Then 200 routed SQEs behind a routed-command FIFO that
  firmware leaves alone must fetch at least 152, the 32 FIFO entries and the
  120 staging slots that the admin queue leaves. Then 48 Reads with a one-chunk PRP list must bring 32 to the
  back end at once, one per pool chunk. Then a CQ of 64 entries that the host
  does not consume must fill to 63 CQEs.
* Queue deletion. Every SQE of the deleted SQ that was fetched has its CQE,
  and the B of the last one comes before EvtSqDeleted. A command whose SQE
  data arrived after the FwQueueCmd write must complete with Command Aborted
  due to SQ Deletion, and a command that reached the back end must complete
  with its own status. SQEs not fetched at the deletion are never fetched.
* Disable bounds, counted from the B of the CC.EN = 0 write. A request that
  starts on the buffer port, the back-end command channel or the MSI-X port
  after cycle ``N_stop`` fails, and so does a host read that starts later
  without following the handshake of the read before it. At most four host
  reads and three host writes may start after ``N_stop``. A CSTS poll whose
  AR handshake comes ``T_drain`` cycles or more after the last response owed
  must read RDY = 0.
* SQE fetch error. EvtSqeFetchError names the first slot of the failed read,
  firmware resumes while later reads are still open, EvtSqResumed follows,
  and every SQE reaches the back end exactly once.
* CQE write error. EvtCqeWriteError names the CQ, and no CQE write and no
  MSI-X on its vector follow in the next 8,000 cycles.
* DNR. The reference model predicts DNR set on Invalid Field, Invalid
  Namespace, LBA Out of Range, PRP Offset Invalid and the SGL statuses, and
  clear on Data Transfer Error, Internal Error and Command Aborted due to SQ
  Deletion. A firmware completion carries the DNR it was written with.

Corner cases of the requirements
--------------------------------

.. table::

   ===================================================  ==========================================
   Case                                                 Test
   ===================================================  ==========================================
   A PRP list whose last entry chains at the page end   prp_list_chain, acceptance
   PRP1 with an offset and exactly two pages            prp_two_pages, acceptance
   A doorbell that wraps past the queue size            doorbell_wrap, doorbell_invalid
   A full CQ with 1,024 commands completing             cq_full
   SGL bit buckets on reads                             sgl, random_one, random_many, acceptance
   ===================================================  ==========================================

Acceptance run
--------------

The first use case is accepted on 200,000 commands of one random mix, the
``acceptance`` test. ``make acceptance`` runs it outside CI in 16 jobs of
12,500 commands, each with its own fixed seed, ``JOBS`` at a time. Each job
prints the commands it completed, and the target fails when a job fails or
when the jobs together completed fewer than 200,000. Two slices of 2,000
commands each run in ``make test`` as ``top_acceptance_a`` and
``top_acceptance_b``.

The mix runs every check of this bench. Each job draws once:

* RR or WRR arbitration with random weights and SQ bursts,
* 4 to 12 queue pairs of 16 to 256 entries, created through the admin queue
  and the firmware model, some sharing CQ 1 or 2, some with interrupts off,
* coalescing with a threshold of up to 7 and the shortest timer on about
  40 % of the vectors.

The commands come in rounds of 400 to 1,500. Every round draws new host,
buffer and back-end settings (the ``random_one`` set, with reordering always
on and host read and write latencies up to 960 cycles, 2 us, in half of the
rounds), a queue depth of 8 to 64 and a doorbell batch of 1 to 8. Between
rounds the host may create one more queue pair, up to 24, while the earlier
queues still have commands open. Every 20,000 to 100,000 cycles the host
stops taking CQEs for 1,000 to 8,000 cycles, so CQs fill and their commands
wait on CQ-full backpressure.

.. table::

   ===========  ========================================================================
   Share        Commands
   ===========  ========================================================================
   80 %         The random builder: 8 % Flush, then Read or Write on 4 KiB or 512-byte
                LBAs with random PRP1 and list offsets and 15 % SGL (chained segments
                and bit buckets in 30 % of those). 8 % of them carry one error from the
                ``random_one`` list: namespace, range, MDTS, PRP offsets, list and
                chain pointers, host SLVERR and DECERR, descriptor read error, buffer
                error, back-end media error, or a routed Write Zeroes.
   10 %         Corner layouts: a PRP list placed 1 to 3 entries before its page end,
                so that it chains there, PRP1 at an offset with data over exactly two
                pages, and SGL Reads with bit buckets.
   2 %          SGL faults in the SQE descriptor: a Bit Bucket on a Write, a Data
                Block 4 bytes short, a length that is not a dword multiple, and a Last
                Segment of 24 bytes.
   ===========  ========================================================================

Transfer sizes are kept small, so that the simulator completes many
commands per second. About three quarters of the Reads and Writes move 4 KiB
or less, and one in a thousand moves up to 1 MiB. The long transfers are run
by the directed tests.

Each job also prints two latency figures, and the runner prints them per job
and their worst over all jobs:

* the worst time from the AR handshake of an I/O command's SQE read to the
  arrival of its CQE write,
* the number of admin commands (the queue creations after bring-up) and the
  worst time from the doorbell handshake to the arrival of the CQE write.

The specification gives neither a bound, so both are reported and not
checked. An admin command still fails the job when the host driver has not
consumed its CQE 200,000 cycles after it started to submit it. The job then
ends at once with the queue and model state printed. It does not wait on,
because no SQE of the new pair may be rung before its queue exists, and the
I/O commands of the other queues would keep the stall watch from firing.
Each round also prints its settings and the command of the
round that waited longest from its SQE data to its first step at the ports
(first descriptor read, back-end command request, firmware pop or CQE),
together with the number of commands in the block meanwhile. ``+ACCEPT_STEPS``
prints those cycles for every I/O command.

A round whose back end draws transfers of a few bytes can run for millions
of cycles, so every job also prints its completed and open commands every
500,000 cycles. Each of these lines and each round line is flushed to the log
at once.

Waits behind descriptor fetches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We traced the two slow cases of the earlier run on ``703f70f`` at the ports
with these figures and ``+ACCEPT_STEPS``. Jobs 1 and 4 were rerun with the
runner's seeds. Both cases have one cause, which lies in the block:

* Commands leave the parser in SQE arrival order across all SQs. A command
  whose PRP list or SGL must be fetched holds the commands behind it until it
  issues its first list read, and a chained SGL walks its segments one host
  read at a time. In round 1 of job 1, commands without a list waited 2,900
  to 5,600 cycles while an SGL of eight single-descriptor segments and the
  list commands behind it were fetched. In job 4 a
  Read without a list waited 14,826 cycles from its SQE data and went to the
  back end 11 cycles after the list command ahead of it issued its first
  list read. The waits of 5,900 and 11,300 cycles reported earlier are of
  this kind. They were measured from the AR of the SQE read, so they also
  held up to 960 cycles of host latency of the SQE read itself.
* When the descriptor pool is held by commands in slow data phases, a list
  command waits for pool space, and the commands behind it wait as well,
  apart from a few that pass it. In rounds 5 and 6 of job 1 the back end was
  slow, 20 to 28 list commands held the pool, and list commands waited up to
  313,053 cycles. The Create I/O CQ and Create I/O SQ between those rounds
  reached the routed-command FIFO 208,628 and 205,659 cycles after their SQE
  data arrived, each about 100 cycles after the list command ahead of them
  issued its first list read. The firmware model popped each at once, and
  each CQE followed about 40 cycles later.

The bench holds none of these commands. The CQ-full phases hold only CQE
writes, and the SQ credit rule acts before the fetch, so neither can hold a
fetched command before its first step. The architecture lets a command
without a list pass commands that wait for pool space, keeps contexts and
staging of their own for admin commands, and names only a full
routed-command FIFO as a reason for the parser to stall, so we treated the
admin waits as a block fault. The descriptor prefetch has since been changed
so that its list queue holds every list command, and commands without a list
and routed commands now pass list commands that wait (``desc_walk_queue``).
List commands still wait for each other, because the list walk serves one
command at a time (see ``doc/known_issues.rst``). The specification states
no bound for an admin command, so the host driver's limit of 200,000 cycles
stays in the test.

Coverage
--------

``make coverage`` builds every bench of ``make test`` with Verilator line and
branch coverage (``--coverage-line``) and cover points (``--coverage-user``),
runs every test of ``make test``, merges the data with ``verilator_coverage``
and counts only the files under ``rtl/``. A line counts once whatever the
number of instances or benches that hold it, and so does a branch arm, which
is one arm of an ``if`` or ``case`` as Verilator reports it in its lcov
output. ``build/coverage/annotate`` holds the annotated sources. Coverage
builds also drop Verilator's UNOPTFLAT warning, which the coverage counters
raise in ``hnv_irq_coalesce`` and the plain build of ``make test`` and
``make lint`` does not. The target fails when:

* fewer than 90 % of the lines or of the branch arms are hit,
* a test fails that ``dv/known_issues.txt`` does not list, or a test writes
  no coverage data (a time-out writes none),
* a cover point that ``hnv_tb_cover`` declares is not hit or is missing from
  the data, or the data holds a point that it does not declare,
* ``verilator`` or ``verilator_coverage`` is missing, a ``verilator_coverage``
  step fails, or a line of the merged data or of the lcov report cannot be
  parsed,
* an exclusion is malformed or listed twice, names a line that is hit or is
  no longer a coverage point, or names a branch arm that is hit or does not
  exist.

A test listed in ``dv/known_issues.txt`` that fails is reported as in ``make
test`` and its data is merged, because its stimulus ran to the end. Each
test's data file is deleted before the test starts, so data from an earlier
run never stands in for a test that wrote none.

A line that cannot be reached through the ports is excluded in
``dv/coverage_exclusions.txt``, one entry with its reason per line or range
(``rtl/<file>:<line>[-<line>]``). A branch arm that cannot be taken on a line
that is hit is excluded as ``rtl/<file>:<line>:<arm>``, with the arm name of
the lcov report. Nothing that a test can reach is excluded.

Verilator 5.052 never counts a branch arm whose statement is a ``return``, as
in ``case`` items that return from a function. Such lines read 0 even where a
test takes them. We leave them in the count as misses rather than exclude
them, and list them with the results.

``make coverage`` runs outside CI because of its wall time. It repeats every
build and test of ``make test`` with instrumented models, and a full run with
``JOBS=2`` on the shared machine took 69 minutes and then 42 minutes (see
Results), while CI already takes about 27 of the 30 minutes it aims at.

Cover points
------------

The cover points are cover properties in ``hnv_tb_cover``. The models count
the transaction-level ones when a CQE is written, and the module samples the
ones seen on the ports. A point counts the cycles in which it was seen, and
the points are off while ``rst_ni`` is low.

.. table::

   ==============================  ===========================================================
   Point                           Counted when
   ==============================  ===========================================================
   ``prp_chain_page_end``          A successful PRP command used more than one list page, so
                                   its list chained in the last slot of a page
   ``prp1_offset_two_pages``       A successful PRP command had PRP1 at an offset and data
                                   over exactly two pages
   ``sgl_bucket_read``             A successful SGL Read had a Bit Bucket descriptor
   ``sq_tail_doorbell_wrap``       A legal SQ tail doorbell was below the one before it
   ``cq_head_doorbell_wrap``       A legal CQ head doorbell was below the one before it
   ``cq_full``                     A CQE write left its CQ full by the head doorbells taken
   ``cq_full_1024_open``           The same while 1,024 or more commands were open
   ``cq_phase_wrap``               A CQE went to the last slot of its CQ, so the phase flips
   ``host_r_interleave``           An R beat of another ID arrived inside a read burst
   ``host_b_reorder``              A data write B arrived ahead of an older open data write
   ``status_*``                    A CQE carried that status, one point for each status of
                                   the status table in ``doc/interface.rst``, one for
                                   Invalid Command Opcode from firmware and one for a
                                   back-end media status (SCT 2)
   ``event_*``                     The firmware model read an event of that code, one point
                                   for each of the 15 event codes
   ==============================  ===========================================================

Results
-------

.. table::

   ==============================  ===============================  ====================
   Figure                          Result                           Measured by
   ==============================  ===============================  ====================
   Acceptance commands completed   200,000 in 16 of 16 jobs on      ``make acceptance``
                                   ``52efc84``
   RTL lines                       99.7 % (3,989 of 4,003)          ``make coverage``
   RTL branch arms                 99.6 % (4,588 of 4,608)          ``make coverage``
   Cover points hit                40 of 40                         ``make coverage``
   ==============================  ===============================  ====================

``make acceptance JOBS=8`` on ``52efc84`` passed. All 16 jobs completed
their 12,500 commands, 200,000 in all, in 53 minutes of wall time on a
machine shared with a CI run and two layouts. The runner printed the total
and the worst figures below, which are the largest over all jobs.

.. table::

   ======================================  ==========
   Figure                                  Value
   ======================================  ==========
   Commands completed                      200,000
   Worst SQE read to CQE                   4,420,751 cycles (job 7)
   Admin commands after bring-up           428
   Worst admin doorbell to CQE             2,264 cycles (job 10)
   ======================================  ==========

Every job ran the same number of cycles and gave the same figures as the
runs of the same seeds on ``bcba963`` and ``44f706a``, under the runner or
directly. The RTL changes since then (the coalescer table, the hardware
command FIFO of the context table and the queue pointers without reset) did
not change the cycle count or any printed figure of any job.

Jobs 7 and 9 seemed to stop on ``bcba963``, after 8,990 and 3,747 commands
at the end of rounds 9 and 5. They had not stopped. The next round of each
drew back-end transfers of 4 to about 100 bytes and ran for millions of
cycles while commands kept completing (job 7 round 10 took 2,433,922 cycles
and job 9 round 6 took 3,559,383). The line that opens such a round stayed in
the output buffer of the log, so nothing new appeared for over 15 minutes.
Since ``44f706a`` the round lines are flushed and each job prints its count
every 500,000 cycles.

.. table::

   ===  ========  =========  =================  =====  ====================  =========
   Job  Commands  Cycles     Worst SQE read to  Admin  Worst admin doorbell  Wall time
                             CQE (cycles)              to CQE (cycles)
   ===  ========  =========  =================  =====  ====================  =========
   0    12,500    5,861,891  3,291,315          26     1,433                 41 min
   1    12,500    3,182,086  955,135            35     1,188                 25 min
   2    12,500    2,655,693  714,354            26     1,129                 17 min
   3    12,500    4,464,935  2,927,319          28     1,032                 38 min
   4    12,500    2,448,223  746,753            33     1,172                 17 min
   5    12,500    1,930,918  712,178            24     1,267                 14 min
   6    12,500    4,590,481  1,989,267          28     1,009                 40 min
   7    12,500    6,089,353  4,420,751          21     1,975                 48 min
   8    12,500    4,268,239  1,414,739          31     1,063                 31 min
   9    12,500    7,052,063  4,084,418          26     1,095                 37 min
   10   12,500    1,920,743  583,805            21     2,264                 17 min
   11   12,500    2,209,060  669,028            21     1,245                 15 min
   12   12,500    2,563,866  1,237,900          28     1,188                 11 min
   13   12,500    2,208,876  903,316            35     1,232                 9 min
   14   12,500    2,208,959  863,747            24     1,082                 8 min
   15   12,500    3,253,656  1,444,452          21     1,102                 11 min
   ===  ========  =========  =================  =====  ====================  =========

Each worst SQE-read-to-CQE time belongs to a Read or Write of 472 KiB to
960 KiB in a round whose back end moved small transfers. Commands with a
list now wait longer than before, up to 2.4 million cycles from their SQE
data to their first list read in job 0, because commands without a list
pass them and the list walk serves one command at a time. Admin commands no
longer wait behind them.

The earlier run, on ``fd4412c`` with ``JOBS=6``, ended 12 of its 16 jobs.
Eight passed. Jobs 0, 4 and 12 stalled on a back-end model fault, which
``fee5786`` fixed, and passed when run again alone (job 12 on ``703f70f``).
Job 1 failed on the two admin commands described under Waits behind
descriptor fetches. Job 8, which had not ended, had failed a Create I/O SQ
in the same way.

The coverage figures in the table above come from ``make coverage JOBS=2``
on ``772dcc9``, which has the RTL of the acceptance run. It passed with all
159 tests in 35 minutes of wall time beside the CI run and two layouts. Its
misses are the return arms below and two lines of ``hnv_cmd_parser`` that
the run on ``f150508`` hit. Five lines and one branch arm are excluded. Every
line and branch arm of the new ``hnv_irq_coalesce``, ``hnv_queue_ptrs`` and
``hnv_ctx_table`` is hit. The runs are listed below.

* ``703f70f``, ``JOBS=2``: failed only on ``status_sgl_count``, which no test
  drove then.
* ``f150508``, ``JOBS=2``: passed. All 146 tests ran, three of them failed as
  listed known issues, and their data is merged.
* ``bcba963``, ``JOBS=3``: failed and gave no figure. The coverage builds of
  ``tb_irq_coalesce`` and ``tb_top`` stopped on two UNOPTFLAT warnings in
  ``hnv_irq_coalesce``, which the builds of ``make test`` do not report, so
  none of their 81 tests ran. Its printed figure merged data left by the
  run on ``f150508``, which the runner now prevents.
* ``0ee8aa4``, ``JOBS=3``: the coverage builds drop UNOPTFLAT, and the run
  passed.
* ``772dcc9``, ``JOBS=2``: passed.

Each run took 33 to 69 minutes on a machine shared with other builds and
layouts, so ``make coverage`` stays outside CI.

.. table::

   ============  ========================  ========================  ========  ==========  =========
   Commit        Lines                     Branch arms               Excluded  Points hit  Wall time
   ============  ========================  ========================  ========  ==========  =========
   ``703f70f``   3,842 of 3,874 (99.2 %)   4,413 of 4,451 (99.1 %)   none      39 of 40    69 min
   ``f150508``   3,857 of 3,869 (99.7 %)   4,428 of 4,446 (99.6 %)   5 and 1   40 of 40    42 min
   ``bcba963``   no figure, two benches    no figure                 5 and 1   no figure   10 min
                 did not build
   ``0ee8aa4``   3,948 of 3,962 (99.6 %)   4,527 of 4,547 (99.6 %)   5 and 1   40 of 40    33 min
   ``772dcc9``   3,989 of 4,003 (99.7 %)   4,588 of 4,608 (99.6 %)   5 and 1   40 of 40    35 min
   ============  ========================  ========================  ========  ==========  =========

The run on ``703f70f`` came first and found the holes. It failed only on
``status_sgl_count``, which no test drove then. Its misses led to
``top_sgl_count``, ``top_sgl_lengths`` and ``top_fw_window_regs``, which
reach the read-back of twelve firmware window registers, the subtype check
of a segment descriptor and queue operation 0, and to the exclusions below.
The run on ``f150508`` has these tests and main up to ``f8a967b``.

.. table::

   ===================================  ===================================================
   Excluded                             Reason
   ===================================  ===================================================
   ``hnv_cmd_parser.sv:318``,           Default arm of a state case. The state register is
   ``hnv_desc_list.sv:315``,            reset and only ever assigned named states, each of
   ``hnv_seg_walk.sv:441``,             which has an arm of its own.
   ``hnv_sq_fetch.sv:204``
   ``hnv_top.sv:834`` (``if`` arm),     Taken only when a CQE issues while a data write of
   ``hnv_top.sv:835``                   its tag is open, which ``a_cqe_after_data_b``
                                        forbids.
   ===================================  ===================================================

The 12 lines and 18 branch arms still counted as misses are all arms that
begin with a ``return``, which Verilator does not count (see Coverage). Ten
of the lines and 14 of the arms are the class, pool, next-class and weight
functions of ``hnv_sq_arbiter``, which the weighted round robin tests take.
The other two lines and four arms are the saturation of long descriptor
lengths in ``hnv_desc_fill`` and ``hnv_seg_walk``, which ``top_sgl_lengths``
drives with lengths near 4 GiB.

Each cover point counts the cycles in which it was seen, in the run on
``f150508``.

.. table::

   ==============================  =========  ==============================  =========
   Point                           Hits       Point                           Hits
   ==============================  =========  ==============================  =========
   ``prp_chain_page_end``          148        ``status_sgl_type``             22
   ``prp1_offset_two_pages``       3,836      ``status_prp_offset``           70
   ``sgl_bucket_read``             212        ``status_sgl_granularity``      21
   ``sq_tail_doorbell_wrap``       443        ``status_lba_out_of_range``     34
   ``cq_head_doorbell_wrap``       513        ``status_media``                121
   ``cq_full``                     19         ``event_doorbell_value``        5
   ``cq_full_1024_open``           1          ``event_doorbell_reg``          39
   ``cq_phase_wrap``               513        ``event_sqe_fetch_error``       24
   ``host_r_interleave``           863,639    ``event_cqe_write_error``       1
   ``host_b_reorder``              214,102    ``event_backend_breach``        24
   ``status_success``              58,257     ``event_desc_not_ready``        3
   ``status_invalid_opcode``       1,439      ``event_disable``               9
   ``status_invalid_field``        57         ``event_shutdown``              2
   ``status_data_transfer_error``  251        ``event_sq_deleted``            6
   ``status_internal_error``       118        ``event_fetch_done``            20
   ``status_abort_sq_deletion``    55         ``event_fetch_error``           5
   ``status_invalid_namespace``    48         ``event_xfer_done``             71
   ``status_sgl_segment``          24         ``event_sq_resumed``            24
   ``status_sgl_count``            5          ``event_cq_deleted``            4
   ``status_sgl_length``           25         ``event_drain_done``            9
   ==============================  =========  ==============================  =========

Unit testbenches
----------------

The completion engine, the descriptor prefetch with the segment walker, and
the two DMA directions have benches of their own. They were written by the
designers of those units. We went through three of them to find where each
expected value comes from, reading the bench sources, the shared DMA bench
code (``dv/unit/common/tb_dma_segments.svh``), ``doc/interface.rst``,
``doc/architecture.rst`` and ``doc/model_check.rst``. Of ``rtl/`` we read only
the list of functions in the package, to see that no bench computes an
expected value with a design function. We did not read any RTL body of these
units, and we did not go through the device-to-host bench
(``dv/unit/dma_c2h``) beyond the code it shares.

.. table::

   ===================  ===============================  =========================================
   Bench                Tests                            Source of the expected values
   ===================  ===============================  =========================================
   ``tb_cpl_engine``    ``cpl_*``, and ``cpl_large_*``   A host model of every CQ (slot states,
                        at 129 queues and 1,024 tags     expected tail and phase), a table of the
                                                         completions taken, and the SQ heads that
                                                         the bench drives
   ``tb_dma_h2c``       ``dma_h2c_*``                    Host memory that holds a hash of each
                                                         byte address, the segment map of every
                                                         transfer and the errors the bench injects
   ``tb_desc_walk``     ``desc_walk_*``                  A builder that writes PRP lists and SGL
                                                         segments into host memory and predicts
                                                         the status and the byte-to-host map of
                                                         each command
   ===================  ===============================  =========================================

Completion engine
~~~~~~~~~~~~~~~~~

Every CQE is matched to its completion by CID and checked for CQ, slot,
phase, status, DW0, DW1 = 0 and an SQHD that the SQ head held while the CQE
was built. A slot must be free by the last head doorbell, one slot stays
empty, and a credit follows only the OKAY B of a CQE on a CQ with interrupts
on that has not halted. All of this comes from the bench model.

* The count of cycles in which CQ 1 is full used the engine's own list
  count. It now takes the pending count from the model.
* We added a check of the exported CQ tail in every cycle. It must cover
  every CQE that has landed and may run ahead of them by no more than the
  completions still waiting on that CQ. Before, the tail was compared only
  when the bench had drained.
* Some directed tests must reach a coincidence a number of times, such as an
  add meeting the removal of the last entry, a head doorbell in the cycle of
  a removal, or a stale proposal dropped at R0. These counts read the
  picker, R0 and add stages inside the engine. The rules they observe are
  stated in the cycle model of the completion ordering model check, and the
  counts give no expected value.
* Three timings are not stated in the documents and are taken as the engine
  has them. The CQE-done and credit outputs follow the B by exactly one
  cycle, a CQE write may not start later than the cycle of the stop, and none
  may start more than one cycle after the B that halts its CQ. The checks
  stay this strict, so a change of the engine timing will need the bench
  changed too.

Host-to-device DMA
~~~~~~~~~~~~~~~~~~

Each buffer byte is checked against the hash of the host byte that the
segment map gives. A byte outside every segment or written twice fails, and
an OK response needs every byte of the transfer written and every buffer B
returned. A response status must match the injected errors. The bench
probes nothing inside the DMA.

We added checks taken from the Host memory port and Data buffer port
sections:

* The bench cuts every segment where it ends, at a 512-byte host block or at
  a 4 KiB buffer page. Each host read and each buffer write burst must be
  exactly one of those requests, over the beats that hold its bytes.
* A buffer burst is at most 17 beats, and at most 16 buffer writes are
  outstanding. Host reads have AxCACHE and AxPROT 0.
* No buffer byte of a host read that was answered with an error may be
  written.

The 0.88 beats per cycle floor of the throughput tests is the data-rate
budget of the architecture. The stop check in the shared code lets a request
whose valid rises in the first cycle of the stop pass. That one-cycle
allowance follows the DMA and is not stated in the documents.

Descriptor prefetch and segment walker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The builder predicts the status of each command and its DNR from the
descriptor checks and the status table, and a map from command bytes to host
addresses and bit buckets. Segments must follow that map, stay in one host
page and one descriptor, and carry the transfer's buffer address, tag,
direction and flags. The bench also expects segments to end only at a
transfer end, a descriptor end or a page boundary. That is stricter than the
interface text, which only bounds a segment, and matches the request example
there.

* A descriptor read must start at a qword multiple, and at the list or
  segment address or a 512-byte boundary, with AxCACHE and AxPROT 0 (Host
  memory port). Before, any start inside the list was taken.
* Two PRP commands carry a bad list entry, and two SGL commands an unknown
  descriptor type, inside a list or segment read that fails. One of each
  comes from firmware. The status must be Data Transfer Error, because a
  failed read ranks above the first failing entry. Before, every command carried
  only one kind of error, so the order of the descriptor errors was not
  checked.
* The pool test took the eight 4-chunk lists as ready after any eight
  commands had succeeded. It now waits for each of the eight, with a bound.
* The recovery test now runs the same pool test after the reinitialization,
  so the ports show that all 32 chunks came back.
* ``desc_walk_queue`` holds the pool with eight lists, queues 40 list
  commands behind them (PRP and SGL, from both sources) and then sends 24
  commands without a list. The 24 must finish within 20,000 cycles while
  every list command still waits. With the earlier list queue of eight
  entries the test fails on that bound.
* The SGL test gives seven first segment descriptors in the SQE that fail
  their own checks: a bad subtype, an address or length that is not a
  multiple of 16 bytes, a zero length, and lengths of more than 256
  descriptors, two of them beyond the count bits that the list queue keeps.
* ``wait_all`` and the stop test still read the pool's free count and free
  map inside the prefetch. The rule they check, that chunks return at the
  end of a fetch, at the end of the data phase, on a descriptor error and at
  the reinitialization, is stated under Flow control and reservations in the
  architecture. The ``+trace`` printout also reads internal signals, and it
  checks nothing.

Results
~~~~~~~

Each bench was run with ``make test-one`` on its whole ``tests.txt`` after
the changes above.

.. table::

   ==================  =====  ======  ==========================================
   Bench               Tests  Passed  Notes
   ==================  =====  ======  ==========================================
   ``tb_cpl_engine``   19     19      Includes the three ``cpl_large_*`` tests
   ``tb_dma_h2c``      9      9       In ``dma_h2c_random_1`` to ``_3``, 92 to
                                      108 host reads per test fail, and none of
                                      their bytes reaches the buffer
   ``tb_desc_walk``    5      5
   ==================  =====  ======  ==========================================

The device-to-host tests (``dma_c2h_*``) were not run, because the shared
code did not change.
