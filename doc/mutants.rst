Mutation testing
================

``make mutants`` checks that the tests catch real faults by running them
against copies of the RTL that carry one deliberate bug each. The bugs are
one-line changes kept in ``dv/mutants.tsv``. For every row the target copies
``rtl/``, ``dv/``, ``include/`` and any other folder named in a file list
into ``build/mutants/<id>/``, applies the row's change there and runs the
row's tests against the copy with ``scripts/run_tests.py --root``. The
product RTL is never edited.

The table is written once by ``scripts/mutants.py draw`` and committed before
any run. A later draw only adds rows, for example when a new unit lands. A
row leaves the table only if it does not build or its line is gone. It is
then turned into a comment line, ``# removed`` and a tab in front of the row,
so that a later draw does not pick the same line again.

Drawing the lines
-----------------

The candidate lines are the logic lines of every unit file ``rtl/hnv_*.sv``
except the package and the top. These lines are skipped:

- comments, blank lines, ``begin``, ``end``, ``else`` and ``endmodule``
- declarations, parameters, typedefs and loop headers
- instance port and parameter connections
- the reset test ``if (!rst_ni)`` of a flop, and ``unused_*`` lint sinks
- everything inside ```ifndef SYNTHESIS``, which holds the assertions

A file belongs to the unit testbench whose ``files.f`` compiles it. A file
compiled by two testbenches (``hnv_lane_shift.sv``, for example) belongs to
the first in alphabetical order, and the tests of both are run.

A line is control logic if it is an ``if`` or ``case`` condition, if it is a
counter (the assigned signal appears again on the right side with ``+`` or
``-``), or if the assigned signal name contains one of these words between
underscores: state, next, valid, ready, busy, pending, grant, credit, count,
cnt, left, remaining, head, tail, ptr, pointer, timer, done, free, halt,
flush, active, running, stop, stopped, take, fire, accept, empty, full,
idle. Every other line is datapath. A continued statement keeps the kind of
its first line.

Every unit gets one control row and one data row. The unit's lines of that
kind are ordered by ``shuf --random-source``, where the random source is a
SHA-256 stream of the fixed string ``hualalai-nvme mutants <unit> <kind>``,
so the draw repeats exactly on the same RTL. The first line in that order to
which an operator applies is taken, and lines without one are passed over.
A unit that has no line of a kind that takes a fault gives that row to the
unit with the most lines of that kind, so the table holds 15 rows of each
kind.

The fault on a line is the first operator of this list that applies to the
condition or to the right side of the assignment:

.. list-table::
   :header-rows: 1
   :widths: 30 30

   * - Old text
     - New text
   * - ``==``, ``!=``
     - ``!=``, ``==``
   * - ``&&``, ``||``
     - ``||``, ``&&``
   * - ``+ 1``, ``- 1``
     - ``- 1``, ``+ 1``
   * - ``<``, ``<=``, ``>``, ``>=``
     - ``<=``, ``<``, ``>=``, ``>``
   * - ``!x``, ``~x``
     - ``x``
   * - ``1'b1``, ``1'b0``
     - ``1'b0``, ``1'b1``
   * - an ``if`` condition or a ``?:`` select
     - ``1'b0``
   * - ``&``, ``|``
     - ``|``, ``&``
   * - ``+``, ``-``
     - ``-``, ``+``
   * - ``<<``, ``>>``
     - ``>>``, ``<<``
   * - a decimal or hex constant
     - the constant plus one, or minus one at the top of its width

Arithmetic and constants inside brackets or inside a cast width are left
alone, because a change there alters a width rather than a value and would
usually not build.

The table
---------

``dv/mutants.tsv`` is tab-separated. Its first comment line says that the
rows are deliberate test bugs. The ``# joined:`` line lists the units whose
rows gate CI. A unit is added to it in the landing where its own tests first
pass, and it is never taken off.

.. list-table::
   :header-rows: 1
   :widths: 12 50

   * - Column
     - Content
   * - ``id``
     - row name, ``m01`` upwards, never reused
   * - ``file``
     - RTL file
   * - ``line``
     - line number in that file
   * - ``old``
     - the line as committed, without its indentation
   * - ``new``
     - the faulty line
   * - ``above``
     - the nearest non-blank line above it when the row was drawn
   * - ``below``
     - the nearest non-blank line below it when the row was drawn
   * - ``unit``
     - unit testbench directory under ``dv/unit``
   * - ``kind``
     - ``control`` or ``data``
   * - ``tests``
     - tests that should catch the fault, unit tests first
   * - ``waiver``
     - ``-``, or the reason the row may survive

Edits above a row move its line, so the runner finds the line by its text
and its neighbours rather than by ``line``. Runs of white space are folded
before lines are compared, so a realigned line still matches. Of the lines
that hold ``old``, the row takes the one whose neighbours match ``above`` and
``below`` in the most places. A line that keeps one neighbour still counts,
because an edit next to a drawn line should not lose the row. The row fails
when no line with its text keeps a neighbour, when two such lines tie, or when
the text has left its file for another RTL file. It is never dropped as gone
while its text is still in the RTL. ``line`` is updated by hand when a row
has moved, and ``file`` when its line has moved to another file.

At most two rows may be waived, each with its reason in the ``waiver``
column. A survivor that no legal input sequence can expose is proved
equivalent by ``scripts/mutants.py prove <id>``. It writes the faulty file
with ``_mutant`` appended to the module name and runs every task of
``formal/mutants/<file>.sby``, whose harness compares the two modules.
Anything but a pass of every task fails.

Outcomes
--------

``make mutants`` first runs every listed test on an unchanged copy, because
a kill means nothing if the test fails anyway. It then runs ``JOBS / 2`` rows
at a time with two jobs each, and the unit tests of a row before its
top-level test. ``scripts/mutants.py run m07 m15`` runs selected rows.

.. list-table::
   :header-rows: 1
   :widths: 14 50

   * - Result
     - Meaning
   * - killed
     - a test failed, by its checker, an assertion or its cycle watchdog
   * - survived
     - every test passed
   * - no build
     - the faulty copy did not compile
   * - timeout
     - a test ran past the wall-clock limit (300 s)
   * - line gone
     - no RTL file holds ``old`` any more
   * - failed
     - ``old`` is still in the RTL, but not on one line that keeps its
       neighbours, so the row must be placed by hand
   * - no baseline
     - a row's test fails without the fault

The target fails if a row of a joined unit has any result other than killed,
or survived with a waiver. Rows of other units are reported only. A run of
the whole table also fails when the table has fewer than 30 rows or fewer
than 15 of either kind, when the ``# joined:`` line is missing or names a
unit without rows, and when a unit whose tests pass is not on that line.

Results
-------

The table holds 44 rows, 23 of control and 21 of data. Rows m37 to m41 were
placed by hand, one on each ordering rule that a top-level check had only
been shown to catch on a changed copy of the testbench (a transfer answer
after its host B, a CQE after its data B, an MSI-X after a counted CQE,
SQHD behind the returned SQE reads, and a deletion abort after its Delete
SQ). Each lists only the top-level test that kills it.

Rows m42 to m49 were placed by hand as well, one on each rule of the
requirements and the interface that no row tested:

- m42 compares the fetch stage's non-empty flag against the registered tail,
  so a fetch advance that meets a tail doorbell of its SQ clears the flag.
- m43 chains a PRP list that exactly fills its page.
- m44 flips the phase tag one entry before the CQ wraps.
- m45 takes a read slot with none free, so a 65th data read reuses an open
  ID.
- m46 counts a CQE whose B is an error toward the MSI-X vector.
- m47 checks the Bit Bucket against the wrong direction.
- m48 ends a weighted turn after HPW grants instead of HPW + 1.
- m49 lets a finished SQ deletion or resume push into a full event queue.

Each lists only the test that kills it, and together they take about 4
minutes of the mutants stage at ``JOBS=2``.

Every row was last run by ``make mutants`` in a ``.ci/run`` on a clean clone
of ``d3cecbd``, whose RTL is the RTL that ships. The run killed 43 rows, and
m28 survived under its waiver. No row ended as no build, timeout, line gone
or failed. The proof of m28 passed on ``c494ded``, whose RTL is that of
``d3cecbd`` (see Survivors), and again after the proof runner was made to
count the assertions of each task (2 in the miter, 1 in the fetch task).

.. table::

   ====  ============  =======  =========================  =================  =====================================
   Row   Unit          Kind     File                       Result             Caught by
   ====  ============  =======  =========================  =================  =====================================
   m01   cmd_parser    control  ``hnv_cmd_parser.sv``      killed             ``cmd_parser_random_1``
   m02   cpl_engine    control  ``hnv_cpl_engine.sv``      killed             ``cpl_add_after_last_remove``
   m03   ctx_table     control  ``hnv_ctx_update.sv``      killed             ``ctx_table_random_1``
   m04   desc_walk     control  ``hnv_seg_walk.sv``        killed             ``desc_walk_recovery``
   m06   dma_c2h       control  ``hnv_dma_split.sv``       killed             ``dma_c2h_latency``
   m07   dma_h2c       control  ``hnv_dma_h2c.sv``         killed             ``dma_h2c_latency``
   m08   fw_queue      control  ``hnv_fw_queue.sv``        killed             ``fw_queue_random_1`` (assertion)
   m09   host_port     control  ``hnv_host_port.sv``       killed             ``host_port_random`` (assertion)
   m11   queue_state   control  ``hnv_queue_ptrs.sv``      killed             ``queue_state_random_1``
   m12   recovery      control  ``hnv_recovery.sv``        killed             ``recovery_random_1``
   m13   regs          control  ``hnv_regs.sv``            killed             ``regs_random_1``
   m14   sq_arbiter    control  ``hnv_sq_arbiter.sv``      killed             ``sq_arbiter_random_1`` (watchdog)
   m15   sq_fetch      control  ``hnv_sq_fetch.sv``        killed             ``sq_fetch_random_1``
   m16   cmd_parser    data     ``hnv_cmd_parser.sv``      killed             ``cmd_parser_random_1`` (assertion)
   m17   cpl_engine    data     ``hnv_cpl_engine.sv``      killed             ``cpl_add_after_last_remove``
   m18   ctx_table     data     ``hnv_ctx_update.sv``      killed             ``ctx_table_random_1``
   m19   desc_walk     data     ``hnv_desc_pool.sv``       killed             ``desc_walk_prp`` (assertion)
   m20   dispatch      data     ``hnv_dispatch.sv``        killed             ``dispatch_random_1``
   m21   dma_c2h       data     ``hnv_lane_shift.sv``      killed             ``dma_c2h_latency``
   m22   dma_h2c       data     ``hnv_dma_h2c.sv``         killed             ``dma_h2c_latency``
   m23   host_port     data     ``hnv_host_port.sv``       killed             ``host_port_random`` (assertion)
   m24   irq_coalesce  data     ``hnv_irq_coalesce.sv``    killed             ``coal_disabled``
   m26   recovery      data     ``hnv_recovery.sv``        killed             ``recovery_random_1``
   m27   regs          data     ``hnv_regs.sv``            killed             ``regs_random_1`` (watchdog)
   m28   sq_arbiter    data     ``hnv_sq_arbiter.sv``      survived, waived   proved equivalent (see Survivors)
   m29   sq_fetch      data     ``hnv_sq_fetch.sv``        killed             ``sq_fetch_random_1`` (assertion)
   m30   desc_walk     data     ``hnv_desc_pool.sv``       killed             ``desc_walk_prp``
   m32   dispatch      control  ``hnv_dispatch.sv``        killed             ``dispatch_random_1`` (assertion)
   m33   queue_state   data     ``hnv_queue_state.sv``     killed             ``queue_state_random_1``
   m35   irq_coalesce  control  ``hnv_irq_coalesce.sv``    killed             ``coal_config_under_credits``
   m36   cmd_parser    data     ``hnv_cmd_parser.sv``      killed             ``cmd_parser_random_1``
   m37   dma_c2h       data     ``hnv_dma_xfer.sv``        killed             ``top_xfer_order``
   m38   ctx_table     control  ``hnv_ctx_update.sv``      killed             ``top_cpl_cmd_response_before_last_transfer_response``
   m39   irq_coalesce  control  ``hnv_irq_coalesce.sv``    killed             ``top_strict_reads_ahead``
   m40   queue_state   control  ``hnv_queue_ptrs.sv``      killed             ``top_resume_before_reads_return``
   m41   queue_state   data     ``hnv_queue_state.sv``     killed             ``top_resume_before_reads_return``
   m42   queue_state   data     ``hnv_queue_ptrs.sv``      killed             ``queue_state_collide`` (assertion)
   m43   desc_walk     control  ``hnv_desc_list.sv``       killed             ``desc_walk_prp``
   m44   cpl_engine    data     ``hnv_cpl_engine.sv``      killed             ``cpl_wrap_phase`` (watchdog)
   m45   dma_h2c       control  ``hnv_dma_h2c.sv``         killed             ``dma_h2c_latency`` (assertion)
   m46   cpl_engine    control  ``hnv_cpl_engine.sv``      killed             ``cpl_b_error`` (assertion)
   m47   desc_walk     control  ``hnv_desc_fill.sv``       killed             ``desc_walk_sgl``
   m48   sq_arbiter    control  ``hnv_sq_arbiter.sv``      killed             ``sq_arbiter_random_1``
   m49   queue_state   data     ``hnv_queue_events.sv``    killed             ``top_finish_full_event_queue`` (assertion)
   ====  ============  =======  =========================  =================  =====================================

Five rows are removed, because edits rewrote their lines. The text of each is
in no RTL file now, and it was in none at the commit that removed the row.

.. table::

   ====  =======  ===================================================================
   Row   New row  Line that was rewritten
   ====  =======  ===================================================================
   m05   m31      ``ready_ready_o`` of the dispatcher
   m31   m32      ``fld_req_valid_o`` of the dispatcher
   m25   m33      ``evt_for_finish`` of the queue state, when its event queue moved
                  to ``hnv_queue_events.sv``
   m10   m34      the coalescer's per-vector timers, replaced by a timer scan
   m34   m35      the coalescer's scan banks, merged into one table
   ====  =======  ===================================================================

Survivors
---------

Earlier survivors led to these testbench checks, which now kill their rows:

- m49 survived the queue-state unit tests and ``top_delete_meets_traffic``,
  because no test filled the event queue and the doorbell check queue before
  a deletion finished. ``top_finish_full_event_queue`` fills both with
  refused doorbells while firmware takes no event, then deletes SQ 1.
  FwEvtCount must read 32 and FwStatus bit 5 stay clear for 2,000 cycles, and
  EvtSqDeleted must follow the 36 doorbell events once firmware takes them.
  The assertion ``a_loss_only_doorbell`` fires first. With it removed on a
  scratch copy, the FwStatus and EvtSqDeleted checks fail as well.

- m07 resets ``active_q`` to 1, so ``buf_b_ready_o`` is high while the H2C
  engine is in reset. Both DMA testbenches check that every ready and valid
  output is low in reset after its first edge.
- m26 sets bit 5 of ``fw_status_o``. The recovery testbench checks all eight
  bits, with bits 7:5 always 0.
- m15 and m29 make the ``read_slot_ok_o`` hint to the arbiter wrong while
  ``grant_ready_o`` stays right. The SQ fetch testbench compares the hint
  with its own count of outstanding reads per pool, offers a grant only while
  the hint allows it, and fails when an offered grant waits more than 40
  cycles.

m28 is the one waived row. It sets ``fetch_seen_q`` to 1 instead of 0 on a
grant handshake. The flop is read only together with ``grant_ready_i``, to
end the mask of the granted SQ, and the two versions differ only in the cycle
after the handshake. ``hnv_sq_fetch`` takes one grant at a time and leaves
``FsIdle`` on every handshake, so its ready is low in that cycle. A reinit
that comes with the handshake takes priority over the line in both versions.
No test can reach the difference, because no legal fetcher raises ready
there. The row
survived its own tests, the five queue state unit tests (which compile the
arbiter) and the top-level tests ``top_qd1_read``, ``top_random_many_a``,
``top_urgent_latency_s1``, ``top_wrr_weights``, ``top_rr_shares``,
``top_arb_burst`` and ``top_hol_blocking``.

``scripts/mutants.py prove m28`` runs the two tasks of
``formal/mutants/sq_arbiter.sby``. Both passed on ``c494ded`` in 10 minutes
on one core, beside a layout.

.. list-table::
   :header-rows: 1
   :widths: 10 50 20

   * - Task
     - What is proved
     - Engine
   * - ``miter``
     - ``grant_valid_o`` and ``grant_o`` of the arbiter and its faulty copy
       are equal in every cycle, for all inputs and every ready sequence that
       keeps the fetcher's rule, at the full size of ``HnvDefaultCfg``
     - ABC ``scorr -F 2`` then ``pdr``, unbounded
   * - ``fetch``
     - ``grant_ready_o`` of ``hnv_sq_fetch`` is low in the cycle after every
       grant handshake that came without a reinit, with the staging RAM
       macro returning free data
     - ``smtbmc`` k-induction, unbounded

In ``hnv_top`` the arbiter's ``grant_ready_i`` is the fetcher's
``grant_ready_o``, and both units share ``rst_ni`` and ``ctrl_i``, so the two
tasks together make m28 equivalent in the block.

The proof is a miter in SymbiYosys rather than an ``eqy`` run. ``eqy`` pairs
``fetch_seen_q`` of the two copies by name and reports the partition that
drives it as not equivalent, because its next value on a handshake differs
whatever the fetcher does. The rule that hides the difference spans two
units and two cycles, which an ``eqy`` partition cannot hold.

ABC closes the miter in ``scorr``, so we checked once by hand that the
harness can fail. These runs are not kept as tasks. A BMC run of the miter
without the rule, at three queues, finds the outputs of m28 apart at step 16.
A BMC run with the rule at full size finds those of m14, which the tests
kill, apart at step 7.
