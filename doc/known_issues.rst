Known issues
============

Each entry is one line with its reason. A test named here is still run by
``make test``, and it is listed in ``dv/known_issues.txt`` so that it does not
fail CI while it stays open. A release has none of the data corruption or
hang entries.

Failing tests
-------------

- ``make acceptance`` job 1: a Create I/O CQ and the Create I/O SQ after it
  reach the routed-command FIFO more than 200,000 cycles after their SQE data
  arrives, so the host driver's wait fails them. Commands leave the parser in
  SQE arrival order, and a command whose list fetch waits for pool space
  holds the commands behind it, admin commands included. The pool is freed
  only as data phases end, so the admin commands wait on the back end's pace.
  The architecture lets commands without a list pass such a command and gives
  admin commands resources of their own, and the specification states no
  bound for an admin command (Waits behind descriptor fetches in
  ``doc/verification.rst``).

Targets not yet measured or met
-------------------------------

- The throughput figures are measured over one window each on one fixed
  seed, not as the worst case over several seeds. The QD1 read and urgent
  fetch latencies are the worst over five seeds.
- The disable bounds N_stop and T_drain are checked by ``top_disable`` and
  its five variants on one fixed seed each. ``top_disable_desc`` makes a
  descriptor list read the last response owed, but the six results waiting
  ahead of it that set T_drain are not forced.
- The 200,000-command acceptance run (``make acceptance``) has not been
  completed. In the one run made, 12 of the 16 jobs ended before this was
  written, and four of them failed (see Acceptance run in
  ``doc/verification.rst``). Three failures were one bench fault, fixed
  since. The fourth is job 1, listed under Failing tests.
- A command whose PRP list or SGL is fetched holds every later command in
  the parser until it issues its first list read, and a chained SGL is walked
  one host read at a time. Commands without a list and routed commands
  therefore wait for host round trips of other commands' lists (up to 14,826
  cycles in the acceptance jobs traced), with few contexts in use. The
  architecture's command-rate budget does not allow a unit to wait on a host
  round trip one request at a time.
- ``make pnr`` has passed on ``hnv_cmd_parser`` and ``hnv_dispatch`` only,
  on older RTL. The layouts of ``hnv_irq_coalesce`` and ``hnv_fw_queue`` were
  started and ended in detail routing without a result, and no other unit
  has been laid out (see ``doc/synthesis.rst``). No routed netlist has been
  simulated.
- The whole-block ``make synth`` has not been run on the current RTL. The run
  with the units kept as modules was stopped after 58 minutes in ABC, and the
  only whole-block timing figures are from an older flat run. ``make
  unit-stat`` gives 500,162 generic cells and 75,741 flops for the block
  before technology mapping.
- The per-SQ pointers of the queue state (about 6,200 bits) stay in flops
  and are read at one index per cycle in places. They have not been moved
  behind a RAM wrapper.
- ``make coverage`` failed on ``bcba963``, the RTL as frozen. With the
  coverage flags, Verilator stops the builds of ``tb_irq_coalesce`` and
  ``tb_top`` on two UNOPTFLAT warnings in ``hnv_irq_coalesce``, so the
  top-level tests give no coverage data. Coverage builds now drop that
  warning, and the rerun on ``0ee8aa4`` passed (99.6 % of lines and of
  branch arms, all 40 cover points hit).

Features not yet built or not yet verified at the top level
-----------------------------------------------------------

- A firmware transfer past the length given to the descriptor fetch has no
  specified outcome, because the block does not bound a routed command's
  transfers, so no test sends one.

Weaknesses found by reasoning or review
---------------------------------------

- A doorbell error event is still dropped when the queue state's four-entry
  event queue is full, which can only happen while the firmware event queue
  is full. FwStatus bit 5 records that a drop happened, but not which
  doorbell was refused.
- The MSI-X sink times a request that covers at most THR CQEs from the B of
  the oldest CQE not yet covered. When a CQE B came less than 64 cycles
  before the previous request, it cannot tell whether the block credited that
  CQE before or after the handshake, so it times from the previous request
  instead, which lets a timer started at the handshake pass. This is the
  usual case after a request by threshold or CD. ``top_coalesce`` times its
  timer requests from the first CQE B, so that it fails on such a timer. The
  random tests use TIME = 1, for which the check has no floor.
- The unit testbenches were written by the designers of their units. Only the
  top-level testbench was written without reading the RTL. The completion
  engine, host-to-device DMA and descriptor walk benches have been gone
  through for the source of their expected values (Unit testbenches in
  ``doc/verification.rst``), and the others have not.
- The completion engine bench takes three timings from the engine that the
  documents do not state: CQE done and credit one cycle after the B, and CQE
  writes no later than the cycle of the stop or one cycle after the B that
  halts their CQ.
- The descriptor walk bench checks that the pool is whole by reading its free
  count inside the prefetch after every phase. Only the pass-by and recovery
  tests also show it at the ports.
- Verilator 5.052 does not count a branch arm that begins with a
  ``return``. Twelve such lines and 18 arms, in the class and weight
  functions of ``hnv_sq_arbiter`` and the length saturation of
  ``hnv_desc_fill`` and ``hnv_seg_walk``, stay misses in ``make coverage``,
  so no figure shows that a test takes them.
- Mutant m28 is waived by argument, not by an ``eqy`` or ``mcy`` proof.
- The formal check of the completion engine's CQE acknowledgement and
  crediting (``cpl_credit`` in ``make formal``) is bounded at 18 cycles and
  does not reach a full CQE-B FIFO. The DMA's share of the CQE ordering has
  no proof and is checked only in simulation.
- The SQ credit flags are updated by a broadcast of one CQ per cycle. When
  many CQs turn from no credit to credit at once, an SQ of the last CQ
  broadcast can become eligible up to 129 cycles late. No test forces this.
- The coalescer's tables are now behind ``hnv_ram_1r1w``, but each is below
  the 4,096 bits at which the wrapper picks a macro, so they stay flop arrays.
  The unit now holds more flops than the design it replaced, and fewer other
  cells.
- ``coal_random`` and ``coal_scan_same_cycle`` still pass with the
  forwarding of a new count from the credit path to the coalescer's timer
  scan removed, and no other test was tried on that probe. Without the
  forwarding, the scan misses a credit counted in the two cycles before it
  checks the vector, so a THR lowered just below that count is acted on one
  scan round (33 cycles) later.
- The back-end model matches a command request to a waiting command by its
  fields, so two commands in flight with equal fields are told apart only by
  FUA. When such twins differ in an injected fault (a data buffer error or a
  back-end status), the fault can go to the other command and the test fails
  although the block is right. The acceptance and random tests can draw such
  twins, because Reads may overlap.
- Transfers are served in the order the block takes them, with no share per
  tag, so a short Read behind a long one waits as long as the back end's own
  transfer order makes it. The block bounds only the wait once a transfer is
  offered (Transfer service in ``doc/interface.rst``).
- The list walk of the descriptor prefetch serves one command at a time, in
  arrival order. A list command therefore waits one host round trip for each
  list read of every list command ahead of it, and behind any of them that
  waits for pool space. In job 1 of the acceptance run, an SGL Read with a
  chain of single-descriptor segments made eight list reads one after another
  from cycle 13,487 to 16,873, and the next list command issued its first read
  at 16,874. Commands without a list and routed commands are not held by
  this (``desc_walk_queue``), but list commands are.
