Known issues
============

A test named here is still run by ``make test``. A failing test is also
listed in ``dv/known_issues.txt``, so that it does not fail CI while it stays
open. A release has no data corruption or hang entry.

Failing tests
-------------

- ``top_random_one_a`` fails in the MSI-X sink. A CQE whose B handshake
  comes two cycles before a request's handshake is counted after that
  handshake and raises one more request, while the stated delay of one cycle
  from B to credit means the first request covers it. The delay is stated at
  the completion engine, and the specification states no B register slice in
  the host port, so the sink keeps one cycle.

Targets not yet measured or met
-------------------------------

- The throughput figures are measured over one window on one fixed seed
  each, not as the worst case over several seeds. The QD1 read and urgent
  fetch latencies are the worst over five seeds.
- ``N_stop`` and ``T_drain`` are checked by eight disable tests on one fixed
  seed each. ``top_disable_desc`` makes a descriptor list read the last
  response owed, but the six results ahead of it that set ``T_drain`` are not
  forced.
- ``make pnr`` has passed at full size on six units whose RTL is current
  (``hnv_recovery``, ``hnv_host_port``, ``hnv_regs``, ``hnv_seg_walk``,
  ``hnv_dispatch`` and ``hnv_irq_coalesce``) and on ``hnv_fw_queue`` of
  ``703f70f``, whose event port has one bit fewer than now. The other nine
  units have no layout on current RTL (see Synthesis and layout, Not run).
- No top-level test has run on a netlist. Seven unit netlists pass their
  gate-level tests, and the other nine units have no gate-level testbench.
- The whole-block ``make synth`` passed on ``703f70f`` and has not been run
  on the RTL that landed after it. That RTL adds area that no run shows: the
  drain skid of ``hnv_dma_c2h`` (eight 258-bit beats in flops, used only
  during a disable), the list queue of the descriptor prefetch (16
  ``fakeregfile_128x64``) and the 1,024-place command FIFO of
  ``hnv_ctx_table`` (eight ``fakeregfile_128x64``, where packing six tags a
  word would need two).
- The ring pointers of the queue state (SQ tail, fetch pointer, head and
  size, and CQ head, 7,740 bits) stay in flops for the reasons given under
  RAMs in the architecture, and the unit is the largest after synthesis
  (99,851 cells alone on ``769c330``). Its remaining logic has not been
  measured per table. Moving the SQ pointers into a macro needs an update
  pipeline with one pointer write per cycle that forwards pending writes to
  the doorbell check and the SQ lookup, which has not been built.
- ``make coverage`` runs outside CI, because it takes 33 to 69 minutes on the
  shared machine and CI already takes about 27 of its 30 minutes.
- The coverage run on ``772dcc9`` missed two lines of ``hnv_cmd_parser`` that
  the run on ``f150508`` hit. Which lines and why has not been traced.
- The coverage builds still drop UNOPTFLAT, although ``tb_irq_coalesce`` and
  ``tb_top`` now build with the coverage flags and no warning.

Features not yet built or not yet verified at the top level
-----------------------------------------------------------

- A firmware transfer past the length given to its descriptor fetch has no
  specified outcome, because the block does not bound a routed command's
  transfers, so no test sends one.

Weaknesses found by reasoning or review
---------------------------------------

- A doorbell error event is dropped when the queue state's four-entry event
  queue is full, which can happen only while the firmware event queue is
  full. FwStatus bit 5 records that a drop happened, not which doorbell was
  refused.
- The unit testbenches were written by the designers of their units. Only
  the completion engine, host-to-device DMA and descriptor walk testbenches
  have been traced for the source of their expected values.
- The completion engine testbench takes three timings from the engine that
  the documents do not state: CQE done and credit one cycle after the B, and
  CQE writes no later than the cycle of the stop or one cycle after the B
  that halts their CQ.
- The descriptor walk testbench checks that the pool is whole by reading its
  free count inside the prefetch. Only the pass-by and recovery tests also
  show it at the ports.
- Verilator 5.052 does not count a branch arm that begins with a
  ``return``. Twelve such lines and 18 arms, in ``hnv_sq_arbiter``,
  ``hnv_desc_fill`` and ``hnv_seg_walk``, stay misses in ``make coverage``,
  so no figure shows that a test takes them.
- Mutant m28 is waived by argument, not by an ``eqy`` or ``mcy`` proof.
- ``cpl_credit`` in ``make formal`` is bounded at 18 cycles and does not
  reach a full CQE-B FIFO. The DMA's share of the CQE ordering has no proof.
- ``hnv_sq_arbiter`` has no formal proof of its pool counters or of the
  urgent-class bound.
- The ``desc_pool`` and ``cpl_credit`` harnesses do not run in Verilator.
  Their rules run only as the units' own assertions.
- No test checks when a transfer aborted by a disable is answered relative
  to the B of its issued writes. The model check caught that variant, and
  the disable tests only require every B of the drain to be taken.
- The SQ credit flags are updated by a broadcast of one CQ per cycle, so
  when many CQs regain credit at once, an SQ of the last CQ broadcast can
  become eligible up to 129 cycles late. No test forces this.
- The coalescer's timer scan gets only the table reads that credits and
  FwVectorCtrl writes leave it, so a run of credits delays every timer
  request by its length (T_timer + N). ``coal_scan_under_credits`` forces
  this in the unit testbench, and no top-level test does.
- A credit that meets a FwVectorCtrl write while an earlier write still waits
  for the table raises its request at once, whatever its count. Only
  ``coal_config_under_credits`` forces this.
- The back-end model tells two commands in flight with equal fields apart
  only by FUA. When such twins differ in an injected fault, the fault can go
  to the other command and the test fails although the block is right. The
  acceptance and random tests can draw such twins.
- Transfers are served in the order the block takes them, with no share per
  tag, so a short Read behind a long one waits as long as the back end's
  transfer order makes it. The block bounds only the wait once a transfer is
  offered (Transfer service in the interface specification).
- The list walk of the descriptor prefetch serves one command at a time, in
  arrival order, and walks a chained SGL one host read at a time. A list
  command therefore waits one host round trip for each list read of every
  list command ahead of it. Commands without a list and routed commands pass
  (``desc_walk_queue``).
- A list command can wait for pool space for millions of cycles when the
  back end moves small transfers. In acceptance job 0 on ``bcba963`` a Read
  with a one-page PRP list waited 2,448,527 cycles from its SQE data to its
  first list read, while 22 to 31 list commands held the pool. No bound is
  stated for this wait.
- An acceptance round whose back end draws transfers of 4 to about 100 bytes
  runs for millions of cycles (round 6 of job 9, 1,397 commands, 3,559,383
  cycles), with one transfer taken every 22 to 25 cycles. Transfer service
  gives 12 cycles for PRP transfers in one page with a host and buffer that
  answer in the next cycle. Where the other cycles go has not been traced.
- ``top_random_many_a`` takes 400 to 590 s against the runner's limit of
  900 s. It passed that limit and failed once in a ``.ci/run`` on
  ``52efc84`` with the acceptance run and two layouts on the same machine,
  and passed when run again alone with the same cycle count.
- The arbiter counts on an SQ's ready bit following a fetch advance within
  two cycles (its settle time of three cycles). The queue state meets this,
  but no interface section states it, so a change to the advance pipeline
  could break it with no test failing.
- The queue state's ring pointers and SQ sizes have no reset. The valid bit
  of each queue should keep them out of every decision until the create
  writes them, but no gate-level testbench of ``hnv_queue_state`` has run
  with its flops started from X.

Open items
----------

None of these is a known data corruption or hang.

.. table::

   ================================================  ===================================================
   Item                                              Reason
   ================================================  ===================================================
   Layouts of ten units on current RTL               ``hnv_cmd_parser`` and ``hnv_sq_fetch`` stopped in
                                                     detail routing for machine time, eight not started
   Top-level test on a netlist                       not built
   Gate-level testbenches of nine units              not built
   Whole-block synthesis after ``703f70f``           not run
   ``make coverage`` in CI                           run time of 33 to 69 minutes
   Throughput figures over several seeds             one seed per test
   Disable tests over several seeds                  one seed per test
   Two ``hnv_cmd_parser`` lines missed by coverage   not traced
   Firmware transfer past its fetch length           outcome not specified
   Formal proof of the arbiter                       not written
   ``cpl_credit`` proof past 18 cycles               bounded, FIFO-full states out of reach
   Formal proof of the DMA's CQE ordering share      simulation only
   ``desc_pool`` and ``cpl_credit`` in Verilator     harnesses not built for Verilator
   Aborted transfer answered before its B            no check in any test
   Mutant m28 waiver                                 argument, no ``eqy`` or ``mcy`` proof
   Return arms not counted                           Verilator 5.052 limitation
   Unit testbench expected values traced             three testbenches traced
   Completion engine testbench timings               three timings taken from the engine
   Descriptor pool check inside the prefetch         internal probe, partly shown at the ports
   Doorbell error event dropped on a full queue      FwStatus bit 5 only
   SQ credit broadcast lag of up to 129 cycles       no test forces it
   Coalescer timer delayed by a run of credits       unit test only
   Credit meeting a waiting FwVectorCtrl write       unit test only
   Back-end model twins with injected faults         testbench can fail a correct block
   Transfer service order per tag                    no share per tag, wait bound only once offered
   List walk one command at a time                   list commands wait behind each other
   Pool wait of list commands                        no bound stated
   Slow rounds of small transfers                    cycles per transfer not traced
   ``top_random_many_a`` wall time                   close to the 900 s limit under load
   Arbiter settle time                               not in the interface specification
   Queue pointers without reset                      no gate-level run of the queue state
   Queue state pointers in flops                     SQ pointer update pipeline not built
   UNOPTFLAT waiver of the coverage builds           no longer needed, not removed
   ================================================  ===================================================
