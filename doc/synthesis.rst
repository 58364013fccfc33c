Synthesis and layout
====================

We synthesize and lay out the block with the OpenROAD flow scripts on ASAP7,
from one configuration (``syn/config.mk``) and one SDC
(``syn/constraints.sdc``). The only clock is ``core_clock`` on ``clk_i`` at
2,083 ps (480 MHz). Every port has a maximum delay of 30% of the period and a
separate minimum delay. Timing is checked at the WC (SS Liberty) and BC (FF
Liberty) corners. All slacks are in picoseconds and all areas in square
micrometres, as Liberty area.

Every figure below was measured in one session with ``TMPDIR=/tmp`` and
``NUM_CORES`` of 4 or less. Each table names the make target that produced
it. Slacks after synthesis are from OpenSTA on the netlist that the target
wrote (``1_synth.odb``), with the flow's corners and parasitic estimates, and
they agree with the flow's own floorplan report where both exist.

Full design
-----------

``make synth`` (``SYN_TOP=hnv_top``, ``SYN_F=rtl/hnv.f``) completes in
83 minutes, most of it in ABC technology mapping of the flattened
netlist (525,323 nodes). The netlist is flat, so the flow gives the total only.

.. list-table:: ``make synth``
   :header-rows: 1

   * - Quantity
     - Value
   * - Cells, macros included
     - 563,040
   * - Flops
     - 74,344
   * - Area, macros included
     - 125,276
   * - Area of flops
     - 27,667
   * - Macros
     - 127
   * - Setup slack, WC
     - 255.0
   * - Setup slack, BC
     - 581.2
   * - Hold slack, WC
     - 47.9
   * - Hold slack, BC
     - -1.9 (617 endpoints)

No setup path fails at either corner. The BC hold failures are flops that
drive macro write data directly (``u_dma_c2h.fill_data_q`` into
``u_stage_ram``, and ``u_cmd_parser.ctx_new_o`` into ``u_fw_queue``). They
are timed with an ideal clock and no hold buffers, which clock tree synthesis
and the hold repair after it will add.

The ten worst setup endpoints at WC are in two units.

.. list-table:: ``make synth``, WC corner
   :header-rows: 1

   * - Startpoint
     - Endpoint
     - Slack
     - Unit
   * - ``u_pick.index_o[0]``
     - ``s1_q[25]``
     - 255.0
     - ``u_cpl_engine``
   * - ``u_pick.index_o[0]``
     - ``s1_q[23]``
     - 259.8
     - ``u_cpl_engine``
   * - ``be_rsp_i[21]``
     - ``be_req_o[2]``
     - 309.1
     - ``u_dispatch``
   * - ``u_pick.index_o[0]``
     - ``raddr_in[4]`` of seven ``u_entry_ram`` macros
     - 381.1
     - ``u_cpl_engine``

The ``u_cpl_engine`` paths start at the pick index of ``u_pick`` and pass a
chain of twelve buffers, which ABC built for its fanout, before the read
address mux of ``u_entry_ram``. The last gate (an ``OR5x1`` with 25 loads)
takes 797 ps, so these slacks will change once the flow buffers that net
after placement. The
``u_dispatch`` path runs from a port to a port through the unit, so it takes
both port budgets.

The memory check reports 47 inferred memories. The largest is 3,264 bits
(the 64 by 51 request descriptor RAM of ``u_dma_h2c``), below
``SYNTH_MEMORY_MAX_BITS`` of 4,096, so nothing was refused. Every inferred
memory is a FIFO, a register array or a RAM tile that the wrapper keeps in
flops by design.

The RAM wrappers place the following macros. The second column counts them
in the elaborated netlist and the third in the synthesized one.

.. list-table:: ``make synth``
   :header-rows: 1

   * - Unit and RAM
     - Macro
     - Elaborated
     - Synthesized
   * - ``u_sq_fetch.u_stage_ram``
     - ``fakeram7_256x256``
     - 1
     - 1
   * - ``u_desc_fetch.u_pool.u_pool_ram``
     - ``fakeram7_256x256``
     - 2
     - 2
   * - ``u_dma_h2c.u_reasm`` (four banks)
     - ``fakeram7_256x256``
     - 4
     - 4
   * - ``u_ctx_table.u_fields_ram``
     - ``fakeram7_256x32``
     - 36
     - 32
   * - ``u_desc_fetch.u_pool.u_map_ram``
     - ``fakeram7_256x32``
     - 8
     - 8
   * - ``u_seg_walk.u_cursor_ram``
     - ``fakeram7_256x32``
     - 8
     - 8
   * - ``u_queue_state.u_cq_ram``
     - ``fakeram7_256x32``
     - 2
     - 2
   * - ``u_queue_state.u_sq_ram``
     - ``fakeram7_64x28``
     - 6
     - 6
   * - ``u_cpl_engine.u_entry_ram``
     - ``fakeregfile_128x64``
     - 16
     - 16
   * - ``u_cpl_engine.u_link_ram``
     - ``fakeregfile_128x64``
     - 8
     - 8
   * - ``u_ctx_table.u_update.u_state_ram``
     - ``fakeregfile_128x64``
     - 16
     - 16
   * - ``u_ctx_table.u_tag_alloc`` free list
     - ``fakeregfile_128x64``
     - 8
     - 8
   * - ``u_dma_c2h.u_stage_ram``
     - ``fakeregfile_128x64``
     - 4
     - 4
   * - ``u_fw_queue.u_fifo.u_ram``
     - ``fakeregfile_32x46``
     - 12
     - 12

Synthesis removes the ninth column of ``u_ctx_table.u_fields_ram`` (four
``fakeram7_256x32``), because nothing reads the context field bits that it
holds. The remaining 127 macros are 7 of ``fakeram7_256x256``, 50 of
``fakeram7_256x32``, 6 of ``fakeram7_64x28``, 52 of ``fakeregfile_128x64``
and 12 of ``fakeregfile_32x46``, with a Liberty area of 52,213 um2.

Units alone
-----------

The design is far above 40,000 cells, so it is laid out unit by unit from the
same configuration and SDC. A unit alone sees the port budgets at its own
ports, which are tighter than inside ``hnv_top`` for a path that crosses
units.

.. list-table:: ``make synth SYN_TOP=<unit> SYN_F=rtl/hnv.f``
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - WC setup slack
     - BC setup slack
     - Worst WC endpoint
   * - ``hnv_cmd_parser``
     - 20,372
     - 3,024
     - 755
     - 795
     - ``ctrl_i`` to ``tag_ready_o``
   * - ``hnv_dispatch``
     - 16,431
     - 2,220
     - 412
     - 628
     - ``ctrl_i`` to ``fw_xfer_ready_o``
   * - ``hnv_irq_coalesce``
     - 28,398
     - 4,056
     - 799
     - 1,145
     - ``msix_ready_i`` to ``count_q``
   * - ``hnv_sq_arbiter``
     - 90,298
     - 9,487
     - 207
     - 858
     - ``sq_prio_i`` to ``cq_credit_q``

No setup path fails in these units. ``hnv_sq_arbiter`` alone is above 40,000
cells, and its synthesis took 28 minutes. Hold is not meaningful before clock
tree synthesis, and the worst hold slack after synthesis was positive in every
unit.

.. list-table:: ``make pnr SYN_TOP=<unit> SYN_F=rtl/hnv.f``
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

Not run
-------

- Cell count and area by unit for the full design, because the flow
  flattens it.
- Layout of every unit other than ``hnv_cmd_parser`` and ``hnv_dispatch``,
  and of a reduced-size ``hnv_top``. The other units were not laid out for
  lack of time, and ``hnv_sq_arbiter`` would need a reduced size.
- The gate-level test of the synthesized netlist in Icarus, and the check
  that every control output is known after reset from X.
