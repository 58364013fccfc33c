Known issues
============

Each entry is one line with its reason. A test named here is still run by
``make test``, and it is listed in ``dv/known_issues.txt`` so that it does not
fail CI while it stays open. A release has none of the data corruption or
hang entries.

Failing tests
-------------

- ``top_fw_backend_tag``: a back-end transfer request for the tag of a routed
  command, sent after the firmware descriptor fetch of that tag is done, is
  accepted and moves data between the buffer and host memory. The Back-end
  port section of ``doc/interface.rst`` gives an abort with EvtBackendBreach,
  because the tag never had a command request. The same request before the
  fetch is refused with EvtDescNotReady as specified.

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
  completed. The one run made was cut short at 15,514 commands with no check
  failing, and its end-of-test checks did not run (see
  ``doc/verification.rst``). The machine was shared, and each job got about
  a tenth of a core. A job completes about 25 commands per second of its own
  CPU time, so the full run needs about two CPU hours.
- ``make pnr`` has been run on two units only, and the whole-block synthesis
  has no area by unit (see ``doc/synthesis.rst``). The gate-level test of the
  synthesized netlist from unknown state has not been run.
- The whole block synthesizes to about 563,000 cells, far more than the
  RAM-based plan suggests. About 29 % of the generic gates were in the SQ
  arbiter, mostly the per-SQ lookup of its CQ's slot credit. That lookup has
  since been replaced by per-SQ credit flags, and ``make synth`` has not been
  run again since then.
- ``make coverage`` has been run once, on the design and tests of the
  ``accept`` branch before it merged the recovery and firmware tests (main at
  the disable drain fix), and it was stopped after the unit tests and 26 of
  the 31 top-level tests. Its line (97.9 %) and branch (97.9 %) figures cover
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

- A firmware transfer past the length given to the descriptor fetch has no
  specified outcome, because the block does not bound a routed command's
  transfers, so no test sends one.

Weaknesses found by reasoning or review
---------------------------------------

- A doorbell error event is still dropped when the queue state's four-entry
  event queue is full, which can only happen while the firmware event queue
  is full. FwStatus bit 5 records that a drop happened, but not which
  doorbell was refused.
- A buffer R beat can still wait one cycle during a disable drain, and the
  drain-window assertion in ``hnv_top`` fires on it. The device-to-host lane
  shift takes no input in the cycle in which it ends a job whose output is
  one beat longer than its input. No test has hit this case.
- The MSI-X sink still times a request that covers at most THR CQEs from the
  previous request, not from the first CQE credited after it, so in the
  random tests it allows a timer that fires early. Only ``top_coalesce``
  checks the later start.
- ``top_reset_stale_tag`` still takes either EvtBackendBreach or
  EvtDescNotReady for its stale transfer request, while the specification
  now gives one outcome for a tag whose descriptors are not ready.
- ``top_cqe_write_error_delete`` takes the CQ tail when firmware reads
  EvtCqeWriteError, so a CQE write whose AW was taken between the failed B
  and that read would not be caught.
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
- Mutant m28 is waived by argument, not by an ``eqy`` or ``mcy`` proof.
- A back-end transfer request that names a routed command is served once
  firmware has fetched that command's descriptors, because the context
  table's transfer check does not look at where a request came from. The
  back-end rules allow transfers only after a command request, which a
  routed command never has, while the "Firmware and back end on one tag" row
  of the interface specification checks both sources on one tag, so the
  outcome is not settled. Routing whole namespaces makes such tags more
  common. ``top_fw_backend_tag`` sends one and expects EvtBackendBreach (see
  Failing tests).
- The formal check of the completion engine's CQE acknowledgement and
  crediting (``cpl_credit`` in ``make formal``) is bounded at 18 cycles and
  does not reach a full CQE-B FIFO. The DMA's share of the CQE ordering has
  no proof and is checked only in simulation.
- The SQ credit flags are updated by a broadcast of one CQ per cycle. When
  many CQs turn from no credit to credit at once, an SQ of the last CQ
  broadcast can become eligible up to 129 cycles late. No test forces this.
- The interrupt coalescer keeps its per-vector settings, counts and timers in
  flops and compares every vector in each cycle (about 28,800 generic gates
  in a flattened Yosys synthesis). Moving them behind a RAM wrapper needs a
  serial timer scan and has not been done.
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
