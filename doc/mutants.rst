Mutation testing
================

We check that the unit tests catch real faults by running them against
copies of the RTL that carry one deliberate bug each. The bugs are one-line
changes kept in ``dv/mutants.tsv``. For every row, ``make mutants`` copies
``rtl/``, ``dv/``, ``include/`` and any other folder named in a file list into
``build/mutants/<id>/``, applies the row's change there and runs the row's
tests against the copy with ``scripts/run_tests.py --root``. The product RTL
is never edited.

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
   * - ``unit``
     - unit testbench directory under ``dv/unit``
   * - ``kind``
     - ``control`` or ``data``
   * - ``tests``
     - tests that should catch the fault, unit tests first
   * - ``waiver``
     - ``-``, or the reason the row may survive

At most two rows may be waived. A waiver must give the reason, and the
mutant must be shown equivalent with ``eqy`` or ``mcy`` or by an argument
written in the column.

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
     - the line in the file no longer matches ``old``
   * - no baseline
     - a row's test fails without the fault

The target fails if a row of a joined unit has any result other than killed,
or survived with a waiver. Rows of other units are reported only.

Results
-------

The table was drawn once over all 15 units, after the completion engine
and the coalescer had landed with passing unit tests, and every unit joined
CI in the same landing. There is no top-level test list yet, so the rows
name unit tests only. The run below was made with ``make mutants`` on 8
cores and took 7 minutes and 21 seconds. Every listed test passed on the
unchanged copy.

.. list-table::
   :header-rows: 1
   :widths: 6 12 8 24 14 36

   * - Row
     - Unit
     - Kind
     - Line
     - Result
     - Caught by
   * - m01
     - cmd_parser
     - control
     - hnv_cmd_parser.sv:206
     - killed
     - ``cmd_parser_random_1``
   * - m02
     - cpl_engine
     - control
     - hnv_cpl_engine.sv:241
     - killed
     - ``cpl_add_after_last_remove``
   * - m03
     - ctx_table
     - control
     - hnv_ctx_update.sv:405
     - killed
     - ``ctx_table_random_1``
   * - m04
     - desc_walk
     - control
     - hnv_seg_walk.sv:275
     - killed
     - ``desc_walk_recovery``
   * - m05
     - dispatch
     - control
     - hnv_dispatch.sv:140
     - killed
     - ``dispatch_random_1`` (assertion)
   * - m06
     - dma_c2h
     - control
     - hnv_dma_split.sv:146
     - killed
     - ``dma_c2h_latency``
   * - m07
     - dma_h2c
     - control
     - hnv_dma_h2c.sv:89
     - killed
     - ``dma_h2c_latency``
   * - m08
     - fw_queue
     - control
     - hnv_fw_queue.sv:72
     - killed
     - ``fw_queue_random_1`` (assertion)
   * - m09
     - host_port
     - control
     - hnv_host_port.sv:59
     - killed
     - ``host_port_random`` (assertion)
   * - m10
     - irq_coalesce
     - control
     - hnv_irq_coalesce.sv:127
     - killed
     - ``coal_threshold``
   * - m11
     - queue_state
     - control
     - hnv_queue_state.sv:352
     - killed
     - ``queue_state_random_1``
   * - m12
     - recovery
     - control
     - hnv_recovery.sv:203
     - killed
     - ``recovery_random_1``
   * - m13
     - regs
     - control
     - hnv_regs.sv:532
     - killed
     - ``regs_random_1``
   * - m14
     - sq_arbiter
     - control
     - hnv_sq_arbiter.sv:162
     - killed
     - ``sq_arbiter_random_1`` (watchdog)
   * - m15
     - sq_fetch
     - control
     - hnv_sq_fetch.sv:194
     - killed
     - ``sq_fetch_random_1``
   * - m16
     - cmd_parser
     - data
     - hnv_cmd_parser.sv:156
     - killed
     - ``cmd_parser_random_1`` (assertion)
   * - m17
     - cpl_engine
     - data
     - hnv_cpl_engine.sv:522
     - killed
     - ``cpl_add_after_last_remove``
   * - m18
     - ctx_table
     - data
     - hnv_ctx_update.sv:137
     - killed
     - ``ctx_table_random_1``
   * - m19
     - desc_walk
     - data
     - hnv_desc_pool.sv:218
     - killed
     - ``desc_walk_prp`` (assertion)
   * - m20
     - dispatch
     - data
     - hnv_dispatch.sv:392
     - killed
     - ``dispatch_random_1``
   * - m21
     - dma_c2h
     - data
     - hnv_lane_shift.sv:75
     - killed
     - ``dma_c2h_latency``
   * - m22
     - dma_h2c
     - data
     - hnv_dma_h2c.sv:443
     - killed
     - ``dma_h2c_latency``
   * - m23
     - host_port
     - data
     - hnv_host_port.sv:134
     - killed
     - ``host_port_random`` (assertion)
   * - m24
     - irq_coalesce
     - data
     - hnv_irq_coalesce.sv:95
     - killed
     - ``coal_disabled``
   * - m25
     - queue_state
     - data
     - hnv_queue_state.sv:678
     - killed
     - ``queue_state_random_1`` (assertion)
   * - m26
     - recovery
     - data
     - hnv_recovery.sv:138
     - killed
     - ``recovery_random_1``
   * - m27
     - regs
     - data
     - hnv_regs.sv:253
     - killed
     - ``regs_random_1`` (watchdog)
   * - m28
     - sq_arbiter
     - data
     - hnv_sq_arbiter.sv:235
     - survived, waived
     - see below
   * - m29
     - sq_fetch
     - data
     - hnv_sq_fetch.sv:201
     - killed
     - ``sq_fetch_random_1``
   * - m30
     - desc_walk
     - data
     - hnv_desc_pool.sv:245
     - killed
     - ``desc_walk_prp``

The first run was made on the drawn table before the table was committed,
which breaks the rule that the table is committed before any run. The table
was then committed exactly as drawn. That run killed 25 rows and 4 survived,
with m28 waived. The four survivors led to the testbench checks below, and
the second run of ``make mutants`` (4 jobs, about 20 minutes on a loaded
machine) killed 29 rows, with m28 surviving under its waiver. None failed to
build, timed out or lost its line.

The Line column gives each row's line at the time of that run. The rows in
``dv/mutants.tsv`` follow later edits that move their lines.

Rows replaced later
-------------------

Later edits rewrote five mutated lines. Each of those rows became a
``# removed`` line, and ``scripts/mutants.py draw`` added a row in the same
unit. The new rows were run with ``scripts/mutants.py run``.

.. list-table::
   :header-rows: 1
   :widths: 8 40 8 24 20

   * - Row
     - Why it left
     - New row
     - Line of the new row
     - Result
   * - m05
     - ``ready_ready_o`` of the dispatcher was rewritten
     - m31
     - hnv_dispatch.sv:149
     - killed by ``dispatch_random_1`` (assertion)
   * - m31
     - ``fld_req_valid_o`` of the dispatcher was rewritten
     - m32
     - hnv_dispatch.sv:151
     - killed by ``dispatch_random_1`` (assertion)
   * - m25
     - the queue state's event FIFO moved to ``hnv_queue_events.sv``
     - m33
     - hnv_queue_state.sv:659
     - killed by ``queue_state_random_1``
   * - m10
     - the coalescer's per-vector timers were replaced by a timer scan
     - m34
     - hnv_irq_coalesce.sv:286
     - killed by ``coal_scan_all``
   * - m34
     - the coalescer's scan banks were merged into one table with a scan of
       one vector per read
     - m35
     - hnv_irq_coalesce.sv:344
     - killed by ``coal_config_under_credits``

When the pending lists moved from ``hnv_cpl_engine`` into ``hnv_cpl_list``,
the lines of m02 and m17 moved to 225 and 467 of ``hnv_cpl_engine.sv``, and
no drawn line was deleted. Both rows were run again with
``scripts/mutants.py run m02 m17`` and both were killed by
``cpl_add_after_last_remove``.

When the coalescer's tables moved into RAM, the line of m24 moved to 415 of
``hnv_irq_coalesce.sv``. The row was run again with ``scripts/mutants.py run
m24 m34`` and was killed by ``coal_disabled``. When the tables were merged
into one RAM word per vector, the line moved to 362, and ``scripts/mutants.py
run m24 m35`` killed it again with ``coal_disabled``.

When the ring pointers of the queue state moved into ``hnv_queue_ptrs``, the
line of m11 moved to 168 of ``hnv_queue_ptrs.sv`` and the line of m33 to 457
of ``hnv_queue_state.sv``, and no drawn line was deleted. Both rows were run
again with ``scripts/mutants.py run m11 m33`` and both were killed by
``queue_state_random_1``.

When the context field request stage of ``hnv_desc_fetch`` and
``hnv_seg_walk`` moved into ``hnv_fld_stage``, the line of m04 moved to 252
of ``hnv_seg_walk.sv``, and no drawn line was deleted. The text of m04 occurs
twice in the file, so the row now gives the new line. It was run again with
``scripts/mutants.py run m04`` and was killed by ``desc_walk_recovery``.

Survivors of the first run
--------------------------

- m07 resets ``active_q`` to 1, so ``buf_b_ready_o`` is high while the H2C
  engine is in reset. The testbench dropped ``buf_b_valid_i`` during reset.
  Both DMA testbenches now check that every ready and valid output is low in
  reset after its first edge.
- m26 sets bit 5 of ``fw_status_o``. The recovery testbench checked only bits
  2:0 and now checks all eight, with bits 7:5 always 0.
- m15 and m29 make the ``read_slot_ok_o`` hint to the arbiter wrong while
  ``grant_ready_o`` stays right. The SQ fetch testbench now compares the hint
  with its own count of outstanding reads per pool, offers a grant only while
  the hint allows it, and fails when an offered grant waits more than 40
  cycles.
- m28 is waived as equivalent by argument, not by ``eqy`` or ``mcy``.
  ``hnv_sq_fetch`` leaves ``FsIdle`` on every grant handshake, so
  ``grant_ready_i`` is low in the cycle after it. That is the only cycle in
  which ``fetch_seen_q`` differs, and it is read there only together with
  ``grant_ready_i``.
