Known issues
============

A test named here is still run by ``make test`` and ``make coverage``. A
failing test is also listed in ``dv/known_issues.txt``, so that it does not
fail CI while it stays open. A release has no data corruption or hang entry.

Targets not yet met
-------------------

- ``hnv_dma_c2h`` has no passing layout, so ``make pnr`` fails. Its third
  complete layout (``b5fafe6``, hold repaired to a 10 ps margin, no DRC or
  antenna violation, WC setup 87.2 ps) misses BC hold by 19.0 ps from
  ``fill_data_q`` to the write data of a stage RAM macro, whose clock arrives
  39.7 ps after the flop's. The best of the three missed by 1.9 ps on
  ``cca15ab`` with the default margin (Layouts by make pnr in
  ``doc/synthesis.rst``).
- ``make pnr`` as a whole was not run to its end. Of the 16 units, the
  context table, both DMA units and the firmware queue were laid out by its
  steps on ``b5fafe6``. The descriptor prefetch loses row pieces to the row
  rule of ``b5fafe6``, and its passing layout is older. The other eleven
  have no row that the rule removes and passed on older commits with the
  same RTL and settings. Only the context table, the host-to-device DMA and
  the firmware queue were checked by every check of ``scripts/check_pnr.py``
  as it now stands.
- ``hnv_queue_state`` synthesizes to 88,617 cells and ``hnv_cpl_engine`` to
  85,169 in the whole block, above the 45,000 or so cells whose detail
  routing fits the memory of these machines (12.6 GB at 44,000 instances).
  The completion engine was placed at full size (WC setup 253.2 ps after
  placement) and not routed. Both units were rebuilt around indexed tables
  and per-queue flags, and each had a second attempt that did not land. In
  the queue state the twelve read multiplexers and the create write ports of
  the 12-bit pointer tables of ``hnv_queue_ptrs`` hold most of the cells. The
  next step is a RAM word per queue for the SQ size, CQ size and CQ head, read
  by the doorbell path alone at the cost of one doorbell cycle, and a lookup
  that shares the fetch stage's read ports. In the completion engine the CQ
  tables, the pending lists' head and tail tags and the 2,432-bit CQE-B FIFO
  hold most of the cells. The next step is a ``fakeregfile_64x64`` FIFO with
  a four-entry head buffer in flops, and the CQ tables in macros read from
  the picker's second stage.
- A back end that offers transfers of a few bytes gets one taken every 4
  cycles with the data in PRP1, but every 12 cycles for a PRP list entry and
  15 to 17 for an SGL segment, because the segment walker walks one transfer
  at a time (Transfer intake rate in ``doc/interface.rst``). A walker that
  overlaps the descriptor reads of consecutive transfers was built and
  reached 3.6 and 5.0 cycles, but it left an 864 KiB Write stalled with one
  transfer open in ``top_acceptance_a``, and it was taken back. Its stall was
  not analysed. The 22 to 25 cycles per transfer once seen in acceptance
  rounds were not reproduced.
- An urgent SQ that shares its CQ with loaded normal SQs waits up to 3,477
  cycles from doorbell to fetch (``top_urgent_shared_cq_s1`` to ``_s3`` in
  the CI coverage run).
  The 256-cycle bound applies only while the urgent SQ's CQ has an
  unreserved slot, so this is reported and not checked.

Not yet run
-----------

- A layout of the descriptor prefetch with the row rule of ``b5fafe6``, and
  a full ``make pnr`` in one run.

Weaknesses found by reasoning or review
---------------------------------------

- The check of ``N_halt`` and ``K_halt`` skips a halt while four other
  EvtSqeFetchError events have not been popped. It counts an event from the
  first error beat of its read at the host port to the rise of BVALID of the
  FwEvtPop write that removes it, which can differ by a cycle or two from
  when the fetcher's queue takes and loses it.
- A doorbell error event is dropped when the queue state's four-entry event
  queue is full, which can happen only while the firmware event queue is
  full. FwStatus bit 5 records that a drop happened, not which doorbell was
  refused.
- The back-end model binds a tag to one of two twin Reads (equal NSID, SLBA
  and NLB) by where the block moves its data. Twins that move no host data
  and differ in their injected faults cannot be told apart, and the bench
  then fails the test rather than guess.
- No test sends a firmware transfer on a command at the back end. Neither
  the transfer responses of Writes nor the EvtXferDone of transfers to the
  device are checked against the B of their buffer writes.
- The check of EvtXferDone against the host B of its writes has not been
  shown to catch a planted RTL fault first. The DMA holds firmware and
  back-end transfers to their host B with the same count, so the planted
  fault m37 fails the back-end transfer check before it. The check was
  shown to fail on a copy of the bench with the B times shifted.
- The check that a Command Aborted due to SQ Deletion follows a Delete SQ
  write looks only at commands that a test marks as allowed to abort. The
  planted fault m41, which aborts commands of a halted SQ, is caught by the
  CQE status check instead, because no halt test marks any command.
- Firmware transfers of one tag in both directions keep tag order only
  within each direction, so their EvtXferDone events can come in another
  order than their FwXferCtrl writes. No test sends both directions on one
  tag, and the documents do not state the order.
- The segment walker does not use ``stop`` and walks every transfer queued
  at a disable in full, which for a 1 MiB firmware transfer on a PRP list
  takes about 2,800 cycles. ``T_drain`` holds only because firmware waits
  for the EvtXferDone of its transfers before the drain acknowledge, as the
  firmware procedure now states. ``top_disable_fw_xfer_read``, ``_write``
  and ``_queued`` measure ``T_drain`` with such a transfer running or
  queued. The interface gives no outcome for an acknowledge written after
  EvtDisable but before the EvtXferDone of a transfer already sent, so no
  test writes one. The block then keeps CSTS.RDY at 1 until the walker has
  finished that transfer, well past ``T_drain``.
- A refused transfer in normal operation is answered only after every
  transfer taken before it has been answered, so its answer waits on the
  slowest transfer in flight. No bound is stated for that wait.
- No document bounds how long the block may hold RREADY or BREADY low, or
  leave the W beats of a taken AW unsent, outside a disable. The host drain
  bound of the testbench assumes no such stall (Checkers in
  ``doc/verification.rst``), and its 3,200-cycle host latency limit is a
  testbench figure.
- The gate-level testbench of the SQ arbiter cannot show a settle mask of 0,
  because its fetcher takes at least five cycles. Those of the descriptor
  prefetch and the host-to-device DMA missed a planted Bit Bucket fault on
  a Write and a weak short-SGL fault.
- The coverage build takes random values in another order than the plain
  build, so its METRIC figures can differ by a few cycles from ``make test``
  on the same seed. CI runs the coverage build.
- The descriptor walk testbench checks that the pool is whole by reading its
  free count inside the prefetch. The context table, firmware queue and
  recovery testbenches check a few timings of their units that no interface
  section states, the register testbench takes reset values from the
  package rather than from the register tables.
- Verilator 5.052 does not count a branch arm that begins with a ``return``,
  so about 18 arms in ``hnv_sq_arbiter``, ``hnv_desc_fill`` and
  ``hnv_seg_walk`` stay misses in ``make coverage``. They were counted once
  on a scratch copy with the returns rewritten as assignments.
- ``cpl_credit`` in ``make formal`` is bounded at 18 cycles and does not
  reach a full CQE-B FIFO. The DMA's share of the CQE ordering and the
  arbiter's pool counters have no proof, and the ``desc_pool`` and
  ``cpl_credit`` harnesses do not run in Verilator.
- A credit that meets a FwVectorCtrl write while an earlier write still waits
  for the table raises its request at once, whatever its count. Only
  ``coal_config_under_credits`` forces this.
- Transfers are served in the order the block takes them, with no share per
  tag, so a short Read behind a long one waits as long as the back end's
  transfer order makes it. The block bounds only the wait once a transfer is
  offered (Transfer service in ``doc/interface.rst``).
- The list walk of the descriptor prefetch serves one command at a time, and
  a list command can wait for pool space for millions of cycles when the back
  end moves small transfers (2,448,527 cycles in one acceptance job). No bound
  is stated for this wait.
- A firmware transfer past the length given to its descriptor fetch has no
  specified outcome, so no test sends one.
- The architecture lists the fetcher's stages in order without a cycle for
  each. Its gate-level testbench therefore checks the unused part of a grant
  only against the AR's first cycle and a dropped read's returns only after
  its last beat (see Gate-level simulation in ``doc/synthesis.rst``).
- A second FwFetchCtrl for one routed command, or a FwFetchCtrl after the
  command's FwCplCtrl, has no specified outcome. By reasoning, the first can
  leak the pool chunks of the earlier list, and the second can leave stale
  descriptors under a tag that a new command has taken. No test sends
  either, and the block does not refuse them.
- Verilator lint of the reduced-size wrappers (``syn/hnv_reduced.f``) at
  queue counts other than 129 warns of index widths in ``hnv_queue_ptrs`` and
  an unused queue number bit in ``hnv_cpl_engine``. ``make lint`` runs the
  full-size build only, which is clean.
- While a handoff write waits for room in the event queue, host writes
  (doorbells, CC) wait behind it, so their latency then depends on how soon
  firmware takes events. No bound is stated for that wait.
- FwEvtTake removes an event when a read of it is taken. A bus or CPU that
  issues a read of the firmware window speculatively, or repeats one, loses
  events, so firmware must map the window as device memory.
- The context table reads the state RAM word of any tag that the allocator
  has handed out, whether or not its Init has been written. An event that
  names such a tag, which only faulty firmware could send, would read a row
  not written since reset. No port check refuses it, and no test sends one.
- A completion request for a CQ that does not exist is taken by the
  completion engine and ends with a CQE done and no CQE write, 11 cycles
  after its handshake in the gate-level testbench at 33 queues. The block
  cannot send one, because an SQ needs its CQ, and the documents state no
  outcome for it.

Open items
----------

None of these is a known data corruption or hang. The walker stall above
belongs to RTL that was taken back and is not in the block.

.. table::

   ================================================  ===================================================
   Item                                              Reason
   ================================================  ===================================================
   Layout of the device-to-host DMA                  BC hold -19.0 ps after three layouts
   Queue state and completion engine size            88,617 and 85,169 cells after two attempts each
   Small-transfer intake of list and SGL transfers   one-transfer walk, overlapped walk taken back
   Urgent SQ on a shared CQ                          reported only, bound applies with a free slot
   Doorbell error event dropped on a full queue      FwStatus bit 5 only
   Halts skipped for unpopped fetch error events     counted from port signals
   Back-end twins that move no host data             bench fails rather than guess
   Firmware transfers on a back-end tag, buffer B    no test, not checked
   Coverage-build METRIC figures                     random order differs from the plain build
   Internal probes and unstated timings in benches   five unit testbenches
   Return arms                                       Verilator limitation, left as misses
   Formal gaps                                       bounded credit proof, no DMA or arbiter proof
   Credit meeting a waiting FwVectorCtrl write       unit test only
   Transfer service order per tag                    wait bound only once offered
   Pool wait of list commands                        no bound stated
   Firmware transfer past its fetch length           outcome not specified
   Fetcher return cycles in the gate testbench       stage order stated, cycles not
   Host writes behind a waiting handoff              wait depends on firmware, no bound
   Event lost to a repeated FwEvtTake read           firmware maps the window as device memory
   Event for a tag before its Init                   reads an unwritten row, not refused
   Completion for a CQ that does not exist           outcome not specified
   Firmware fetch twice or after completion          outcome not specified, not refused
   Lint of the reduced-size wrappers                 index width warnings, not in make lint
   Firmware transfer queued at a disable             firmware waits for EvtXferDone, no test
   ================================================  ===================================================
