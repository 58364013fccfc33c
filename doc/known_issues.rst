Known issues
============

Each entry is one line with its reason. A test named here is still run by
``make test``, and it is listed in ``dv/known_issues.txt`` so that it does not
fail CI while it stays open. A release has none of the data corruption or
hang entries.

Failing tests
-------------

None.

Targets not yet measured or met
-------------------------------

- The throughput figures are measured over one window each on one fixed
  seed, not as the worst case over several seeds. The QD1 read and urgent
  fetch latencies are the worst over five seeds.
- The disable bounds N_stop and T_drain are checked by ``top_disable`` and
  its five variants on one fixed seed each. ``top_disable_desc`` makes a
  descriptor list read the last response owed, but the six results waiting
  ahead of it that set T_drain are not forced.
- ``make pnr`` has passed at full size on ``hnv_recovery`` and
  ``hnv_host_port`` (RTL of main ``703f70f``), ``hnv_regs`` (RTL of
  ``2605c8a``), ``hnv_seg_walk`` and ``hnv_dispatch`` (``2c8793c``) and
  ``hnv_irq_coalesce`` (``ae3ce7b``), whose RTL is current, and on ``hnv_fw_queue`` of ``703f70f``, whose event port has
  one bit fewer than now. The other units have not finished a layout on
  current RTL (see Unit layouts in ``doc/synthesis.rst``).
- No top-level test has been run on a netlist, which the release sign-off
  asks for. Only unit netlists are run at gate level (``make gate``): the
  synthesized ``hnv_host_port``, ``hnv_regs``, ``hnv_fw_queue`` and
  ``hnv_irq_coalesce`` and the routed ``hnv_recovery``, ``hnv_host_port``,
  ``hnv_regs``, ``hnv_fw_queue``, ``hnv_seg_walk``, ``hnv_dispatch`` and
  ``hnv_irq_coalesce`` pass
  their tests. The other nine units have no gate-level bench (see Gate-level
  simulation in ``doc/synthesis.rst``).
- The whole-block ``make synth`` passed on main ``703f70f`` with setup slack
  305.7 at WC and 615.3 at BC. It has not been run on the RTL that landed
  after it, which includes the coalescer table, the hardware command FIFO of
  the context table and the queue pointers without reset.
- The ring pointers of the queue state (SQ tail, fetch pointer, head and
  size, and CQ head, 7,740 bits) stay in flops for the reasons given under
  RAMs in ``doc/architecture.rst``, and the unit is still the largest after
  synthesis. Synthesized alone (``make synth SYN_TOP=hnv_queue_state``) it
  has 99,851 cells, 12,581 flops, 8 macros and an area of 13,942, against
  109,706 cells and an area of 14,867 before the pointers lost their reset
  and their clear on ``reinit``. Most of the remaining logic should be the
  read multiplexers and next-value selection of the pointer tables, but it has
  not been measured per table. Moving the SQ pointers into a macro needs an
  update pipeline with one pointer write per cycle that forwards pending
  writes to the doorbell check and the SQ lookup, and that has not been
  built.
- The coverage builds of ``scripts/run_tests.py`` still drop UNOPTFLAT,
  although no build needs it any more. ``tb_irq_coalesce`` builds and
  ``tb_top`` verilates with the coverage flags and without the waiver, with
  no warning.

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
- The coalescer keeps the count, timer start and settings of vectors 1 to
  128 in one ``fakeregfile_128x64`` (4,480 of its 8,192 bits used). After
  ``make synth SYN_TOP=hnv_irq_coalesce SYN_F=rtl/hnv.f`` the unit has 8,263
  cells, 1,319 flops, that macro and an area of 1,426 (275 of it the macro),
  with setup slack 688.8 at WC and 1,089.2 at BC. The flop design of
  ``703f70f`` had 28,372 cells, 5,040 flops and an area of 4,052. These
  figures are not yet in ``doc/synthesis.rst``.
- The coalescer's timer scan gets only the table reads that credits on
  vectors 1 to 128 and FwVectorCtrl writes leave it, so a run of credits in
  every cycle delays every timer request by its length (T_timer + N under
  MSI-X port in ``doc/interface.rst``). The completion engine credits in
  every cycle while CQE B responses arrive back to back. The unit bench
  applies the T_timer + N rule to every timer request, and
  ``coal_scan_under_credits`` puts a run of credits inside the timer window,
  but no top-level test does.
- A credit that meets a FwVectorCtrl write while an earlier write still waits
  for the table raises its request at once, whatever its count. Only
  ``coal_config_under_credits`` forces this.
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
- A list command can wait for pool space for millions of cycles when the
  back end moves small transfers. In acceptance job 0 on ``bcba963`` a Read
  with a one-page PRP list waited 2,448,527 cycles from its SQE data to its
  first list read, while 22 to 31 list commands held the pool. No bound is
  stated for this wait.
- A round of the acceptance mix whose back end draws transfers of 4 to about
  100 bytes runs for millions of cycles (round 6 of job 9, 1,397 commands,
  took 3,559,383 cycles). A probe on the transfer-request handshake in that
  round counted one transfer taken every 22 to 25 cycles, with host
  latencies up to 960 cycles. Transfer service in ``doc/interface.rst``
  gives 12 cycles only for PRP transfers in one page with a host and buffer
  that answer in the next cycle. Where the other cycles go has not been
  traced.
- Three fixes add area that ``doc/synthesis.rst`` does not show
  yet, because the whole-block synthesis ran before them. The drain skid of
  ``hnv_dma_c2h`` holds eight beats of 258 bits in flops (about 2,064) for a
  case that occurs only during a disable, and the list queue of the
  descriptor prefetch adds 16 ``fakeregfile_128x64`` (about 4,400 um2).
  The hardware command FIFO of ``hnv_ctx_table`` has a place for every
  context (1,024 tags of 10 bits), so that routed commands do not wait behind
  hardware commands for the back end. The RAM wrapper maps it to eight
  ``fakeregfile_128x64`` (about 2,200 um2), and packing six tags into each
  word would need two.
- ``top_random_many_a`` takes 400 to 590 s of wall time on this machine
  under normal load, against the runner's limit of 900 s for one test. In
  one ``.ci/run`` on ``52efc84``, with the acceptance run and two layouts on
  the same eight cores (load about 19), it passed that limit and failed. It
  passed when run again alone, with the same cycle count as before.
- The arbiter counts on an SQ's ready bit following a fetch advance within
  two cycles (its settle time of three cycles), which the queue state meets
  today. No interface section states this, so a later change to the queue
  state's advance pipeline could break it with no test failing.
- The queue state's ring pointers and SQ sizes have no reset. By reasoning
  the valid bit of each queue keeps them out of every decision until the
  create writes them, but no gate-level bench of ``hnv_queue_state`` has run
  with its flops started from X.
