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

- The throughput and urgent-latency figures are measured over one window
  each on fixed seeds, not as the worst case over several seeds.
- The disable bounds N_stop and T_drain are measured by ``top_disable`` on
  one fixed seed, with list reads and data reads open but without port
  backpressure. The path that sets T_drain (a descriptor list read as the
  last response, behind six waiting results) is not forced by any test.
- The 200,000-command acceptance run (``make acceptance``) has not been
  completed. The one run made was cut short at 10,954 commands with no check
  failing, and its end-of-test checks did not run (see
  ``doc/verification.rst``). The machine was shared, and each job got about
  a tenth of a core. A job completes about 25 commands per second of its own
  CPU time, so the full run needs about two CPU hours.
- ``make pnr`` has been run on two units only, and the whole-block synthesis
  has no area by unit (see ``doc/synthesis.rst``). The gate-level test of the
  synthesized netlist from unknown state has not been run.
- The whole block synthesizes to about 563,000 cells, far more than the
  RAM-based plan suggests. About 29 % of the generic gates are in the SQ
  arbiter, mostly the per-SQ lookup of its CQ's slot credit, which should be
  restructured.
- ``make coverage`` has been run once, on the design and tests of the
  ``accept`` branch before it merged the recovery and firmware tests (main at
  the disable drain fix), and it was stopped after the unit tests and 20 of
  the 31 top-level tests. Its line and branch figures (97.9 % each) cover
  only those tests, and the target has not passed as a whole.
- No test reads back most of the firmware window registers that firmware
  writes, so those read paths in ``hnv_regs`` are not covered.
- The cover point counts of that run are not valid. ``hnv_tb_cover`` then
  counted random initial values as hits in the first cycles of every test,
  about one false hit per test and point, so no point can be shown hit from
  them. The fault is fixed, but ``make coverage`` has not been run since.
- The ``status_sgl_count`` point (more than 256 SGL descriptors) is driven by
  no test.

Features not yet built or not yet verified at the top level
-----------------------------------------------------------

- Queue deletion and the SQE fetch error resume are built in the units and
  unit-tested, but no top-level test runs them.
- The firmware descriptor fetch and firmware transfers for routed commands
  are built but no top-level test runs them.

Weaknesses found by reasoning or review
---------------------------------------

- A doorbell error event is lost when the queue state's four-entry event queue
  is full, which can only happen while the firmware event queue is full. An
  assertion fires when it happens.
- The parser never sets DNR in the status of an error it detects.
- The unit testbenches were written by the designers of their units. Only the
  top-level testbench was written without reading the RTL.
- Mutant m28 is waived by argument, not by an ``eqy`` or ``mcy`` proof.
- The completion engine pending lists have no formal proof yet.
- Transfers are served in the order the block takes them, with no share per
  tag, so a short Read behind a long one waits as long as the back end's own
  transfer order makes it. The block bounds only the wait once a transfer is
  offered (Transfer service in ``doc/interface.rst``).
