Synthesis and layout
====================

We synthesize and lay out the block with the OpenROAD flow scripts on ASAP7,
from one configuration (``syn/config.mk``) and one SDC
(``syn/constraints.sdc``). The only clock is ``core_clock`` on ``clk_i`` at
2,083 ps (480 MHz). Every port has a maximum delay of 30 % of the period and
a separate minimum delay. Every input but the clock is driven by a
``BUFx2_ASAP7_75t_R``, and every output carries 4 fF, about four BUFx2 input
pins and their wire. Timing is checked at the WC (SS Liberty) and BC (FF
Liberty) corners. Slacks are in picoseconds and areas in square micrometres of
Liberty area. Every run uses ``TMPDIR=/tmp`` and ``NUM_CORES`` of 4 or less.

Flow
----

``make synth`` runs the flow's synthesis and then times ``1_synth.odb`` with
OpenSTA at both corners (``syn/synth_timing.tcl``, written to
``1_timing.log``). It fails unless the setup slack of each corner is a
number of 0 or more (an INF slack means no path was timed), on a refused
Liberty file, or when the timing script does not finish.

- Before placement only data pins are timed. The script sets a false path
  from ``rst_ni``, because the reset is not buffered until placement.
- Hold slack after synthesis is reported and does not fail the target,
  because the clock is still ideal and no hold buffers exist yet.
- For ``hnv_top`` the units are kept as modules (``syn/keep_units.tcl``), so
  ``synth_stat.txt`` gives ASAP7 cells and area per unit.

``make unit-stat`` reads the whole block with each unit kept as a module and
stops before technology mapping. Its cells are generic Yosys gates, which do
not map one to one onto ASAP7 cells. Its flops are mapped, so their count and
area are exact. It takes about a tenth of the time of ``make synth``, and it
stops when a unit's cell types do not add up to its cell count or a flop is
left unmapped.

``make pnr`` lays out the 16 units of ``hnv_top`` (Layout plan) through
``scripts/pnr_units.py``. It stops at once when the list lacks a unit that
``rtl/hnv_top.sv`` instantiates. Each unit runs in three steps, and a unit
fails at its first failed step:

- ``make pnr-step PNR_STEP=grt`` runs the flow from synthesis to global
  route.
- ``make pnr-unit`` runs the flow on to the final report, times the routed
  design at each corner with the extracted parasitics
  (``syn/final_timing.tcl``, written to ``6_timing.log``) and runs
  ``scripts/check_pnr.py`` (below).
- ``make gate`` runs the unit's gate-level testbench on the routed
  ``6_final.v`` (Gate-level simulation).

The units run side by side, at most ``PNR_JOBS`` (3) at a time, while the
detail routes of the running units fit the memory budget (``PNR_MEM_GB``, by
default 90 % of the memory free at the start). The detail route of each
unit is taken at the peak of its last layout, rounded up, and every other
step at 2 GB. Detail routing holds most of the memory and hardly grows with
its threads (16.2 GB with 3 and 16.8 GB with 4 for ``hnv_dma_h2c``), so it
runs with every core (``PNR_ROUTE_CORES``) and the other steps with 2
(``PNR_CORES``). A detail route that does not fit holds back the smaller
detail routes behind it, so that they cannot keep it waiting. Once every
unit has run, ``make pnr`` runs ``make gate SYN_TOP=hnv_top`` on the netlist
of ``make synth`` (Whole-block netlist), and it fails when any unit or that
run fails. The driver writes one log per unit and step in
``build/syn/pnr`` and ends with a table of units, results, run times and
peak memory.

``scripts/check_pnr.py`` checks a unit's log folder. The timing run also
writes the SDC as OpenSTA read it (``6_timing.sdc``) and the port list
(``6_timing_ports.txt``) to that folder. A check fails when its source is missing or a line of it does not parse:

.. table::

   ==============================  =======================================  ============================
   Check                           Source                                   Passes when
   ==============================  =======================================  ============================
   Every step ran, in order        ``.log`` and ``.json`` of each step      all there, none older than
                                                                            the step before, no
                                                                            ``.tmp.log``
   Liberty read at every corner    every ``*.log``                          no ``STA-1140``
   Every step ended without error  every ``*.log``                          no error line
   Global route violations         ``globalroute__design__violations``      0
                                   in ``5_1_grt.json``
   Router DRC violations           ``detailedroute__route__drc_errors``     0
                                   in ``5_2_route.json``
   Antenna violations              ``detailedroute__antenna__``             0
                                   ``violating__nets`` in
                                   ``5_2_route.json``
   Setup and hold slack, worst of  ``finish__timing__setup__ws`` and        0 or more
   WC and BC                       ``..hold__ws`` in ``6_report.json``
   Power grid of VDD and VSS       ``6_report.log``                         ``PSM-0040`` and an IR
                                                                            report for each net, no PSM
                                                                            warning
   Corner libraries                ``read_liberty`` lines of                WC reads SS and BC reads FF
                                   ``6_timing.log``                         cell libraries, no other
                                                                            corner
   Setup and hold slack at WC and  ``6_timing.log``                         all four a number of 0 or
   BC, extracted parasitics                                                 more
   Every net routed                ``design_is_routed`` in                  1
                                   ``6_timing.log``
   Every load on its net's route   ``report_parasitic_annotation`` in       0 partially unannotated
                                   ``6_timing.log``                         drivers
   Every endpoint constrained      ``check_setup`` in ``6_timing.log``      no unclocked flop,
                                                                            unconstrained endpoint, port
                                                                            without delay or loop
   Clock                           ``6_timing.sdc``                         one clock, ``core_clock`` of
                                                                            2,083 ps
   Port delays                     ``6_timing.sdc`` and                     a minimum and a maximum
                                   ``6_timing_ports.txt``                   delay at both edges,
                                                                            relative to ``core_clock``,
                                                                            on every port but the clock
                                                                            and the supplies
   No other constraint             ``6_timing.sdc``                         only the commands of
                                                                            ``syn/constraints.sdc``
   ==============================  =======================================  ============================

Some of these checks need a word of explanation:

- ``design_is_routed`` finds only a net that has no wire at all. A wire that
  misses one of its loads still counts as routed, and the router's DRC count
  does not show it either. Extraction then leaves that load out of the
  driver's parasitic network, which is why the partially unannotated drivers
  are counted. Drivers without any parasitics are not counted. In the layouts
  checked they were inputs without loads and the clock tree's dummy loads
  (``clkload``).
- The final report stops on a PSM error but only warns on some faults of the
  grid, and it skips the analysis when the platform names no supply voltage.
  So each supply net must be reported as connected and analysed.
- A timing exception or any other command outside ``syn/constraints.sdc``
  fails the check until it is added to ``scripts/check_pnr.py`` with its
  reason.
- The step order is taken from the file times, so a log folder that is
  copied to be checked again must keep them (``cp -a``).

``make pnr SYN_TOP=<unit>`` (with ``SYN_F=syn/hnv_reduced.f`` chosen for
the ``_reduced`` wrappers) or ``PNR_UNITS='<unit> ...'`` lays out only the
units named, and then skips the whole-block netlist. ``SYN_TOP``, ``SYN_F``
and ``SYN_PARAMS`` select another block, file list or parameter set for
``make synth`` and ``make pnr-unit``, from the same configuration and SDC.

Macro Liberty at BC
~~~~~~~~~~~~~~~~~~~

The fakeram7 and fakeregfile Liberty files of the PDK carry one set of
tables. OpenSTA keeps one library per name across corners, so listing the
same file for WC and BC made it refuse the second read with ``STA-1140``. For
BC, ``syn/corner_libs.py`` therefore writes each macro Liberty to
``build/syn/lib/<macro>_BC.lib`` with the library renamed to ``<macro>_BC``
and the tables unchanged. The copies are made once per flow process, when
the flow expands ``BC_LIB_FILES``. A failed copy leaves a missing file in the
list, which stops the flow at ``read_liberty``. The copies remove the refusal
and do not move a macro slack, because the tables are the same.

Layout plan
-----------

We lay out unit by unit, with ``SYN_TOP`` set to one unit of ``hnv_top`` and
the default ``hnv_cfg_t`` except in the three units below, for these reasons:

- The whole block is about nine times the 60,000 cells that one layout can
  hold in the memory of these machines.
- A reduced ``hnv_top`` would need much smaller queue and context counts,
  which change the tables and the macro shapes that the RAM wrappers pick, so
  it would not be the netlist that is taped out.
- A unit alone fits two cores and a few hours.

A unit alone sees the port budgets at its own ports, which is tighter than
inside ``hnv_top`` for a path that crosses units. Paths between units are
timed only in the whole-block ``make synth``.

At full size, ``hnv_queue_state`` (88,358 cells) and ``hnv_cpl_engine``
(85,107) are above the 60,000 cells that one layout holds, and
``hnv_sq_arbiter`` (44,183) is above the 40,000 past which the requirements
allow a reduced size. Its detail route at full size was stopped twice by the
memory of a shared machine. We lay out the three with ``num_queues`` of 33
(the admin pair and 32 I/O pairs) and every other field of ``hnv_cfg_t`` at
its default. Their size follows the queue count, because their per-queue
pointers, flags, credits and list heads are flops. At 33 queues the queue
state has 44,345 cells, the completion engine 39,298 and the arbiter
14,864. None of the three reads ``num_vectors``, and ``num_ctx`` stays at
1,024, so the entry and link RAMs of the completion engine keep their 24
``fakeregfile_128x64``. The flow cannot take a struct literal in
``SYN_PARAMS``, so ``syn/hnv_reduced.f`` adds a wrapper for each unit
(``hnv_queue_state_reduced``, ``hnv_cpl_engine_reduced`` and
``hnv_sq_arbiter_reduced``). The wrapper sets ``num_queues`` from its
``NumQueues`` parameter and passes every port straight through. The ports keep
their full-size widths, because the package sizes them from the default
configuration. A layout is run with, for example::

   make pnr SYN_TOP=hnv_queue_state_reduced SYN_F=syn/hnv_reduced.f NUM_CORES=2

The reduced units keep every table, stage and FIFO with fewer entries. They
differ from the netlist that is taped out in two ways:

- The queue index is 6 bits instead of 8, so each per-queue select and read
  multiplexer of the unit's own tables has a quarter of its full-size inputs.
  A read of a per-queue input port keeps its 129 inputs, for example the
  completion engine's read of ``sq_cqid_i`` by SQID, and per-queue output
  bits of queues 33 to 128 are driven as 0. The worst WC setup path
  of the completion engine (the ``u_pick`` index to ``s1_tag_q``) has
  363.2 ps of slack at 33 queues and 113.8 ps at full size.
- The SQ and CQ configuration RAMs of the queue state (33 by 64 and 33 by 61
  bits) are under the 4,096 bits that the RAM wrappers keep in flops. The
  reduced unit therefore has no macro where the full-size unit has four
  ``fakeram7_256x32``. At 65 queues the SQ RAM is one ``fakeram7_128x64``
  and the CQ RAM is still in flops, but the unit has 64,660 cells.

Full-size timing of these three units comes only from ``make synth`` of each
unit and of the whole block. A reduced layout shows that the structure of
the unit routes and meets timing at 480 MHz at both corners, not that the
full-size unit does.

``syn/config.mk`` floorplans every unit at 40 % utilization with a macro
halo of 2 um, except three units whose macros take most of their area:

.. table::

   ====================  ===========  =====  =====================================
   Unit                  Utilization  Halo   Reason
   ====================  ===========  =====  =====================================
   ``hnv_dma_h2c``       60 %         2 um   At 40 % most of the die is empty,
                                             and the detail router's memory grows
                                             with the die.
   ``hnv_desc_fetch``    50 %         4 um   At 2 um detailed placement left clock
                                             buffers unplaced between macros.
   ``hnv_ctx_table``     45 %         4 um   As the descriptor prefetch, and at
                                             50 % five of its 4,027 hold buffers
                                             found no place.
   ====================  ===========  =====  =====================================

After macro placement the rows are cut 2 um around each macro, as the ASAP7
platform does, and every row piece shorter than 10.8 um is then removed
(``syn/tapcell.tcl``). The M5 power straps of the platform's grid come in
VDD and VSS pairs 5.4 um apart, so a piece narrower than that between two
macros can lie between two pairs and reach neither. A 4 um wide strip of
such pieces in the context table left 199 cells without VSS (Layouts that
did not pass). In the context table the macro placement leaves 6,208 of its
6,647 row pieces under 10.8 um, and 439 rows remain. In the completion
engine, both DMA units and every unit without macros no row piece is that
short, so the rule changes nothing there. ``syn/short_rows.tcl`` counts
them on a unit's ``2_2_floorplan_macro.odb``.

The layouts of the Unit layouts table below ran each in a clean clone of its
commit with ``NUM_CORES`` of 2 or 3. Detail routing holds most of the memory of a layout. It grows with
the instances and even more with the macros: 8.8 GB for ``hnv_sq_fetch``
(26,452 instances, one macro) and 16.5 GB for the completion engine at 33
queues (39,298 cells, 24 macros) in its third iteration. So a unit with many
macros needs the 24 GB of these machines nearly to itself.

Gate-level simulation
---------------------

``make gate`` runs the netlist of each unit in ``GATE_UNITS`` (``SYN_TOP`` by
default) in Icarus against its testbench ``dv/gate/tb_gate_<name>.sv``, where
``<name>`` is the unit name without ``hnv_``. The netlist is the unit's
``1_2_yosys.v`` in ``build/syn``. ``GATE_WORK`` and ``GATE_STAGE`` select
another flow work area and stage, so a routed netlist is run with, for
example::

   make gate GATE_UNITS=hnv_regs GATE_WORK=<layout clone>/build/syn GATE_STAGE=6_final

``GATE_NETLIST`` names the netlist of a single unit. Each testbench is
compiled with the ASAP7 RVT cell models and empty cells of the flow and the
macro models of ``dv/gate/models``. The testbenches share their clock, reset,
checks and a watchdog of 50,000 cycles through ``dv/gate/gate_common.svh``.
The cells' timing checks are not simulated (Icarus drops each edge-sensitive
``ifnone`` path with a ``sorry`` line), so a run checks function and reset
only.

- Every flop and macro row starts at X and nothing is forced. ``rst_ni`` is
  held low for four cycles with the inputs known.
- From the first clock edge after the release, any X or Z on a control
  output (valid, ready, count, status and idle outputs) fails the test.
- The ``hnv_host_port`` and ``hnv_regs`` testbenches also fail when a valid
  or ready of the host or register port is high in reset. Those of
  ``hnv_regs``, ``hnv_seg_walk`` and ``hnv_dispatch`` fail when an input
  handshake is high in reset or at the first edge after the release, and
  offer a request across the release to check it.
- The ``hnv_sq_fetch``, ``hnv_ctx_table`` and ``hnv_dma_c2h`` testbenches
  fail when a valid or ready output of the unit is high in reset, except
  ``grant_ready_o`` and ``tag_valid_o``, which the architecture lets stay
  high (see Reset in the architecture). They offer a grant, a tag request
  and a segment across the release, which the unit may take at the first
  edge after it, and fail unless it is taken exactly once. The tag taken
  there must be tag 0.
- Each test then runs a directed sequence whose expected values come from
  the interface specification and the unit descriptions of the architecture,
  and passes only on ``TEST PASSED`` with no ``ERROR`` line.
- Verilator then runs the same testbench on the RTL with assertions on. That
  run must pass and end on the same cycle as the netlist run.

In the ``hnv_seg_walk`` and ``hnv_dispatch`` testbenches an output that
follows the testbench's own inputs in the same cycle is read 100 ps after the
falling edge, because the zero-delay cells take several delta cycles to
settle. The documents do not describe the pool answer to a firmware transfer,
so the ``hnv_seg_walk`` testbench takes its direct flag (bit 127, set when
PRP2 is the page asked for) from the unit's source.

.. table::

   ====================  ====================================================================
   Testbench             Sequence
   ====================  ====================================================================
   ``hnv_host_port``     Three read sources at once with ARREADY low, R beats of IDs 64, 65,
                         17 and 0 routed and held two cycles, AW and W from DMA and the
                         completion engine at once with W in AW order, B of ID 64 and of
                         ID 3 (SLVERR)
   ``hnv_regs``          A CAP read across the release, then the routed-command header and
                         SQE and FwEvtTake reading 0 with ``rcmd_i`` at X, CAP, VS, a
                         reserved offset, AQA, ASQ, ACQ, CC with AMS kept while enabled,
                         FwCtrl, CSTS, doorbells of CQ 5 and SQ 128 and none past 128, a
                         queue command held on ``qcmd_ready_i``, a firmware completion,
                         events, three events taken in order by FwEvtTake and a take of the
                         empty queue that removes nothing, the routed-command header and SQE
                         and both reading 0 once popped, FwStatus lost-event bit, SLVERR
                         outside the windows, and each of the four handoff writes held by
                         its unit while FwEvtTake, CAP and its own register are read and a
                         doorbell waits until after its B
   ``hnv_fw_queue``      32 routed commands in, full flag, 32 out in order with the same 530
                         bits, and one firmware completion event held until ``ev_ready_i``
   ``hnv_irq_coalesce``  Threshold, admin vector, coalescing disabled and zero time on
                         vectors 7, 0, 9 and 128, each request held four cycles, and no
                         request in the quiet windows
   ``hnv_recovery``      Enable held off until tags clear, admin CQ and SQ commands held on
                         ``qcmd_ready_i``, CSTS.RDY, a shutdown event, and a disable with one
                         unit busy, then reinitialization, EvtDrainDone and RDY low
   ``hnv_seg_walk``      PRP1 at offset 4 over exactly two pages, two PRP list pages from
                         the pool, an SGL data block across a 4 KiB host boundary resumed
                         from the cursor RAM, a Bit Bucket, and a two-page firmware transfer
   ``hnv_dispatch``      A zero-length transfer across the release, a Read command request,
                         a transfer with its events, SCT 2 SC 81h, EvtDescNotReady, a
                         firmware transfer, and a disable with ``abort_all``
   ``hnv_sq_fetch``      A grant across the release, SQE reads cut by the posted SQEs, by a
                         4 KiB page end and by the queue end, SLVERR on a read (halt,
                         EvtSqeFetchError, SQEs dropped), a grant with nothing posted, the
                         unused part of each grant in one cycle by the AR's first cycle,
                         each staging slot in the cycle after its SQE is taken, a dropped
                         read's returns in one cycle after its last beat with its CQ slots
                         on ``sq_count_dec_o`` alone, and the sums of every return
   ``hnv_ctx_table``     Tag 0 in the first cycle after the release, a hardware Read with
                         its prefetch command and field read, transfer starts refused
                         before the descriptors, before the command request, out of order
                         and past the data length, a command response held while a
                         transfer is open, one data phase end, an error completion and a
                         routed completion with DW0 (a second one ignored) without a data
                         phase end, field reads on all three clients with SQID, CID, pool
                         and routed flag as 0, tags 1 and 2 in order after tag 0 was
                         freed, context frees only after a CQE's B, SQ idle flags, and tag
                         0 again in the cycle after a reinit
   ``hnv_dma_c2h``       A segment across the release cut at a 512-byte host block and
                         staged whole before its two writes are taken, a Bit Bucket, a
                         segment cut at a 4 KiB buffer boundary with one write's W taken
                         before its AW and the next write's AW before its W, lane shift
                         and strobes of each write, write IDs 0 to 3 with B in reverse
                         order, a buffer SLVERR on a firmware transfer, and a host SLVERR.
                         Every write's AW is offered at least three cycles ahead of its
                         first W beat, and W follows AW order
   ``hnv_queue_state``   At 33 queues: the admin CQ across the release and the admin SQ,
                         doorbells ignored before CSTS.RDY, an SQ tail in the ready vector
                         in n + 3 and a fetch advance out of it in n + 2, lookups in t + 2,
                         SQ head reads in n + 1, refused tails (above the size, past a full
                         ring), CQ head doorbells across a wrap, EvtDoorbellReg and empty
                         known lookups of queues never created, a fifth doorbell event
                         lost, SQ and CQ deletion, creates again from pointers at 0, a halt
                         with a later fetch advance dropped, a resume held by the drop
                         flag, and stop and reinit
   ``hnv_cpl_engine``    At 33 queues, a completion across the release for a CQ never
                         created, taken once and never written, CQE address and fields on CQs
                         0, 5 and 32 with DNR, M and CRD in place and the strobes of odd and
                         even slots, two CQs at once with both AWs before either B, CQ 5 full
                         until a head event while CQ 32 goes on, two wraps with the phase
                         flipped each time, each issue only with a free slot, the SQ head
                         read, lookup answer and issued tail in their stated cycles, CQE done
                         and credit exactly one cycle after each OKAY B, no credit with
                         interrupts off, and not idle while a B is owed
   ``hnv_cmd_parser``    An admin SQE across the release, the namespace table, each route to
                         firmware (admin SQ, fused, other opcode, Flush of NSID FFFFFFFFh,
                         route bit), SC 08h, 0Bh, 02h (PSDT, MDTS at both LBA sizes), 80h
                         (carry into the high word) and 13h (one page, two pages, list),
                         360 random SQEs against a reference decode with random tag and
                         ready gaps, a full routed-command FIFO, a stop with a routed
                         command waiting, reinit, and a reset that clears the namespaces
   ``hnv_sq_arbiter``    At 33 queues, random doorbells in round robin and weighted round
                         robin, each grant's pool, read slot and count against the pools
                         and the CQ credit, strict admin and urgent classes, turns of HPW
                         + 1, MPW + 1 and LPW + 1 with a class skipped, ascending QID in
                         each class, the urgent pool lent in round robin, SQE read errors
                         with drops meeting size returns, every CQ run dry, a CQ deleted
                         and created smaller, stop and reinit, and reset
   ``hnv_desc_fetch``    Pseudo-random commands with PRP lists and SGL segments in host
                         memory, every list read against the model's prediction, the check
                         order of the interface (PRP offsets, chained list pages, SGL type,
                         granularity, segment and count, short SGL, Data Transfer Error on
                         a failed list read), firmware fetches, field answers, pool answers
                         against the host entries, random readies, a stop in mid-traffic,
                         reinit and a request in the first cycle after it
   ``hnv_dma_h2c``       Pseudo-random segments cut at 512-byte host blocks and 4 KiB
                         buffer pages, host reads against the model, R data reordered and
                         interleaved across IDs with SLVERR and DECERR beats, buffer
                         SLVERR, every W byte and strobe, no buffer write of data from a
                         failed read, at most 16 buffer writes open, transfer responses in
                         order per tag after the B of every write with the status of the
                         error met, a stop in mid-traffic and reinit
   ====================  ====================================================================

Each testbench was shown to fail on scratch copies with one expected value
changed (the port of the ID 65 beat or the W order of ``hnv_host_port``, AMS
of ``hnv_regs``, a host address of the ``hnv_seg_walk`` cursor read, the NSID
of ``hnv_dispatch``, the address of the first SQE read of ``hnv_sq_fetch``,
the CID of the first completion of ``hnv_ctx_table``, the buffer address of
the second write of ``hnv_dma_c2h``), and the first-cycle check fails when
given the walker's ``xfer_valid_i``, which the testbench holds high across
the release. Each check of the ``hnv_regs`` testbench on the empty
routed-command FIFO, FwEvtTake and the handoff waits was shown to fail on the
netlist of ``1b671a5``, on its own scratch copy with one expected value
changed (50 copies, among them the read-back of each handoff register on its
own and the doorbell held until after the FwFetchCtrl B). Each check of the
fetcher, context table and device-to-host DMA testbenches that follows Reset,
Pipelines, SQ arbiter and Flow control and reservations in the architecture
was also shown to fail on the netlist, on its own scratch copy with one
expected value changed (16 for the context table, 12 for the fetcher and 5
for the DMA, among them each of the four fields that read as 0, the strict
order of the unused returns before the AR, and a three-cycle AW lead raised
to four). The completion engine testbench
failed on the netlist on 21 such copies: the CQE address, the strobes, the
first phase, the phase after a wrap, the places of SQHD, SQID, DW0 and DNR,
the SQ head answer one cycle late, the issued tail one cycle late, a free
slot rule that needs two slots, six cycles between two issues of one CQ,
the AW order and both bounds below cut to 5, 3 and 4 cycles, CQE done one
cycle late, its pool, the credit vector, a credit for CQ 32, idle while a
B is owed, and a CQE for the second completion of the CQ never created.

Where the architecture gives an order but no cycle, these four testbenches
check the order alone.

- The architecture places the fetcher's sizing after the lookup answer and
  before the AR issue without a cycle for each stage. The ``hnv_sq_fetch``
  testbench therefore checks that the unused part of a grant shows on
  ``ctx_ret_o``, ``stage_ret_o`` and ``size_ret_o`` no later than the AR's
  first cycle. It arrives in that cycle, five cycles after the lookup. For a
  grant with nothing posted it checks one return in each within 12 cycles
  and no AR.
- A dropped read's returns must come after its last R beat, in one cycle,
  and before the testbench has taken the fetch error event and waited 8
  more cycles.
- After tag 0, the ``hnv_ctx_table`` testbench waits up to 16 cycles for
  each tag, because the rate of the allocator is not stated.
- One buffer burst per host write and the lowest free write ID in the
  ``hnv_dma_c2h`` testbench follow from Data buffer port in the interface
  specification and from ``hnv_slot_pool``.
- The completion engine testbench checks that a CQE is issued after its
  completion handshake and within 16 cycles of the latest of that
  handshake, the previous issue, and the create or head event that left its
  CQ a slot. The add, the two-cycle-old picker request, two picker stages,
  R0 and S1 take about seven. The CQE's AW must come after its SQ head
  answer and within 12 cycles of the later of its issue and the previous W
  handshake, twice the five stages from S2 to the AW and W register. On the
  netlist a CQE is issued 5 cycles after its handshake or the previous issue
  on its CQ, or 4 after the head event that frees its slot, and its AW is
  valid 5 cycles after the issue when the AW and W register is free.
- A completion whose CQ was never created drains without a slot, and the
  documents do not say whether it raises a CQE done. The testbench allows
  one and no more. The netlist and the RTL raise it 11 cycles after the
  completion handshake.

Macro models
~~~~~~~~~~~~

``dv/gate/models`` holds one file for each macro that the RAM wrappers can
pick (nine fakeram7 and three fakeregfile), with the pin names and widths of
the macro Liberty and LEF. They share two cores, ``hnv_gate_ram_sp`` and
``hnv_gate_ram_1r1w``.

- A fakeram7 writes ``wd_in`` when ``ce_in`` and ``we_in`` are high and reads
  when only ``ce_in`` is high. A fakeregfile writes the bits set in
  ``wmask_in`` and reads on ``ren_in``.
- The read word appears after the clock edge of the read, as the Liberty
  times it and as ``hnv_ram_tile`` does.
- The read word is X after every cycle without a read, as in the RTL view of
  the tile. A fakeram7 write cycle counts as a cycle without a read.
- A row that has not been written reads X, and a fakeregfile read of the row
  written at the same edge returns the old word.
- An unknown enable or address makes every row it could have written X.

Every run of ``make gate`` first runs ``tb_gate_ram_models``, which drives
``fakeregfile_32x46`` and ``fakeram7_64x28`` beside the array view of
``hnv_ram_tile`` of the same shape for 4,000 cycles of random reads and writes
and compares the read words bit for bit, X included. Writes reach only the
lower half of each array, so reads of blank rows are compared too. It fails
with the fakeregfile model changed to hold its output after a cycle without a
read, and with one fakeram7 read bit inverted.

Results
-------

Each table names the make target and the commit that measured it, and the
commit of the RTL it ran on where that differs. A result whose unit RTL has
changed since is marked in the last column.

Sign-off by unit
~~~~~~~~~~~~~~~~

One row per unit of ``hnv_top``. "RTL of" is the last commit that changed a
file of the unit, and a layout counts for the RTL that ships when the unit's
files have not changed since its commit. A passing layout has every net
routed, no router DRC or antenna violation and no negative setup or hold
slack at WC and BC with the extracted parasitics (``make pnr``). The slacks
are the worst of the two corners. Every layout in the table ran with the
SDC's BUFx2 drive on the inputs and 4 fF on the outputs.

.. table::

   ====================  ===========  ===========  ==================================  =====  =====
   Unit                  RTL of       Layout on    Layout result                       Setup  Hold
   ====================  ===========  ===========  ==================================  =====  =====
   ``hnv_recovery``      ``42a5fad``  ``81cfbd2``  pass                                922.7  34.4
   ``hnv_host_port``     ``c9854c9``  ``81cfbd2``  pass                                529.0  38.1
   ``hnv_regs``          ``18ce4ec``  ``83d4840``  pass                                399.5  36.9
   ``hnv_dispatch``      ``1a15e2c``  ``8872675``  pass                                190.1  36.4
   ``hnv_irq_coalesce``  ``11daf78``  ``81cfbd2``  pass                                368.7  20.8
   ``hnv_cmd_parser``    ``6bea80e``  ``83d4840``  pass                                668.9  37.7
   ``hnv_fw_queue``      ``11daf78``  ``b5fafe6``  pass                                354.1  11.1
   ``hnv_seg_walk``      ``0d49bd9``  ``81cfbd2``  pass                                577.0  15.0
   ``hnv_sq_fetch``      ``7df652d``  ``7df652d``  pass                                378.0  14.7
   ``hnv_cpl_engine``    ``f340da6``  ``3c75f1f``  pass at 33 queues                   145.2  19.4
   ``hnv_sq_arbiter``    ``90d9cb8``  ``3c75f1f``  pass at 33 queues                   107.8  30.1
   ``hnv_dma_c2h``       ``11daf78``  ``b5fafe6``  routed with no DRC, BC hold fails   87.2   -19.0
   ``hnv_dma_h2c``       ``11daf78``  ``b5fafe6``  pass                                135.0  6.9
   ``hnv_queue_state``   ``78a082b``  ``56eda21``  pass at 33 queues                   266.8  23.2
   ``hnv_desc_fetch``    ``bfd89d2``  ``559f9a7``  pass                                61.9   20.5
   ``hnv_ctx_table``     ``8c468db``  ``b5fafe6``  pass                                61.4   31.1
   ====================  ===========  ===========  ==================================  =====  =====

Whole-block synthesis
~~~~~~~~~~~~~~~~~~~~~

``make synth`` on ``559f9a7``, whose RTL is the RTL that ships, with
``NUM_CORES=1`` took 70 minutes and a largest process of 1.3 GB, beside two
layouts and test runs at a load of 10 to 20 on the 8 cores.

.. table::

   ==============  =====  =====
   Slack           WC     BC
   ==============  =====  =====
   Setup           104.1  657.5
   Hold            47.8   -1.9
   ==============  =====  =====

No setup path fails. The BC hold figure is before clock tree synthesis and
hold repair, with an ideal clock, and does not fail the target. The worst WC
setup path runs from the ``u_pick`` index of ``u_cpl_engine`` to
``s1_tag_q``, and 804 ps of it is one AO221 cell that drives 25 loads before
placement buffers it. The layout of the completion engine at 33 queues
times the same path after placement. The worst BC setup path is
``be_rsp_i`` to ``be_req_o`` through the dispatcher (657.5 ps), which takes
both port budgets and the BUFx2 drive and the 4 fF load of the SDC.

Per unit, the cells include flops and macros, and the area includes the
macros. The RTL commit is the last one that changed a file of the unit. The
package changed last in ``a22b9a8``, by the FwEvtTake offset that only the
register file uses. The cells of ``hnv_top`` are the OR of the fetcher's drop
and grant flags into the queue state.

.. table::

   ====================  ===========  =======  ======  ======  =======
   Unit                  RTL of       Cells    Flops   Macros  Area
   ====================  ===========  =======  ======  ======  =======
   ``hnv_cmd_parser``    ``6bea80e``  20,701   4,480   0       3,063
   ``hnv_cpl_engine``    ``f340da6``  85,107   12,795  24      17,728
   ``hnv_ctx_table``     ``8c468db``  31,108   3,584   36      23,826
   ``hnv_desc_fetch``    ``bfd89d2``  36,351   5,214   26      17,474
   ``hnv_dispatch``      ``1a15e2c``  17,013   2,947   0       2,298
   ``hnv_dma_c2h``       ``11daf78``  42,316   7,035   4       6,813
   ``hnv_dma_h2c``       ``11daf78``  42,850   7,132   5       17,104
   ``hnv_fw_queue``      ``11daf78``  14,318   2,744   12      3,018
   ``hnv_host_port``     ``c9854c9``  8,036    1,539   0       1,162
   ``hnv_irq_coalesce``  ``11daf78``  8,318    1,319   1       1,419
   ``hnv_queue_state``   ``78a082b``  88,358   12,654  4       12,845
   ``hnv_recovery``      ``42a5fad``  537      105     0       78
   ``hnv_regs``          ``18ce4ec``  11,904   1,906   0       1,636
   ``hnv_seg_walk``      ``0d49bd9``  12,438   2,045   8       4,456
   ``hnv_sq_arbiter``    ``90d9cb8``  44,183   2,795   0       5,354
   ``hnv_sq_fetch``      ``7df652d``  22,844   4,144   1       5,961
   ``hnv_top``           ``7df652d``  132      0       0       11
   Total                              486,514  72,438  121     124,247
   ====================  ===========  =======  ======  ======  =======

The cell counts of units whose RTL did not change since the run on
``83d4840`` differ by up to 0.9 % between the two runs (``hnv_sq_arbiter``
from 43,804 to 44,183). We have not traced why.

The 121 macros are 11 ``fakeram7_256x256``, 20 ``fakeram7_256x32``, 77
``fakeregfile_128x64``, 12 ``fakeregfile_32x46`` and one
``fakeregfile_64x64``. ``11daf78`` changed the RAM wrapper shared by the two
DMA units, the firmware queue and the coalescer by a parameter whose default
keeps every earlier shape.

Units synthesized alone
~~~~~~~~~~~~~~~~~~~~~~~

The ``make pnr`` rows are the synthesis step of the unit's layout. The WC
setup slack of the older rows is from OpenSTA with the flow's corners, before
``syn/synth_timing.tcl`` existed.

.. table::

   ===========================  ===========  ===========  =================  =======  ======  ======  ======  =====  =======  ==============
   Unit                         Target       Commit       RTL of             Cells    Flops   Macros  Area    WC     BC       RTL changed
                                                                                                              setup  setup    since
   ===========================  ===========  ===========  =================  =======  ======  ======  ======  =====  =======  ==============
   ``hnv_recovery``             ``pnr``      ``703f70f``  ``703f70f``        537      105     0       78                      no
   ``hnv_host_port``            ``pnr``      ``703f70f``  ``703f70f``        8,042    1,539   0       1,163                   no
   ``hnv_fw_queue``             ``pnr``      ``703f70f``  ``703f70f``        14,323   2,744   12      3,018                   event type
   ``hnv_fw_queue``             ``synth``    ``76ce8cc``  ``5690fe3``        14,324           12      3,018   596.3  804.1    no
   ``hnv_regs``                 ``pnr``      ``3073f2e``  ``2605c8a``        11,833   1,905   0       1,589                   no
   ``hnv_irq_coalesce``         ``synth``    ``859b586``  ``859b586``        8,263    1,319   1       1,426   688.8  1,089.2  no
   ``hnv_queue_state``          ``synth``    ``769c330``  ``769c330``        99,851   12,581  8       13,942  546.8  729.8    yes
   ``hnv_queue_state``          ``synth``    ``7ce6fcc``  ``7ce6fcc``        88,722   12,652  4       12,836  346.2  600.5    no
   ``hnv_sq_arbiter``           ``synth``    ``90d9cb8``  ``90d9cb8``        44,421   2,795   0       5,381   54.1   780.0    no
   ``hnv_cpl_engine``           ``synth``    ``98b767b``  ``98b767b``        85,057   12,795  24      17,730  113.8  806.7    no
   ``hnv_dma_h2c``              ``synth``    ``11daf78``  ``11daf78``        42,460   7,132   5       17,095  326.5  655.2    no
   ``hnv_sq_fetch``             ``synth``    ``f6e5b87``  ``f6e5b87``        22,589   4,144   1       5,937   665.7  755.4    no
   ``hnv_cmd_parser``           ``synth``    not          not recorded       20,372                   3,024   755    795      yes
                                             recorded
   ``hnv_dispatch``             ``synth``    not          not recorded       16,431                   2,220   412    628      yes
                                             recorded
   ``hnv_sq_arbiter``           ``synth``    not          not recorded       90,298                   9,487   207    858      yes
                                             recorded
   ``hnv_queue_state_reduced``  ``synth``    ``0a54ab5``  ``0a54ab5``        43,468   7,972   0       6,172   396.8  624.9    no
   ``hnv_cpl_engine_reduced``   ``synth``    ``0a54ab5``  ``0a54ab5``        39,298   6,299   24      11,778  363.2  800.1    no
   ===========================  ===========  ===========  =================  =======  ======  ======  ======  =====  =======  ==============

The rows without a commit were made before ``71bd0b3`` recorded them. No
setup path fails in these units. The worst WC endpoints are ``ctrl_i`` to
``u_fifo.ram_count`` in ``hnv_fw_queue``, ``ctrl_i`` to ``tag_ready_o`` in
``hnv_cmd_parser``, ``ctrl_i`` to ``fw_xfer_ready_o`` in ``hnv_dispatch``,
``sq_prio_i`` to ``cq_credit_q`` in ``hnv_sq_arbiter`` and ``grant_i`` to
``grant_ready_o`` in ``hnv_sq_fetch``. The ``hnv_fw_queue`` area includes
twelve ``fakeregfile_32x46`` (989), and 2,650 of its flops are ``DFFHQx4``
without reset. The ``hnv_irq_coalesce`` macro is one
``fakeregfile_128x64`` (275 of its area). 7,909 of the ``hnv_queue_state``
flops have no reset.

The four rows of ``7ce6fcc``, ``90d9cb8``, ``98b767b`` and ``11daf78`` are the
units rebuilt around the queue status flags and the host-to-device request
table in a ``fakeregfile_64x64``. The RTL of these units has not changed
since. The queue state and the completion engine stay above the 60,000 cells that one
layout holds on these machines (see ``doc/known_issues.rst``). In
``hnv_queue_state``, ``hnv_queue_ptrs`` alone has 69,358 mapped cells, of
which about 18,400 generic cells are the twelve 12-bit by 129-entry read
multiplexers of its pointer tables and 15,500 the write side of those tables.
In ``hnv_cpl_engine`` a per-module run puts 27,600 cells in its own CQ tables
and stages, 17,900 in the pending lists and 17,500 in the CQE-B FIFO and the
issue FIFO. The same RTL mapped with ``ABC_AREA=1`` gives 76,720 cells, which
is not the flow setting. The BC hold slack of ``hnv_dma_h2c`` is 2.3 ps
before clock tree synthesis.

The two ``_reduced`` rows are the configuration that is laid out (see Layout
plan), at the wrappers' default of 33 queues. Their worst WC paths are those
of the full-size units: ``db_i`` to the CQ tail read outputs in the queue
state and the ``u_pick`` index to ``s1_tag_q`` in the completion engine. The
same wrappers were also run at other queue counts with ``SYN_PARAMS``, on
``0a54ab5``:

.. table::

   ===========================  ======  =======  ======  ===========================  ======  =====  =====
   Wrapper                      Queues  Cells    Flops   Macros                       Area    WC     BC
                                                                                              setup  setup
   ===========================  ======  =======  ======  ===========================  ======  =====  =====
   ``hnv_queue_state_reduced``  65      64,660   10,725  1 ``fakeram7_128x64``        9,144   429.4  641.1
   ``hnv_queue_state_reduced``  129     88,454   12,652  4 ``fakeram7_256x32``        12,888  345.6  600.9
   ``hnv_cpl_engine_reduced``   65      55,035   8,491   24 ``fakeregfile_128x64``    13,791  310.1  798.9
   ``hnv_cpl_engine_reduced``   129     85,320   12,795  24 ``fakeregfile_128x64``    17,722  168.5  799.0
   ===========================  ======  =======  ======  ===========================  ======  =====  =====

At 129 queues each wrapper has the flops and macros of its unit run alone,
and before mapping the two have the same generic cells by type. The mapped
cells still differ by 0.3 % and the WC setup slack of the completion engine
by 55 ps, which we put down to the mapping of the same logic under other
instance names. Each wrapper holds one instance and no logic of its own.

Unit layouts
~~~~~~~~~~~~

``make pnr SYN_TOP=<unit>``, each in a clean clone of the commit given, with
``SYN_F=syn/hnv_reduced.f`` for the two ``_reduced`` wrappers at 33 queues.
The first seven rows ran with ``NUM_CORES=2`` and the others with
``NUM_CORES=3``, except that the descriptor prefetch placed with 5 cores
and its run time includes 5 minutes of a detail route with 6 threads that
was stopped before the one that passed (60 minutes). ``hnv_dma_h2c`` runs at the 60 % utilization that
``syn/config.mk`` sets for it. The run time of the queue state leaves out
the 69 minutes its detail route waited for the machine after global
routing. Instances are the placed cells and macros after routing,
fill cells excluded. The router's DRC count is after its last iteration.
Every row has no global route overflow and no antenna violation, and
``scripts/check_pnr.py`` passed. Run time is wall time from the start of
synthesis on a machine with a load of 9 to 15 on its 8 cores, so it is
several times the tools' own time. The RTL of every unit in the table is the
RTL that ships. The later commits changed the package only by the FwEvtTake
offset, which no unit but the register file uses. The dispatcher was laid
out again on ``8872675`` because ``1a15e2c`` changed it.

.. table::

   ===========================  ===========  ===========  =========  ===========  ======  ==========  =====  ====  =======  ====  =======  =======
   Unit                         Layout on    RTL of       Instances  Utilization  Nets    Router DRC  Setup  Hold  Setup    Hold  Run      Peak
                                                                     of core      routed  (iter.)     WC     WC    BC       BC    time     memory
   ===========================  ===========  ===========  =========  ===========  ======  ==========  =====  ====  =======  ====  =======  =======
   ``hnv_recovery``             ``81cfbd2``  ``42a5fad``  992        53 % of      1,095   0 (4)       922.7  77.2  1,236.4  34.4  3 min    1.2 GB
                                                                     192
   ``hnv_host_port``            ``81cfbd2``  ``c9854c9``  10,245     46 % of      10,900  0 (6)       529.0  65.4  698.1    38.1  22 min   3.8 GB
                                                                     2,893
   ``hnv_regs``                 ``83d4840``  ``18ce4ec``  14,238     44 % of      14,299  0 (4)       399.5  39.1  634.9    36.9  34 min   4.5 GB
                                                                     4,009
   ``hnv_irq_coalesce``         ``81cfbd2``  ``11daf78``  9,888      43 % of      9,327   0 (5)       368.7  49.3  1,068.3  20.8  35 min   3.7 GB
                                                                     3,567
   ``hnv_cmd_parser``           ``83d4840``  ``6bea80e``  24,398     44 % of      23,798  0 (5)       668.9  57.8  759.7    37.7  48 min   7.7 GB
                                                                     7,615
   ``hnv_fw_queue``             ``81cfbd2``  ``11daf78``  18,003     43 % of      17,909  0 (5)       315.2  40.7  772.4    12.2  42 min   5.8 GB
                                                                     8,108
   ``hnv_seg_walk``             ``81cfbd2``  ``0d49bd9``  14,511     41 % of      14,020  0 (6)       577.0  51.8  716.3    15.0  32 min   5.9 GB
                                                                     11,231
   ``hnv_sq_fetch``             ``7df652d``  ``7df652d``  26,452     42 % of      25,243  0 (7)       378.0  14.7  626.8    31.2  101 min  8.8 GB
                                                                     15,033
   ``hnv_cpl_engine_reduced``   ``3c75f1f``  ``f340da6``  46,926     42 % of      46,927  0 (7)       145.2  55.1  684.2    19.4  184 min  17.1 GB
                                                                     29,720
   ``hnv_sq_arbiter_reduced``   ``3c75f1f``  ``90d9cb8``  17,256     44 % of      18,435  0 (6)       107.8  67.3  851.5    30.1  87 min   6.3 GB
                                                                     4,354
   ``hnv_dma_h2c``              ``56eda21``  ``11daf78``  52,021     63 % of      50,990  0 (7)       135.0  72.1  567.7    6.9   94 min   16.2 GB
                                                                     28,705
   ``hnv_queue_state_reduced``  ``56eda21``  ``78a082b``  46,389     42 % of      44,506  0 (7)       266.8  56.5  540.4    23.2  86 min   15.0 GB
                                                                     15,587
   ``hnv_dispatch``             ``8872675``  ``1a15e2c``  17,720     42 % of      17,129  0 (4)       190.1  36.4  540.8    36.7  28 min   5.8 GB
                                                                     5,719
   ``hnv_desc_fetch``           ``559f9a7``  ``bfd89d2``  57,581     53 % of      49,037  0 (7)       61.9   69.6  621.8    20.5  119 min  16.3 GB
                                                                     35,344
   ===========================  ===========  ===========  =========  ===========  ======  ==========  =====  ====  =======  ====  =======  =======

The slacks are from ``syn/final_timing.tcl`` on ``6_final.odb`` with the
extracted ``6_final.spef``. The routed netlist of every unit in the table
but ``hnv_cmd_parser`` and ``hnv_sq_arbiter_reduced``, which had no
gate-level testbench then, passed its gate-level testbench at the cycle of
the RTL (Gate-level runs). ``scripts/check_pnr.py`` with its error-line check
was run again on the descriptor prefetch layout and passed.

Layouts that did not pass
~~~~~~~~~~~~~~~~~~~~~~~~~

These ran with the SDC's port drive and load on the RTL that ships, each in
a clean clone of the commit given. "Defaults" are those of
``syn/config.mk`` (utilization 40 %, placement density 0.60, macro halo 2 by
2 um). The settings of the ``cca15ab`` rows are the ones ``syn/config.mk``
now gives each unit.

.. table::

   ===================  ===========  ====================  ============  ==============================================
   Unit                 Commit       Settings              Stopped in    Result
   ===================  ===========  ====================  ============  ==============================================
   ``hnv_dma_c2h``      ``cca15ab``  defaults              finished      routed with no DRC or antenna violation in 5
                                                                         iterations (46,502 instances, 42 % of 17,035
                                                                         um2 of core, 14.6 GB peak). WC setup 84.4,
                                                                         WC hold 66.2, BC setup 597.7 and BC hold
                                                                         -1.9 ps, at the write data of the stage RAM
                                                                         (``fakeregfile_128x64``) from ``fill_data_q``
   ``hnv_desc_fetch``   ``3c75f1f``  utilization 60 %,     CTS           clock buffers left unplaced between the macros
                                     macro halo 4 by 4 um
   ``hnv_desc_fetch``   ``cca15ab``  utilization 50 %,     global route  CTS and global route passed, detail route not
                                     macro halo 4 by 4 um                run
   ``hnv_desc_fetch``   ``559f9a7``  utilization 50 %,     detail route  stopped with ``NUM_CORES=6`` after the kernel's
                                     macro halo 4 by 4 um                out-of-memory killer had ended the context
                                                                         table's detail route beside it, then run again
                                                                         with 3 threads and passed (Unit layouts)
   ``hnv_ctx_table``    ``559f9a7``  utilization 45 %,     detail route  ended by the out-of-memory killer at 19.5 GB
                                     macro halo 4 by 4 um                with 6 threads, 70 % into the first iteration
   ``hnv_ctx_table``    ``559f9a7``  utilization 45 %,     final report  detail route with 3 threads passed, with no DRC
                                     macro halo 4 by 4 um                in 9 iterations and no antenna violation
                                                                         (57,768 instances, 48 % of 53,804 um2 of
                                                                         core, 46,681 nets, 54 min, 20.3 GB peak).
                                                                         The final report stopped on PSM-0069: 199
                                                                         cells (132 fillers, 60 row-end cells and 7
                                                                         logic cells) in rows between y = 3 and 82 um
                                                                         at x = 163 to 167 um have no VSS connection.
                                                                         WC setup 44.5, WC hold 77.9, BC setup 436.8
                                                                         and BC hold 30.5 ps from a scratch run of
                                                                         ``syn/final_timing.tcl`` with the routed SDC
   ``hnv_dma_c2h``      ``9c1ca2f``  defaults, hold        global route  hold repaired to 10 ps at CTS and global
                                     margin 10 ps                        route (worst hold 10.1 ps, setup 13.6 ps at
                                                                         global route), detail route not run
   ``hnv_ctx_table``    ``2a19bb1``  utilization 50 %,     CTS           five of 4,027 hold buffers found no place near
                                     macro halo 4 by 4 um                the macro pins
   ``hnv_ctx_table``    ``cca15ab``  utilization 45 %,     global route  CTS and global route passed, detail route not
                                     macro halo 4 by 4 um                run
   ===================  ===========  ====================  ============  ==============================================

The device-to-host DMA missed BC hold in two complete layouts, by 33.6 ps
on the older RTL of ``e4cb413`` without the drive and load of the SDC, and
by 1.9 ps on ``cca15ab``, both at the write data of its stage RAM macros.
The flow's hold repair ran in both with its default margin, which the routed
parasitics then took away. ``syn/config.mk`` now repairs hold of this unit to
a 10 ps margin (Layouts by make pnr below).

The context table's routed layout on ``559f9a7`` had cells cut off from the
VSS grid in a strip of rows at x = 163 to 167 um, between its macros. Since
``b5fafe6`` such rows are removed before placement (Layout plan), and its
layout passes (Layouts by make pnr below).

Detail routing memory follows the instance count (5.9 GB at 14,500
instances, 8.8 GB at 25,800, 15.0 GB at 46,400, 17.1 GB at 46,900, 16.2 GB at
52,000, 16.3 GB at 57,600 for the descriptor prefetch and 20.3 GB at 57,800
for the context table, 21.3 GB with 8 threads after the row change), so
these units need the machine nearly to themselves, one at a time.

Layouts by make pnr
~~~~~~~~~~~~~~~~~~~

These units ran the steps of ``make pnr`` in one clone of ``b5fafe6`` on the
8-core machine, first through ``scripts/pnr_units.py`` and then, after its
scheduler had held every other unit behind one detail route, by hand with
``make pnr-step PNR_STEP=grt`` and ``make pnr-unit``, with 8 threads in
detail route and 2 to 4 in the other steps. Later commits change no file
that the flow reads, but ``syn/final_timing.tcl`` and
``scripts/check_pnr.py``. Run time is wall time from the start of synthesis
and includes waits for the machine. Instances exclude fill cells.

.. table::

   ==================  =========  ======  ===========  ======  ==========  =====  ====  =====  =====  ======  =======
   Unit                Instances  Macros  Utilization  Nets    Router DRC  Setup  Hold  Setup  Hold   Detail  Peak
                                          of core              (iter.)     WC     WC    BC     BC     route   memory
   ==================  =========  ======  ===========  ======  ==========  =====  ====  =====  =====  ======  =======
   ``hnv_dma_h2c``     52,021     5       63 % of      50,990  0 (7)       135.0  72.1  567.7  6.9    81 min  16.8 GB
                                          28,705                                                      4 thr.
   ``hnv_ctx_table``   46,541     36      47 % of      47,863  0 (7)       61.4   77.9  469.4  31.1   58 min  21.3 GB
                                          53,804                                                      8 thr.
   ``hnv_dma_c2h``     46,836     4       43 % of      45,164  0 (5)       87.2   65.9  597.2  -19.0  54 min  16.2 GB
                                          17,035                                                      8 thr.
   ``hnv_fw_queue``    17,868     12      43 % of      17,931  0 (6)       354.1  49.9  775.9  11.1   34 min  10.1 GB
                                          8,108                                                       3 thr.
   ==================  =========  ======  ===========  ======  ==========  =====  ====  =====  =====  ======  =======

Every row has no global route overflow and no antenna violation. The
context table, the host-to-device DMA and the firmware queue pass every check of
``scripts/check_pnr.py`` as it now stands (28 checks, rerun with
``make pnr-unit`` on the first two finished layouts), and their routed
netlists passed their gate-level testbenches at the RTL's cycle (122, 9,688
and 130). The
host-to-device DMA came out with exactly the slacks of its ``56eda21``
layout, because none of its rows is short and the flow is deterministic.

The device-to-host DMA misses BC hold by 19.0 ps, again from ``fill_data_q``
(bit 119) through a hold buffer to ``wdata_in`` of a stage RAM macro, whose
Liberty hold time is 50 ps. Its clock arrives at the macro 39.7 ps after it
arrives at the flop (194.1 against 154.4 ps). The hold repair before detail
route left 10.1 ps and more on every path, and the routed clock tree and
extracted wires took more than that away. A repair margin of 10 ps is thus not
enough, and the flow has no hold repair after detail route. The next attempt
is a repair margin above the 29 ps lost here, or a hold repair on the routed
design followed by an incremental detail route. Its gate-level testbench was
not run on this netlist.

The descriptor prefetch and the firmware queue lose row pieces to the row
rule (4,248 of 4,958 and 78 of 411). The firmware queue was laid out again
above, and its detail route took 10.1 GB against 5.8 GB in its ``81cfbd2``
layout. The descriptor prefetch was taken to global route only, so its
passing layout of ``559f9a7`` is not the one ``make pnr`` now makes. Every
other unit has no row piece under 10.8 um, and was not laid out again.


Gate-level runs
~~~~~~~~~~~~~~~

``make gate`` on the synthesized netlists of ``make synth SYN_TOP=<unit>
SYN_F=rtl/hnv.f`` and on the routed ``6_final.v`` of the unit layouts above.
The synthesized netlists are of ``2c8793c``, of ``1b671a5`` for the second
``hnv_regs`` row, of ``859b586`` for the coalescer, and of ``e879bcc`` for
the fetcher, the context table and the device-to-host DMA. The RTL runs are
on ``2c8793c`` or ``8e6a69b``, whose sources of these units are the same, on
``1b671a5`` for that ``hnv_regs`` row, and on ``e879bcc`` for the last
three.
Their sources in ``e879bcc`` are those of ``f6e5b87`` (fetcher) and
``a85605a``. The completion engine at 33 queues ran on the netlist of
``make synth SYN_TOP=hnv_cpl_engine_reduced SYN_F=syn/hnv_reduced.f`` at
``1b671a5`` and on the RTL of the same commit.

.. table::

   ============================  ======================================  ===========  =====  ===========
   Unit                          Netlist                                 RTL of       Cycle  RTL changed
                                                                                             since
   ============================  ======================================  ===========  =====  ===========
   ``hnv_host_port``             synthesized (8,042 cells)               ``2c8793c``  85     no
   ``hnv_host_port``             routed                                  ``703f70f``  85     no
   ``hnv_regs``                  synthesized (11,833 cells)              ``2c8793c``  176    yes
   ``hnv_regs``                  synthesized (11,869 cells)              ``1b671a5``  355    no
   ``hnv_regs``                  routed                                  ``2605c8a``  176    yes
   ``hnv_fw_queue``              synthesized (14,324 cells)              ``2c8793c``  130    no
   ``hnv_fw_queue``              routed                                  ``2a31867``  130    no
   ``hnv_irq_coalesce``          synthesized (8,263 cells)               ``859b586``  318    no
   ``hnv_irq_coalesce``          routed                                  ``ae3ce7b``  318    no
   ``hnv_recovery``              routed                                  ``703f70f``  99     no
   ``hnv_seg_walk``              routed (eight ``fakeram7_256x32``)      ``a85605a``  137    no
   ``hnv_dispatch``              routed                                  ``2c8793c``  107    yes
   ``hnv_dispatch``              routed (layout of ``8872675``)          ``1a15e2c``  107    no
   ``hnv_sq_fetch``              synthesized (22,589 cells, one macro)   ``e879bcc``  119    no
   ``hnv_ctx_table``             synthesized (31,654 cells, 36 macros)   ``e879bcc``  122    yes
   ``hnv_ctx_table``             synthesized (31,783 cells, 36 macros)   ``bfd89d2``  fails  yes
   ``hnv_ctx_table``             synthesized (31,630 cells, 36 macros)   ``8c468db``  122    no
   ``hnv_dma_c2h``               synthesized (42,169 cells, 4 macros)    ``e879bcc``  111    no
   ``hnv_sq_fetch``              routed                                  ``e879bcc``  119    no
   ``hnv_sq_fetch``              routed (layout of ``7df652d``)          ``7df652d``  119    no
   ``hnv_dma_c2h``               routed (BC hold fails)                  ``e4cb413``  111    no
   ``hnv_cpl_engine_reduced``    synthesized (39,298 cells, 24 macros)   ``1b671a5``  504    no
   ``hnv_cpl_engine_reduced``    routed (layout of ``3c75f1f``)          ``f340da6``  504    no
   ``hnv_queue_state_reduced``   synthesized (43,468 cells)              ``1b671a5``  fails  yes
   ``hnv_queue_state_reduced``   synthesized (44,345 cells)              ``78a082b``  518    no
   ``hnv_cmd_parser``            synthesized (20,588 cells)              ``6bea80e``  2,787  no
   ``hnv_sq_arbiter_reduced``    synthesized (14,864 cells)              ``90d9cb8``  5,277  no
   ``hnv_desc_fetch``            synthesized (36,204 cells, 26 macros)   ``bfd89d2``  4,137  no
   ``hnv_dma_h2c``               synthesized (42,460 cells, 5 macros)    ``11daf78``  9,688  no
   ``hnv_dma_h2c``               routed (layout of ``56eda21``)          ``11daf78``  9,688  no
   ``hnv_queue_state_reduced``   routed (layout of ``56eda21``)          ``78a082b``  518    no
   ``hnv_desc_fetch``            routed (layout of ``559f9a7``)          ``bfd89d2``  4,137  no
   ============================  ======================================  ===========  =====  ===========

The testbenches of ``hnv_cmd_parser`` and ``hnv_sq_arbiter_reduced`` draw
their stimulus from xorshift streams of their own and check against a
reference decode of the parser and a model of the fetcher, parser,
completions and host around the arbiter. Where no cycle is stated, the
arbiter testbench compares with a snapshot over an 8-cycle window. They ran
on the netlists of ``make synth`` on ``56eda21``, in 27 s and 12 s in
Icarus. The testbenches of ``hnv_desc_fetch`` and ``hnv_dma_h2c`` drive
pseudo-random traffic from a fixed xorshift start value, with random
readies, host error beats, a stop in mid-traffic and a reinit, and check
every output against a model of the unit in the bench. Where the documents
state no cycle they check order, or idle after eight quiet cycles. Both ran
on the netlists of ``make synth`` in clones of ``56eda21`` (the
host-to-device DMA's from its layout run on ``cca15ab``), with the same RTL,
and took 102 s and 232 s in Icarus. The host-to-device DMA and descriptor
prefetch testbenches have also run on their routed netlists, in 241 s and
97 s in Icarus. The queue state
testbench at 33 queues passed on its routed netlist at cycle 518 in 18 s.

The four testbenches were also run in Verilator on scratch copies of the RTL
with one planted fault each, and with ``SYNTHESIS`` defined for the parser
and the arbiter so that the RTL's own assertions did not catch it first. All
11 faults of the parser were caught. Of the arbiter's 12, only a settle mask
set to 0 survived, because the testbench's fetcher takes at least five
cycles, so a second pick of the same SQ always meets the fetcher-busy mask.
Of the 14 faults of the two DMA and descriptor testbenches, two survived, a
Bit Bucket on a Write (not run again after the stimulus was widened) and a
short-SGL variant too weak to show.

The routed netlists of the layouts in Unit layouts passed the testbenches
of ``hnv_recovery`` (cycle 99), ``hnv_seg_walk`` (137), ``hnv_irq_coalesce``
(318), ``hnv_sq_fetch`` (119), ``hnv_host_port`` (85), ``hnv_dispatch``
(107), ``hnv_fw_queue`` (130) and ``hnv_regs`` (176), each at the cycle of
the RTL. The ``hnv_regs`` runs at cycle 176 used the testbench from before
its checks of reads during a handoff, FwEvtTake and the empty routed-command
FIFO. The testbench with those checks has run on the synthesized netlist of
``1b671a5`` only, not on a routed one.

Every run in the table passed and ended on the same cycle as the RTL, except the
context table on ``bfd89d2`` and the queue state on ``1b671a5``. From cycle 48 of that run, the completion and
data-done valids and the idle output of the netlist were X. We traced the X
to cycle 12, where the modify stage of ``hnv_ctx_update`` took the state
RAM's read register as the current word of the Init of tag 0. No read had
loaded that register since reset. The Init overwrites the whole entry, but
in the netlist the X passed through the transfer checks into bit 0 of the
new entry's open-transfer count. A SAT proof in Yosys of the 622-gate cone
of that bit, with its known inputs at their cycle-12 values, showed it 0 for
every value of its 220 unknown inputs, so the X was simulation pessimism.
The bench also passed on that netlist with the read register forced to any
of five values over cycle 12 alone. In ``8c468db`` an Init takes no RAM
word, and the netlist passes at cycle 122. The queue state netlist answered a
lookup of an SQ never created with its tail and fetch pointer X, read from
pointer rows not written since reset, and with the base and size that the
SQ RAM's read register held from the last SQ read. From ``78a082b`` such a
lookup reads no row and answers with zeros, and the netlist passes at cycle
518. The routed ``hnv_seg_walk``, ``hnv_sq_fetch`` and
``hnv_dma_c2h`` netlists ran with the testbenches of ``99e1bcd`` (the
fetcher's and the DMA's as tightened with the unit rules), 2 s, 3 s and 8 s
in Icarus. On the fetcher's
RTL of ``a85605a``, bit 3 of the urgent pool's count in ``ctx_ret_o`` and
``stage_ret_o`` was X while a grant was in progress. The X came from the
unwritten entry at the head of the empty read FIFO, through the read
multiplexer of the head count into an AND-OR term of the urgent sum that the
pop condition masked only after the term reconverged. The fetcher now zeroes
the head while the FIFO is empty. It also qualifies the pool of the staging
output with its valid and resets its three sizing caps, because both reach
the same sums. The Icarus runs took 3 s (``hnv_sq_fetch``), 4 s
(``hnv_ctx_table``) and 4 s (``hnv_dma_c2h``), and each ``make synth`` 1 to
2 minutes. ``hnv_regs`` has every register reset, so every output is known
after reset. The macro model check passed with 1,036 fakeregfile reads of
written rows, 1,020 of blank rows and 31 of the row written at the same
edge.

Whole-block netlist
~~~~~~~~~~~~~~~~~~~

``make gate`` with ``SYN_TOP=hnv_top`` runs two cases on the netlist of the
whole-block ``make synth``.

- The reset case runs ``dv/gate/tb_gate_top.sv`` in Icarus with the ASAP7
  cell models and the macro models, every flop and macro row starting at X.
  It fails on any valid or ready output that is high during reset, and on an
  X or Z on those outputs, ``abort_all`` or the firmware interrupt once reset
  ends. It then reads CAP (offered across the reset release), VS and CSTS and
  checks 32 quiet cycles.
- The top-level case runs the tests of ``GATE_TOP_TESTS`` (Makefile) of
  ``tb_top`` with their reference model and all their checks, on one
  Verilator build of the netlist. Each test runs first on a build of the RTL
  with the options of ``make test`` and then on the netlist, with
  ``+verilator+rand+reset+2`` and the seed that ``scripts/run_tests.py``
  gives it. It must pass on both and end on the same cycle with the same
  numbers of commands submitted and completed. A test that does not run,
  crashes, times out after an hour or prints no end line fails. The tests
  run in Verilator, because Icarus cannot take ``tb_top``, which uses
  classes, virtual interfaces and the named pattern of ``hnv_cfg_t``.
  Verilator has two states, so the flops start from random values instead
  of X.

Verilator does not build the cell netlist of the whole block. Its inlining
step had not finished after 41 minutes with the units flattened, nor after
28 minutes with the units kept as modules. Yosys therefore first writes the
netlist again with each standard cell replaced by its Liberty function
(``dv/gate/cell_logic.tcl``), and Verilator builds that. The passes are, in
order:

- ``read_liberty -ignore_miss_func`` of the AO, INVBUF, OA, SIMPLE and SEQ
  libraries (RVT, TT), which turns each cell into a module of AND, OR and NOT
  gates and flops. The clock gate cells have no function and are left out, so
  a netlist that used one would fail the ``hierarchy -check`` below.
- ``read_liberty -lib`` of the macro libraries, so the macros stay instances
  and take the models of ``dv/gate/models``.
- ``read_verilog`` of the netlist and ``hierarchy -check -top hnv_top``.
- ``setattr -mod -set keep_hierarchy 1 hnv_*`` and ``flatten -noscopeinfo``,
  which flatten the cells into their units and keep each unit a module.
- ``opt_clean -purge``, which removes the wire aliases at buffer outputs and
  the second flop (``IQNN``) that each Liberty flop declares and no pin reads.
- ``write_verilog -noattr``.

No other opt pass, no ``abc`` and no ``techmap`` runs, so the gates are
exactly the Liberty functions. ``scripts/gate_sim.py`` then compares the cell
counts of each unit before and after. Every ``DFFASRHQNx1`` must come out as a
flop with asynchronous set and reset (``$_DFFSR_PPP_``, with SETN ahead of
RESETN as in the Liberty), every ``DFFHQx4`` as a plain flop and every macro as
itself. The Verilator C++ is compiled after Verilator has ended, with
``make -j4`` and ``-O0``, so that its 6.5 GB are free for the compilers. Each
of the Yosys, Verilator, compile and run steps fails at one hour.

The step times below are from a run on the netlist of ``make synth`` on
``559f9a7``, beside a layout and test runs on the same machine. The largest
processes were about 4.8 GB for Yosys, 6.3 GB for Verilator and 4.8 GB for
one C++ compile.

.. table::

   ============================  ===============  =========
   Step                          Tool             Wall time
   ============================  ===============  =========
   Reset case, compile           Icarus 13.0      44 s
   Reset case, run               Icarus 13.0      39 s
   Cells to Liberty functions    Yosys 0.69       119 s
   Verilation and C++ compile    Verilator 5.052  467 s
   ============================  ===============  =========

On that netlist three of the ten tests passed every check but ended on other
cycles than on the RTL. The RTL itself ended each of them on other cycles
when only ``+verilator+seed`` changed, and on the same cycle with zero, one
and random initial values, so the stimulus and not the block moved. In a
Verilator build every process takes ``$urandom`` from one generator, and the
order in which the models' always blocks run within a time step follows the
compiled design, so a value drawn for one model on the RTL could go to
another on the netlist. The testbench now gives each model, the register
port master and the test stimulus a random stream of its own, seeded from
the test seed and the stream's name (``hnv_tb_pkg``).

With those streams the top-level case ran on the netlist of ``make synth``
on ``b5fafe6``, whose RTL is the RTL that ships, with the testbench of
``38fe370``. Every test passed on both and ended on the same cycle with the
same command counts. The reset case passed on the same netlist, at cycle 46
as on the RTL.

.. table::

   ===========================  ===========================================  =======  =======
   Test                         Drives                                       Netlist  RTL
   ===========================  ===========================================  =======  =======
   ``top_qd1_prp_list``         PRP list Write and Read                      2,920    2,920
   ``top_sgl``                  SGL with Bit Buckets and segments            34,043   34,043
   ``top_errors_directed``      host SLVERR and DECERR                       14,904   14,904
   ``top_disable_late_b``       disable and drain with host writes open      13,792   13,792
   ``top_reset_stale_tag``      reset in mid-traffic                         17,759   17,759
   ``top_delete_sq_in_flight``  SQ and CQ deletion                           17,736   17,736
   ``top_sqe_fetch_error``      SQE fetch error, halt and resume             19,995   19,995
   ``top_fw_routed_list``       routed command, descriptor fetch, firmware   21,348   21,348
                                transfers
   ``top_shared_vectors``       MSI-X with coalescing                        9,039    9,039
   ``top_cq_full``              full CQ                                      63,923   63,923
   ===========================  ===========================================  =======  =======

The top-level case failed on a scratch copy of the netlist in which one
``AO21x1`` of the host port's W register slice (W data bit 71) was changed to
an ``OA21x2`` on the same pins. The Read returned ``8fa53765`` at data offset
8 where the model expected ``8fa537e5``. With that register bit given a D of
0 instead, the cell count check failed first, because a host port flop then
drove nothing and ``opt_clean`` removed it (1,508 plain flops in the netlist,
1,507 after Yosys). These two faults were run on the ``559f9a7`` netlist.

On the ``hnv_queue_state`` netlist of ``make synth SYN_TOP=hnv_queue_state``
(88,718 cells) inside the RTL of the other units, the Verilator build of
``tb_top`` took 112 s after 25 s of Yosys, and 210 s with the cell instances,
against 90 s for the RTL alone. The test passed both ways at cycle 2,910.

Not run
-------

- A full ``make pnr`` in one run, a layout of ``hnv_desc_fetch`` with the
  row rule, and a fourth layout of ``hnv_dma_c2h`` (Layouts by make pnr).
  The full-size ``hnv_cpl_engine`` and ``hnv_queue_state`` were not laid out
  (see Layout plan).
- A gate-level testbench of the full-size ``hnv_queue_state`` and
  ``hnv_sq_arbiter``.
- The testbenches of ``hnv_cmd_parser`` and ``hnv_sq_arbiter_reduced`` on a
  routed netlist, and the completion engine testbench at full size.
- Simulation with back-annotated delays.
- A reduced-size ``hnv_top``, which we decided against (see Layout plan).
