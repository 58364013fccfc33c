Known issues
============

Each entry is one line with its reason. A test named here is still run by
``make test``, and it is listed in ``dv/known_issues.txt`` so that it does not
fail CI while it stays open. A release has none of the data corruption or
hang entries.

Failing tests
-------------

- ``top_disable``, ``top_disable_host``, ``top_disable_buffer``,
  ``top_disable_backend``, ``top_disable_msix`` and
  ``top_cqe_write_error_delete``: with the back end holding every command,
  only 1,000 commands reach it at once in round robin. The specification
  keeps the 16 urgent contexts only in weighted round robin, so 1,016 are
  expected. The drain itself meets ``N_stop`` and ``T_drain`` in all five
  disable tests. This costs capacity and is not a hang.

Targets not yet measured or met
-------------------------------

- The throughput and urgent-latency figures are measured over one window
  each on fixed seeds, not as the worst case over several seeds.
- The disable bounds N_stop and T_drain are checked by ``top_disable`` and
  its four port-backpressure variants on one fixed seed each. The path that
  sets T_drain (a descriptor list read as the last response, behind six
  waiting results) is not forced by any test.
- The 200,000-command acceptance run of the first use case is not in
  ``make test``. The random tests run 600 to 800 commands each, and no run of
  200,000 commands has been made.
- ``make pnr`` has been run on two units only, and the whole-block synthesis
  has no area by unit (see ``doc/synthesis.rst``). The gate-level test of the
  synthesized netlist from unknown state has not been run.
- The whole block synthesizes to about 563,000 cells, far more than the
  RAM-based plan suggests. About 29 % of the generic gates are in the SQ
  arbiter, mostly the per-SQ lookup of its CQ's slot credit, which should be
  restructured.
- ``make coverage`` does not exist yet, so the 90 % line and branch target is
  unmeasured.

Features not yet built or not yet verified at the top level
-----------------------------------------------------------

- The firmware descriptor fetch and firmware transfers for routed commands
  are built but no top-level test runs them.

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
- The reference model can predict DNR, and its check stays off until the
  verification side turns it on against the DNR column of the status table.
- ``top_cqe_write_error_delete`` takes the CQ tail when firmware reads
  EvtCqeWriteError, so a CQE write whose AW was taken between the failed B
  and that read would not be caught.
- The unit testbenches were written by the designers of their units. Only the
  top-level testbench was written without reading the RTL.
- Mutant m28 is waived by argument, not by an ``eqy`` or ``mcy`` proof.
- The completion engine pending lists have no formal proof yet.
- Transfers are served in the order the block takes them, with no share per
  tag, so a short Read behind a long one waits as long as the back end's own
  transfer order makes it. The block bounds only the wait once a transfer is
  offered (Transfer service in ``doc/interface.rst``).
