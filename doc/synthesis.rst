Synthesis and layout
====================

We synthesize and lay out the block with the OpenROAD flow scripts on ASAP7,
from one configuration (``syn/config.mk``) and one SDC
(``syn/constraints.sdc``). The only clock is ``core_clock`` on ``clk_i`` at
2,083 ps (480 MHz). Every port has a maximum delay of 30% of the period and a
separate minimum delay. Timing is checked at the WC (SS Liberty) and BC (FF
Liberty) corners. All slacks are in picoseconds and all areas in square
micrometres, as Liberty area.

Every figure below was measured with ``TMPDIR=/tmp`` and ``NUM_CORES`` of 4
or less, on a clone of the commit that its table names. Each table names the
make target that produced it. Figures marked "before ``71bd0b3``" come from
runs whose commit was not recorded and which that commit wrote down.

Flow
----

``make synth`` runs the flow's synthesis and then times the netlist
(``1_synth.odb``) with OpenSTA at both corners, using
``syn/synth_timing.tcl``. The figures go to ``1_timing.log`` in the flow's log
directory. The target fails on negative setup slack at either corner, on a
refused Liberty file, or when the timing script does not finish.

- Before placement only data pins are timed. The script sets a false path
  from ``rst_ni``, because the reset is not buffered until placement.
- Hold slack after synthesis is reported but does not fail the target, since
  the clock is ideal and no hold buffers exist yet.

``make pnr`` runs the flow to the final report, times the routed design at
each corner with the extracted parasitics (``syn/final_timing.tcl``, written
to ``6_timing.log``), and then runs ``scripts/check_pnr.py``, which reads the
flow's metrics and logs. It fails when any of these is missing or out of
range:

.. list-table::
   :header-rows: 1

   * - Check
     - Source
     - Passes when
   * - Liberty read at every corner
     - every ``*.log`` of the run
     - no ``STA-1140``
   * - Setup and hold slack at WC and at BC, extracted parasitics
     - ``6_timing.log``
     - 0 or more, all four
   * - Setup slack, worst of WC and BC
     - ``finish__timing__setup__ws``
     - 0 or more
   * - Hold slack, worst of WC and BC
     - ``finish__timing__hold__ws``
     - 0 or more
   * - Global route violations
     - ``globalroute__design__violations``
     - 0
   * - Router DRC violations
     - ``detailedroute__route__drc_errors``
     - 0
   * - Antenna violations
     - ``detailedroute__antenna__violating__nets``
     - 0

Macro Liberty at both corners
-----------------------------

The fakeram7 and fakeregfile Liberty files of the PDK carry one set of
tables, and the same file used to be listed for WC and BC. OpenSTA keeps one
library per name across corners, so it refused the second read with
``STA-1140`` in every stage of every run.

``syn/config.mk`` now gives BC its own copies. ``syn/corner_libs.py`` writes
each macro Liberty to ``build/syn/lib/<macro>_BC.lib`` with the library
renamed to ``<macro>_BC`` and a first line that names the generator. The
tables are unchanged. The copies are made when the flow expands
``BC_LIB_FILES``, and a failed copy leaves a missing file in the list, which
stops the flow at ``read_liberty``.

We checked the change on ``hnv_fw_queue``, which holds twelve
``fakeregfile_32x46``:

- ``1_synth.log`` lists the BC copies and has no ``STA-1140``.
- A hold check at ``wdata_in[0]`` of a macro is reported at both corners,
  with a slack of 158.3 at each.
- With the previous configuration the same pin reported the same slack at BC.
  After the refusal OpenSTA fell back to the library read for WC, which holds
  the same tables. The change therefore removes the refusal and makes each
  corner load its own library, but it does not move a macro slack.

Full design by unit
-------------------

``make unit-stat`` reads the whole block with each unit of ``hnv_top`` kept
as a module and stops before technology mapping. The cells are therefore
generic gates (AND, OR, XOR, NOT and MUX of Yosys), which do not map one to
one onto ASAP7 cells. The flops are mapped to ASAP7 cells, so their count and
area are exact. The run took 11 minutes and 1.6 GB, against 102 minutes for
the mapped run below, which gives ASAP7 cells per unit.

.. list-table:: ``make unit-stat`` (its script, run on main ``2f621c7``)
   :header-rows: 1

   * - Unit
     - Generic cells
     - Flops
     - Macros
     - Flop area
   * - ``hnv_cmd_parser``
     - 14,626
     - 4,448
     - 0
     - 1,652
   * - ``hnv_cpl_engine``
     - 85,161
     - 10,620
     - 24
     - 3,966
   * - ``hnv_ctx_table``
     - 31,711
     - 3,523
     - 28
     - 1,307
   * - ``hnv_desc_fetch``
     - 36,599
     - 5,979
     - 10
     - 2,229
   * - ``hnv_dispatch``
     - 11,217
     - 2,878
     - 0
     - 1,050
   * - ``hnv_dma_c2h``
     - 23,677
     - 4,968
     - 4
     - 1,829
   * - ``hnv_dma_h2c``
     - 44,085
     - 10,447
     - 4
     - 3,841
   * - ``hnv_fw_queue``
     - 7,944
     - 2,744
     - 12
     - 1,002
   * - ``hnv_host_port``
     - 4,745
     - 1,539
     - 0
     - 561
   * - ``hnv_irq_coalesce``
     - 49,007
     - 5,040
     - 0
     - 1,911
   * - ``hnv_queue_state``
     - 89,559
     - 12,581
     - 8
     - 4,767
   * - ``hnv_recovery``
     - 544
     - 105
     - 0
     - 40
   * - ``hnv_regs``
     - 8,853
     - 1,871
     - 0
     - 694
   * - ``hnv_seg_walk``
     - 9,677
     - 2,045
     - 8
     - 756
   * - ``hnv_sq_arbiter``
     - 63,419
     - 2,809
     - 0
     - 1,065
   * - ``hnv_sq_fetch``
     - 19,334
     - 4,144
     - 1
     - 1,523
   * - ``hnv_top``
     - 4
     - 0
     - 0
     - 0
   * - Total
     - 500,162
     - 75,741
     - 99
     - 28,191

Main ``2f621c7`` holds the arbiter restructure, which keeps the SQ credit
flags by CQ broadcast. On ``3304535`` (RTL of main ``ca0a3ce``), before it,
``hnv_sq_arbiter`` had 142,700 generic cells and 2,367 flops,
``hnv_ctx_table`` had 60 macros, and the block had 579,503 generic cells,
75,307 flops and 131 macros. ``hnv_queue_state`` and ``hnv_cpl_engine`` are
now the largest units.

Whole-block synthesis
---------------------

Keeping the units as modules is the default of ``make synth`` for
``hnv_top`` (``syn/keep_units.tcl``), so that ``synth_stat.txt`` gives
ASAP7 cells and area per unit. The run on main ``703f70f`` (``NUM_CORES=2``,
``TMPDIR=/tmp``, at ``nice -n 10`` beside three layouts) finished in
102 minutes with a peak of 1.8 GB. Yosys took 94 of those minutes, and ABC
spent about 47 of them on ``hnv_cpl_engine`` alone. An earlier run of the
same target was stopped after 58 minutes in that mapping, which was slow
rather than stalled.

.. list-table:: ``make synth`` on main ``703f70f``, per unit
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Area
   * - ``hnv_cmd_parser``
     - 20,588
     - 4,480
     - 0
     - 3,053
   * - ``hnv_cpl_engine``
     - 93,885
     - 10,620
     - 24
     - 18,270
   * - ``hnv_ctx_table``
     - 31,207
     - 3,523
     - 28
     - 21,629
   * - ``hnv_desc_fetch``
     - 38,481
     - 5,979
     - 10
     - 13,456
   * - ``hnv_dispatch``
     - 16,460
     - 2,878
     - 0
     - 2,235
   * - ``hnv_dma_c2h``
     - 30,929
     - 4,968
     - 4
     - 5,272
   * - ``hnv_dma_h2c``
     - 59,208
     - 10,447
     - 4
     - 19,216
   * - ``hnv_fw_queue``
     - 14,318
     - 2,744
     - 12
     - 3,035
   * - ``hnv_host_port``
     - 8,036
     - 1,539
     - 0
     - 1,162
   * - ``hnv_irq_coalesce``
     - 28,372
     - 5,040
     - 0
     - 4,052
   * - ``hnv_queue_state``
     - 109,303
     - 12,581
     - 8
     - 14,845
   * - ``hnv_recovery``
     - 537
     - 105
     - 0
     - 78
   * - ``hnv_regs``
     - 11,675
     - 1,871
     - 0
     - 1,563
   * - ``hnv_seg_walk``
     - 12,349
     - 2,045
     - 8
     - 4,447
   * - ``hnv_sq_arbiter``
     - 39,069
     - 2,809
     - 0
     - 4,710
   * - ``hnv_sq_fetch``
     - 22,704
     - 4,144
     - 1
     - 5,943
   * - ``hnv_top``
     - 3
     - 0
     - 0
     - 0
   * - Total
     - 537,124
     - 75,773
     - 99
     - 122,965

The cells include flops and macros, and the area is Liberty area with the
macros. The 99 macros are 11 of ``fakeram7_256x256``, 18 of
``fakeram7_256x32``, 6 of ``fakeram7_64x28``, 52 of ``fakeregfile_128x64``
and 12 of ``fakeregfile_32x46``, with an area of 52,232. ``hnv_irq_coalesce``
is the flop version of ``703f70f``, and its restructure behind a RAM wrapper
landed later. ``hnv_regs``, ``hnv_dispatch``, ``hnv_ctx_table`` and the
context event type have also changed since.

.. list-table:: ``make synth`` on main ``703f70f``, whole block
   :header-rows: 1

   * - Quantity
     - Value
   * - Setup slack, WC
     - 305.7
   * - Setup slack, BC
     - 615.3
   * - Hold slack, WC
     - 47.9
   * - Hold slack, BC
     - -1.9

No setup path fails at either corner. The worst BC hold endpoints are the
write data pins of ``u_dma_c2h.u_stage_ram``, driven straight from flops.
They are timed with an ideal clock and no hold buffers, which clock tree
synthesis and the hold repair after it add, so this figure does not fail the
target. The same pins failed by the same 1.9 ps in the older flat run.

Six of the ten worst setup endpoints at WC are the ``s1_q`` flops of
``u_cpl_engine`` (305.7 to 367.2), three are read address pins of its
``u_entry_ram`` macros (431.8), and one is ``be_req_o[2]`` (382.0), which
``u_dispatch`` drives from ``be_rsp_i`` through the unit and so takes both
port budgets.

The ``u_cpl_engine`` paths start at the pick index of ``u_pick`` and pass a
chain of ten buffers, which ABC built for its fanout, before the read
address mux of ``u_entry_ram``. The last gate (an ``AO221x1`` with 25 loads)
takes 805 ps, so these slacks will change once the flow buffers that net
after placement.

The memory check reports 47 inferred memories. The largest is 3,264 bits
(the 64 by 51 request descriptor RAM of ``u_dma_h2c``), below
``SYNTH_MEMORY_MAX_BITS`` of 4,096, so nothing was refused. Every inferred
memory is a FIFO, a register array or a RAM tile that the wrapper keeps in
flops by design.

An older flat ``make synth``, measured before commit ``71bd0b3`` on RTL that
has changed since (127 macros, 563,040 cells), finished in 83 minutes with
setup slacks of 255.0 at WC and 581.2 at BC and the same worst paths.

Units synthesized alone
-----------------------

Every layout begins with the flow's synthesis of its unit alone, and the
synthesis report (``synth_stat.txt``) gives the ASAP7 cells, flops, macros
and Liberty area of that unit. The cells include the flops and macros.

.. list-table:: ``make pnr SYN_TOP=<unit> SYN_F=rtl/hnv.f``, synthesis step
   :header-rows: 1

   * - Unit
     - RTL of main
     - Cells
     - Flops
     - Macros
     - Area
   * - ``hnv_recovery``
     - ``703f70f``
     - 537
     - 105
     - 0
     - 78
   * - ``hnv_host_port``
     - ``703f70f``
     - 8,042
     - 1,539
     - 0
     - 1,163
   * - ``hnv_fw_queue``
     - ``703f70f``
     - 14,323
     - 2,744
     - 12
     - 3,018
   * - ``hnv_regs``
     - ``2605c8a``
     - 11,833
     - 1,905
     - 0
     - 1,589
   * - ``hnv_irq_coalesce``
     - ``5690fe3``
     - 44,338
     - 8,455
     - 0
     - 6,216

The first restructure of ``hnv_irq_coalesce`` (``5690fe3``) had about 16,000
more cells and 3,400 more flops than the version of ``703f70f`` in the
whole-block run, because each of its tables stayed below the 4,096 bits at
which ``hnv_ram_1r1w`` places a macro. The current design keeps each
vector's count, timer start and setting in one word of a single 128-word RAM,
which is one ``fakeregfile_128x64``. ``make synth SYN_TOP=hnv_irq_coalesce
SYN_F=rtl/hnv.f`` on ``859b586`` gives 8,263 cells, 1,319 flops, one macro
and an area of 1,426 (275 of it the macro), with setup slack 688.8 at WC and
1,089.2 at BC.

The queue state's ring pointers moved into ``hnv_queue_ptrs`` and lost
their reset and their clear on ``reinit``, since the create of a queue writes
them and its valid bit keeps them out of every decision until then. This took
the unit alone from 109,706 cells and an area of 14,867 to 99,851 cells and
13,942, with the same 12,581 flops (7,909 of them now without reset). The
pointer tables stay in flops for the reasons given under RAMs in
``doc/architecture.rst``.

The hardware command FIFO of ``hnv_ctx_table`` now has a place for each of
the 1,024 contexts. At 10 bits a tag the wrapper tiles it onto eight
``fakeregfile_128x64``, about 2,200 of macro area by the wrapper's shape
table, which brings the unit from 28 to 36 macros. The unit has not been
synthesized since.

The slacks below are from ``syn/synth_timing.tcl`` on the unit's
``1_synth.odb``, or from OpenSTA with the flow's corners where the row is
older than that script.

.. list-table:: ``make synth SYN_TOP=<unit> SYN_F=rtl/hnv.f``
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Area
     - WC setup slack
     - BC setup slack
     - Worst WC endpoint
   * - ``hnv_fw_queue``
     - ``76ce8cc`` (RTL of main ``5690fe3``)
     - 14,324
     - 3,018
     - 596.3
     - 804.1
     - ``ctrl_i`` to ``u_fifo.ram_count``
   * - ``hnv_irq_coalesce``
     - ``859b586``
     - 8,263
     - 1,426
     - 688.8
     - 1,089.2
     - not recorded
   * - ``hnv_queue_state``
     - ``769c330``
     - 99,851
     - 13,942
     - 546.8
     - 729.8
     - not recorded
   * - ``hnv_cmd_parser``
     - before ``71bd0b3``
     - 20,372
     - 3,024
     - 755
     - 795
     - ``ctrl_i`` to ``tag_ready_o``
   * - ``hnv_dispatch``
     - before ``71bd0b3``
     - 16,431
     - 2,220
     - 412
     - 628
     - ``ctrl_i`` to ``fw_xfer_ready_o``
   * - ``hnv_sq_arbiter``
     - before ``71bd0b3``
     - 90,298
     - 9,487
     - 207
     - 858
     - ``sq_prio_i`` to ``cq_credit_q``

No setup path fails in these units. The ``hnv_fw_queue`` area includes
twelve ``fakeregfile_32x46`` (989), and 2,650 of its 2,744 flops are
``DFFHQx4`` without reset. The RTL of ``hnv_fw_queue``, ``hnv_irq_coalesce``,
``hnv_rr_pick``, ``hnv_pkg`` and ``rtl/common`` is the same in ``20cd269``,
``8412eba`` and ``ca0a3ce``.

Layout plan
-----------

We lay out unit by unit at full size, with ``SYN_TOP`` set to one unit of
``hnv_top`` and the default ``hnv_cfg_t``. The reasons are:

- The whole block is about nine times the 60,000 cells that one layout can
  hold in the memory of these machines. A reduced ``hnv_top`` would need
  much smaller queue and context counts, which change the tables and the
  macro shapes that the RAM wrappers pick, so it would not be the netlist
  that is taped out.
- A unit alone is small enough for two cores and a few hours.

A unit alone sees the port budgets at its own ports, which is tighter than
inside ``hnv_top`` for a path that crosses units. Paths between units are
timed only in the whole-block synthesis.

The units are laid out from a queue ordered from the smallest unit
(``hnv_recovery``) to the largest (``hnv_queue_state``), each in a clean
clone of its commit with ``NUM_CORES=2``. A run starts only when 10 GB of
memory is free, because detail routing took 5.5 to 8.8 GB per unit in
earlier runs. Up to three runs went at once for the small units. From
``hnv_seg_walk`` on the limit is two, because three units of 20,000 to
60,000 cells in detail routing together could exhaust the memory. ``hnv_irq_coalesce`` was moved ahead
of the queue once its restructure landed, and each unit not yet started was
moved to the newest main whenever RTL landed.

The first three units ran on ``703f70f``. The later ones run on commits that
also carry the once-per-process BC Liberty list of ``syn/config.mk``. Before
that change the flow ran ``syn/corner_libs.py`` about 80 times in every
step, which added about 100 s of wall time to each step on the loaded
machine.

Unit layouts
------------

Instances are the placed cells and macros after routing, fill cells
excluded. The router's DRC count is after its last iteration. Run time is
wall time from the start of synthesis to the end of ``make pnr``, on a
machine with a load of 11 to 15 on its 8 cores, so it is several times the
tools' own time. Peak memory is the largest of all steps.

.. list-table:: ``make pnr SYN_TOP=<unit> SYN_F=rtl/hnv.f NUM_CORES=2``
   :header-rows: 1

   * - Unit
     - RTL of main
     - Instances
     - Utilization
     - Nets routed
     - Router DRC
     - Antenna
     - ``check_pnr.py``
     - Run time
     - Peak memory
   * - ``hnv_recovery``
     - ``703f70f``
     - 994
     - 53% of 192
     - 1,095
     - 0 after 4 iterations
     - 0
     - pass
     - 72 min
     - 1.2 GB
   * - ``hnv_host_port``
     - ``703f70f``
     - 10,254
     - 46% of 2,893
     - 10,907
     - 0 after 5 iterations
     - 0
     - pass
     - 157 min
     - 3.5 GB
   * - ``hnv_regs``
     - ``2605c8a``
     - 14,171
     - 44% of 3,961
     - 14,242
     - 0 after 5 iterations
     - 0
     - pass
     - 166 min
     - 4.4 GB
   * - ``hnv_fw_queue``
     - ``703f70f``
     - 18,397
     - 44% of 8,108
     - 18,211
     - 0 after 7 iterations
     - 0
     - pass
     - see below
     - 7.8 GB
   * - ``hnv_seg_walk``
     - ``2c8793c``
     - 14,408
     - 41% of 11,214
     - 13,818
     - 0 after 5 iterations
     - 0
     - pass
     - 112 min
     - 5.7 GB
   * - ``hnv_dispatch``
     - ``2c8793c``
     - 17,525
     - 42% of 5,654
     - 16,939
     - 0 after 5 iterations
     - 0
     - pass
     - 113 min
     - 5.3 GB
   * - ``hnv_irq_coalesce``
     - ``ae3ce7b``
     - 9,878
     - 43% of 3,567
     - 9,322
     - 0 after 5 iterations
     - 0
     - pass
     - 61 min
     - 4.4 GB

The slacks are from ``syn/final_timing.tcl``, which times ``6_final.odb``
with the extracted ``6_final.spef`` at each corner. The worst WC setup path
of ``hnv_recovery`` runs from ``cc_i[0]`` into the ``qcmd_o`` register. That
of ``hnv_host_port`` runs from ``ar_valid_i`` to ``ar_ready_o`` through the
AR arbiter, so it takes both port budgets, which it would not inside
``hnv_top``.

.. list-table:: ``make pnr``, routed slacks with extracted parasitics
   :header-rows: 1

   * - Unit
     - Setup, WC
     - Hold, WC
     - Setup, BC
     - Hold, BC
   * - ``hnv_recovery``
     - 906.7
     - 81.3
     - 1,212.0
     - 36.0
   * - ``hnv_host_port``
     - 575.0
     - 56.6
     - 716.9
     - 38.8
   * - ``hnv_regs``
     - 355.8
     - 37.5
     - 623.7
     - 37.4
   * - ``hnv_fw_queue``
     - 390.5
     - 48.0
     - 780.5
     - 10.9
   * - ``hnv_seg_walk``
     - 604.7
     - 37.0
     - 727.8
     - 9.6
   * - ``hnv_dispatch``
     - 274.9
     - 46.0
     - 576.2
     - 38.8
   * - ``hnv_irq_coalesce``
     - 368.5
     - 44.8
     - 1,074.5
     - 22.2

The ``hnv_fw_queue`` run was stopped after its fill step when a session
ended, and ``make pnr`` was started again in the same build folder, so the
flow went on from the routed database with the finish step and the final
timing. Its tools took 203 minutes in all. Its RTL differs from main
``2c8793c`` by the firmware bit that the context event type gained later, so
the routed ``ev_o`` has 104 bits against 105 now, and the unit is laid out
again on current RTL.

Earlier layouts
---------------

These two layouts were made before commit ``71bd0b3`` recorded them, with
the configuration of that time (macro Liberty refused at BC). Both units have
changed since.

.. list-table:: ``make pnr SYN_TOP=<unit> SYN_F=rtl/hnv.f``, before ``71bd0b3``
   :header-rows: 1

   * - Check
     - ``hnv_cmd_parser``
     - ``hnv_dispatch``
   * - Instances after routing
     - 24,233
     - 17,040
   * - Utilization of the core
     - 44% of 7,530 um2
     - 42% of 5,529 um2
   * - Nets routed, global route overflow
     - 23,640, none
     - 16,598, none
   * - Router DRC violations
     - 0 after 4 iterations
     - 0 after 5 iterations
   * - Antenna violations
     - 0
     - 0
   * - Setup slack, WC
     - 649.7
     - 267.3
   * - Setup slack, BC
     - 751.1
     - 565.1
   * - Hold slack, WC
     - 52.4
     - 58.6
   * - Hold slack, BC
     - 37.3
     - 38.4
   * - ``scripts/check_pnr.py``
     - pass
     - pass
   * - Run time
     - 43 min, 29 min of it in detail routing
     - 49 min, 36 min of it in detail routing
   * - Cores and peak memory
     - 3 cores, 7.7 GB
     - 2 cores, 5.5 GB

Both ran beside the full synthesis. The worst setup path of both units runs
from ``ctrl_i`` to a ready output (``tag_ready_o`` and ``fw_xfer_ready_o``)
and takes both port budgets, which it would not inside ``hnv_top``.

The routed slacks are from OpenSTA on ``6_final.odb`` with the flow's
extracted ``6_final.spef``.

Two later runs at full size, ``hnv_irq_coalesce`` on main ``20cd269`` and
``hnv_fw_queue`` on the RTL of main ``8412eba``, ended in the first pass of
detail routing without a result. The first was stopped after 81 minutes with
3,915 violations at 80% of the pass. The second ended with ``Killed`` in
the log, and what killed it was not established. Both reached global
routing with no violation. Both units are laid out again on later RTL (see
Not run).

Gate-level simulation
---------------------

``make gate`` runs the netlist of each unit in ``GATE_UNITS`` (``SYN_TOP`` by
default) in Icarus against its bench ``dv/gate/tb_gate_<name>.sv``, where
``<name>`` is the unit name without ``hnv_``. The netlist is the unit's
``1_2_yosys.v`` from ``make synth`` in ``build/syn``. ``GATE_WORK`` and
``GATE_STAGE`` select another flow work area and stage, so the routed netlist
of a layout is run with, for example::

   make gate GATE_UNITS=hnv_regs GATE_WORK=<layout clone>/build/syn GATE_STAGE=6_final

``GATE_NETLIST`` names the netlist of a single unit. Every run of the target
first checks the macro models against the RAM tile (see below).

Each bench is compiled with the ASAP7 RVT cell models and empty cells of the
flow and the macro models of ``dv/gate/models``. The benches share their
clock, reset, checks and a watchdog of 50,000 cycles through
``dv/gate/gate_common.svh``. The cells' timing checks are not simulated
(Icarus prints a ``sorry`` line for each edge-sensitive ``ifnone`` path and
drops it), so a run checks function and reset only.

Every flop and macro row starts at X and nothing is forced. A test holds
``rst_ni`` low for four cycles with the inputs known. From the first clock
edge after the release it fails on any X or Z on the unit's control outputs
(valid, ready, count, status and idle outputs). The benches of
``hnv_host_port`` and ``hnv_regs`` also fail when a valid or ready signal of
the host or register port is high while ``rst_ni`` is low. Each test then
runs a directed sequence whose expected values come from
``doc/interface.rst`` and from the unit descriptions in
``doc/architecture.rst``, and passes only on ``TEST PASSED`` with no
``ERROR`` line.

The benches of ``hnv_regs``, ``hnv_seg_walk`` and ``hnv_dispatch`` also fail
when an input handshake (a ready output, or a ready field of
``be_req_o``) is high in reset or at the first clock edge after the release.
The ``hnv_seg_walk`` and ``hnv_dispatch`` benches offer a transfer across the
release to check this. In these two benches an output that follows the
bench's own inputs in the same cycle is read 100 ps after the falling edge,
because the zero-delay cells take several delta cycles to settle.

Verilator then runs the same bench on the RTL of ``SYN_F`` with assertions
on. That run must pass as well and end on the same cycle as the netlist run.
Most waits in the benches end on the handshake they wait for, so a netlist
that answered one of those a cycle early or late would end on another cycle.

Macro models
~~~~~~~~~~~~

``dv/gate/models`` holds one file for each macro that the RAM wrappers can
pick (nine fakeram7 and three fakeregfile), with the pin names and widths of
the macro Liberty and LEF in the flow's ASAP7 platform. The files share two
cores, ``hnv_gate_ram_sp`` and ``hnv_gate_ram_1r1w``. They behave as follows:

- A fakeram7 writes ``wd_in`` when ``ce_in`` and ``we_in`` are high and reads
  when only ``ce_in`` is high. A fakeregfile writes the bits set in
  ``wmask_in`` and reads on ``ren_in``.
- The read word appears after the clock edge of the read. This is the
  one-cycle latency of the Liberty, whose read data is timed from the rising
  clock edge, and of ``hnv_ram_tile``.
- The read word is X after every cycle without a read, as in the RTL view of
  the tile. A fakeram7 write cycle counts as a cycle without a read.
- A row that has not been written reads X.
- A fakeregfile read of the row written at the same edge returns the old
  word.
- An unknown enable or address makes every row it could have written X.

``tb_gate_ram_models`` drives ``fakeregfile_32x46`` and ``fakeram7_64x28``
beside the array view of ``hnv_ram_tile`` of the same shape for 4,000 cycles
of random reads and writes, and compares the read words bit for bit, X
included. The fakeram7 is connected through the enable and address logic of
the tile's macro branch. Writes reach only the lower half of each array, so
reads of rows never written are compared too. The run had 1,036 fakeregfile
reads of written rows, 1,020 of blank rows and 31 reads of the row written at
the same edge, and it passed. It fails with the fakeregfile model changed to
hold its output after a cycle without a read, and with the fakeram7 model
changed to invert one read bit.

Results
~~~~~~~

The synthesized netlists below come from ``make synth SYN_TOP=<unit>
SYN_F=rtl/hnv.f`` on ``75c8b44`` and the commits after it, whose RTL is that
of main ``2c8793c``. The routed netlists are the ``6_final.v`` of the unit
layouts in the table above.
The RTL runs of the first five units are on main ``2c8793c``, in which the
source files of ``hnv_recovery``, ``hnv_host_port`` and ``hnv_regs`` are the
same as in the commits of their layouts. The ``hnv_seg_walk`` and
``hnv_dispatch`` runs are on ``8e6a69b``, whose sources of both units,
``hnv_pkg`` and ``rtl/common`` are those of ``2c8793c``.

The documents do not describe the pool answer to a firmware transfer, so the
``hnv_seg_walk`` bench takes its direct flag (bit 127, set when PRP2 is the
page asked for) from the source of the unit.

After the first-cycle check of ``hnv_regs`` moved to ``gate_common.svh``, we
ran the routed ``hnv_recovery``, ``hnv_host_port`` and ``hnv_regs`` netlists
again with the RTL of ``8e6a69b``, and each passed on the cycle in the table.
The ``hnv_fw_queue`` and ``hnv_irq_coalesce`` benches were run again on that
RTL alone and passed on the same cycles.

.. list-table:: ``make gate``
   :header-rows: 1

   * - Unit
     - Netlist
     - Sequence
     - Result
   * - ``hnv_host_port``
     - synthesized (8,042 cells), and routed of ``703f70f``
     - Three read sources request at once, and each AR reaches the host once
       with its fields while ARREADY is held low. R beats with IDs 64, 65, 17
       and 0 go to the SQ fetch, the descriptor fetch and DMA, each held two
       cycles by its source. AW and W from DMA and the completion engine are
       offered at once, and the W beats follow AW order. B with ID 64 goes to
       the completion engine and B with ID 3 (SLVERR) to DMA.
     - pass on both, cycle 85 as the RTL
   * - ``hnv_regs``
     - synthesized (11,833 cells), and routed of ``3073f2e`` (RTL of main
       ``2605c8a``)
     - A CAP read offered across the release of reset and taken after the
       first cycle. CAP, VS and a reserved offset. AQA, ASQ and ACQ written
       and seen at their outputs. CC with AMS kept while enabled. FwCtrl and
       CSTS. Doorbells of CQ 5 and SQ 128 and none past queue 128. A queue
       command whose B waits for ``qcmd_ready_i``. A firmware completion.
       Two events read and popped. The routed-command header and SQE dwords.
       The lost-event bit of FwStatus. SLVERR on an unmapped firmware offset
       and outside both windows.
     - pass on both, cycle 176 as the RTL, with every output known because
       every register of the unit is reset
   * - ``hnv_fw_queue``
     - synthesized (14,324 cells, twelve ``fakeregfile_32x46``), and routed
       of ``703f70f``
     - 32 routed commands in, full flag, 32 out in order with the same 530
       bits, and one firmware completion event, with the firmware transfer
       bit clear, held until ``ev_ready_i``
     - pass on both, cycle 130 as the RTL (see below for the routed
       netlist)
   * - ``hnv_irq_coalesce``
     - synthesized of ``859b586`` (8,263 cells, one ``fakeregfile_128x64``),
       and routed of ``ae3ce7b``
     - Threshold, admin vector, coalescing disabled and zero time on
       vectors 7, 0, 9 and 128, each request held four cycles before
       ``msix_ready_i``, and no request in the quiet windows
     - pass on both, cycle 318 as the RTL
   * - ``hnv_recovery``
     - routed of ``703f70f``
     - Enable held off until tags clear, the admin CQ and SQ commands checked
       and held before ``qcmd_ready_i``, CSTS.RDY, a shutdown event, and a
       disable with one unit busy, then the reinitialization pulse,
       EvtDrainDone and RDY low
     - pass, cycle 99 as the RTL
   * - ``hnv_seg_walk``
     - routed of ``2c8793c`` (eight ``fakeram7_256x32``)
     - A 4 KiB read with PRP1 at offset 4 and exactly two pages, as 4,092
       bytes and 4 bytes from PRP2. Two pages of a 12 KiB write from PRP list
       entries 0 and 1 read from the pool. An SGL Last Segment whose data
       block crosses a 4 KiB host boundary, in two transfers of one tag, so
       the second resumes from the cursor RAM. A Bit Bucket in the SQE, with
       no pool read and host address 0. A two-page firmware transfer whose
       second page the pool answers as PRP2. Every request is held two
       cycles before its ready.
     - pass on both, cycle 137 as the RTL
   * - ``hnv_dispatch``
     - routed of ``2c8793c`` (no macro)
     - A zero-length transfer request offered across the release, taken
       after the first cycle and answered as aborted with EvtBackendBreach.
       A Read command request with NSID from the namespace index. A transfer
       request with its start event, walker transfer, response and close
       event. A command response with SCT 2 and SC 81h. A request whose
       descriptors are not ready (EvtDescNotReady). A firmware transfer that
       closes at the DMA response with EvtXferDone. A disable, in which
       ``abort_all`` is high, a command request already offered stays
       offered, and a transfer request is answered as aborted with no event.
     - pass on both, cycle 107 as the RTL

The routed ``hnv_fw_queue`` netlist has a 104-bit ``ev_o``, because the
firmware bit of the context event was added after ``703f70f``. The current
bench expects 105 bits, so we ran that netlist outside the make target with
the bench of ``04038d3``, which expects 104 bits, and the current models and
shared tasks. It passed and ended on cycle 130. The RTL of ``703f70f`` was
not run with that bench.

We checked that the benches can fail. The ``hnv_host_port`` test fails with
the expected port of the ID 65 beat changed, with the expected W order
swapped, with its unreset R payload added to the outputs that must be
known, and with ``idle_o`` added to the outputs that must be low in reset.
The ``hnv_regs`` test fails with AMS expected to change while enabled.
The ``hnv_seg_walk`` test fails with the segment read back through the cursor
RAM expected at host address ``0x7_0000_1000`` instead of ``0x7_0000_1080``,
and the ``hnv_dispatch`` test fails with NSID 4 expected for namespace index
4. The first-cycle check fails when it is given ``xfer_valid_i`` of the
walker, which the bench holds high across the release. These runs were made
on scratch copies of the benches.

The following are not run:

- A gate-level bench of any other unit, and the top-level testbench on a
  netlist.
- Simulation with back-annotated delays.

Not run
-------

- Layout of ten units on current RTL. ``hnv_cmd_parser`` (``2c8793c``) was
  stopped twice in detail routing, first to free memory for the CI and
  acceptance runs and then, after it had started again from its global
  route, together with ``hnv_sq_fetch`` (``2c8793c``, also in detail routing) to keep
  the machine free for the last CI run. ``hnv_fw_queue`` (current RTL),
  ``hnv_ctx_table``, ``hnv_dma_c2h``, ``hnv_sq_arbiter``,
  ``hnv_desc_fetch``, ``hnv_dma_h2c``, ``hnv_cpl_engine`` and
  ``hnv_queue_state`` were queued and not started. ``hnv_queue_state`` and
  ``hnv_cpl_engine`` are the largest units (about 100,000 and 94,000 cells)
  and may not fit one layout at full size in the memory of these machines.
- Gate-level simulation of the units listed under Gate-level simulation.
- Whole-block synthesis of the RTL that landed after ``703f70f``, which
  includes the coalescer table, the hardware command FIFO of
  ``hnv_ctx_table`` and the queue pointers without reset.
- A reduced-size ``hnv_top``, which we decided against (see the layout plan).
