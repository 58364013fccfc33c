Architecture
============

Hualalai-NVMe is the NVMe I/O command and data path of a PCIe Gen5 x4 SSD
controller. It fetches submission queue entries (SQEs) from host memory,
checks them, hands Read, Write and Flush on I/O queues to the flash back end,
moves their data between host memory and the drive's data buffer, writes the
completion queue entry (CQE) and then asks the PCIe controller for the MSI-X
interrupt. Admin commands, fused commands, the opcodes we do not run in
hardware and every command on a namespace that firmware has marked for routing
are routed to firmware, which completes them through the same completion path.

The block runs on one 480 MHz clock (``clk_i``, 2.083 ns) that it shares with
the PCIe controller's user interface and the back end, so there is no clock
crossing inside it. All sizes come from one configuration struct
(``hnv_cfg_t`` in ``rtl/hnv_pkg.sv``), and the ports are typed by request and
response structs passed in as type parameters. The signals, registers and
rules seen at the ports are specified in ``doc/interface.rst``.

.. table:: Default configuration (``HnvDefaultCfg``)

   =======================================  ==============  ================================
   Item                                     Default         Field
   =======================================  ==============  ================================
   I/O queue pairs plus the admin pair      128 + 1         ``num_queues``
   Largest queue (CAP.MQES + 1)             4,096 entries   ``queue_entries_max``
   Contexts (commands in flight)            1,024           ``num_ctx``
   Namespaces, 512-byte or 4 KiB LBAs       32              ``num_ns``
   MSI-X vectors                            129             ``num_vectors``
   Memory page size (MPSMIN = MPSMAX)       4 KiB           ``page_bytes``
   Largest transfer (MDTS)                  1 MiB           ``mdts_bytes``
   Host data reads, writes outstanding      64, 64          ``host_reads_out``,
                                                            ``host_writes_out``
   SQEs per read, SQE reads outstanding     8, 8            ``sqe_per_fetch``,
                                                            ``sqe_reads_out``
   SQE staging entries                      128             ``sqe_stage_entries``
   Descriptor pool                          32 x 512 bytes  ``pool_chunks``
   SGL data descriptors per command         256             ``sgl_desc_max``
   Contexts, staging slots kept for admin   8, 8            ``admin_ctx``, ``admin_stage``
   Contexts, staging slots kept for urgent  16, 16          ``urgent_ctx``, ``urgent_stage``
   Host write staging                       8 x 512 bytes   ``write_stage_slots``
   Routed-command FIFO, event queue         32, 32          ``routed_fifo_entries``,
                                                            ``event_fifo_entries``
   Transfers tracked per DMA direction      16              ``xfer_slots``
   =======================================  ==============  ================================

Block diagram
-------------

::

   AXI4-Lite target (BAR0, firmware window)                   fw_irq_o
          |                                                      ^
   +-------------+   CC, AQA, ASQ, ACQ   +--------------+        |
   |  hnv_regs   |---------------------->| hnv_recovery |--> ctrl to all units
   +-------------+                       +--------------+
          | doorbells, queue commands
          v
   +-----------------+    +----------------+    +--------------+
   | hnv_queue_state |--->| hnv_sq_arbiter |--->| hnv_sq_fetch |------+
   +-----------------+    +----------------+    +--------------+      |
                                                       | SQEs         |
                                                       v              |
   +--------------+       +---------------+     +----------------+    |
   | hnv_fw_queue |<------| hnv_ctx_table |<----| hnv_cmd_parser |    |
   +--------------+       +---------------+     +----------------+    |
                             |         ^ context events               |
                             v         |                              |
   +----------------+     +--------------+                            |
   | hnv_desc_fetch |---->| hnv_dispatch |<----> back end             |
   +----------------+     +--------------+                            |
      ^        |             | transfers                              |
      |        |             v                                        |
      |        |      +--------------+                                |
      +--------|------| hnv_seg_walk |                                |
               |      +--------------+                                |
               |         |         |                                  |
               |         v         v                                  |
               |  +-------------+ +-------------+                     |
               |  | hnv_dma_c2h | | hnv_dma_h2c |                     |
               |  +-------------+ +-------------+                     |
               |     |   |         |   |                              |
               |     +---|---------|---+--> data buffer AXI4          |
               |         |         |                                  |
               v         v         v                                  |
            +-------------------------------+                         |
            |         hnv_host_port         |<------------------------+
            +-------------------------------+
               ^                 |
               | CQE writes      v
   +----------------+      host memory AXI4
   | hnv_cpl_engine |---> hnv_irq_coalesce ---> MSI-X request
   +----------------+

Units
-----

.. table::

   ====================  ==========================================================
   Module                Job
   ====================  ==========================================================
   ``hnv_regs``          AXI4-Lite target, controller registers (CAP, VS, CC, CSTS,
                         AQA, ASQ, ACQ), doorbell decode, firmware window and
                         firmware event queue.
   ``hnv_recovery``      Controller enable (admin queue creation, CSTS.RDY),
                         disable drain and the reinitialization pulse.
   ``hnv_queue_state``   SQ and CQ configuration, queue commands, deletion and
                         resume, the ring pointers with the doorbell checks
                         (``hnv_queue_ptrs``) and the event queue
                         (``hnv_queue_events``).
   ``hnv_sq_arbiter``    Round robin, or weighted round robin with strict admin and
                         urgent classes, per-queue bursts, context and staging
                         reservations, and CQ slot credits (``hnv_cq_credit``).
   ``hnv_sq_fetch``      Host reads of up to eight SQEs, SQ head advance, SQE fetch
                         errors and the SQE staging ring (``hnv_sqe_stage``).
   ``hnv_cmd_parser``    Field decode and checks, namespace table, routing to
                         hardware, to firmware or to an immediate error completion.
   ``hnv_ctx_table``     Context fields and state RAMs, tag allocator
                         (``hnv_tag_alloc``), the update pipeline
                         (``hnv_ctx_update``) and per-SQ command counts.
   ``hnv_fw_queue``      Routed-command FIFO and firmware completions.
   ``hnv_desc_fetch``    PRP list and SGL segment prefetch into the descriptor pool
                         and the descriptor checks (``hnv_desc_list``,
                         ``hnv_desc_fill``, ``hnv_desc_pool``).
   ``hnv_seg_walk``      Host segments of a transfer, from PRP pages or SGL data
                         descriptors. It reads the context fields through the
                         same request stage as the prefetch (``hnv_fld_stage``).
   ``hnv_dispatch``      Back-end command requests, transfer intake from the back
                         end and from firmware, transfer and command responses.
   ``hnv_dma_c2h``       Device to host: buffer reads, lane shift, host write
                         staging, host writes and write B tracking.
   ``hnv_dma_h2c``       Host to device: host reads on 64 IDs, reassembly RAM
                         (``hnv_reasm_ram``), lane shift and buffer writes.
   ``hnv_host_port``     AR and AW arbitration, W order, R and B routing by ID.
   ``hnv_cpl_engine``    Per-CQ pending lists (``hnv_cpl_list``), CQ tail and
                         phase, CQE writes and the CQE-B FIFO.
   ``hnv_irq_coalesce``  Per-vector threshold and timer, MSI-X requests.
   ====================  ==========================================================

Both DMA units take their segments through ``hnv_dma_front``, which holds
``hnv_dma_split`` (segments to data requests) and ``hnv_dma_xfer``
(per-transfer counts and responses), and both use ``hnv_lane_shift``.
The lane shift takes no input in the cycle in which it builds the last beat
of a job from the held word alone. During a stop the device-to-host unit
therefore passes buffer R beats through a skid FIFO of ``write_stage_slots``
entries, so that every beat of the drain is taken when it is offered.
Common blocks in ``rtl/common`` hold the FIFOs, the RAM wrappers with their
shape package ``hnv_ram_pkg``, a round-robin arbiter, a register slice and
``hnv_slot_pool``, which hands out the lowest free slot of a small set (DMA
staging slots, read IDs and write IDs). RAMs are reached only through a
wrapper.

Command flow
------------

A 4 KiB read on an I/O queue goes through the block as follows.

#. The host writes the SQ tail doorbell. The queue state checks the value and
   stores the new tail. Each SQ keeps three pointers: the tail, a fetch
   pointer that moves when an SQE read is issued, and a head that moves when
   that read's data has arrived. A queue asks for service while its tail
   differs from its fetch pointer.
#. The arbiter picks an eligible queue and grants it up to ``2^burst`` SQEs.
   The grant takes contexts and staging slots from the queue's pool in the
   same cycle, and a fetch does not wait for either.
#. The fetcher looks up the queue, sizes the read from the tail, the fetch
   pointer, the queue end and the 4 KiB page, advances the fetch pointer and
   issues one host read on ID 64. Any unused part of the reservation goes back
   to the arbiter. R beats land in the staging RAM, and the SQEs become
   visible to the parser after the read's last beat, when the SQ head also
   advances.
#. The parser takes a tag, decodes and checks the SQE and writes a new
   context. A hardware command goes to the descriptor prefetch, a routed
   command to the routed-command FIFO, and a command that fails a check
   completes at once with its status.
#. The descriptor prefetch fetches the whole PRP list or SGL into the
   descriptor pool before the command reaches the back end. A command with
   PRP1 and PRP2 alone, or with a single SGL data descriptor in the SQE, needs
   no pool space and passes commands that wait for it. Commands with a list
   wait in a queue that has a place for every context, so they never stop
   the intake, and the list walk takes them one at a time.
#. The dispatcher marks the context as issued and sends the command request.
   The back end answers with transfer requests. Each one is checked against
   the context and counted there before it goes to the segment walker.
#. The walker turns the transfer into host segments, each inside one 4 KiB
   host page and one descriptor. The DMA cuts segments into data requests
   inside one 512-byte-aligned block of host addresses and moves the data with
   a lane shift on both sides. The transfer response goes back to the back end
   after the last write of the transfer is acknowledged.
#. When the command response has arrived and no transfer is open, the data
   phase ends. The pool chunks are freed and the command joins its CQ's
   pending list. The completion engine writes the CQE on ID 64, and on its B
   the context is freed and the coalescer counts the CQE for its vector. The
   coalescer then raises an MSI-X request.

Commands of one SQ may complete in any order. The parser takes staged SQEs in
arrival order.

Pipelines
---------

RAM reads go through a wrapper with a two-cycle registered read, and wide
compares and 64-bit sums are split over two stages. The command-rate pipelines
are listed below.

.. table::

   ===================  ==========================================================
   Unit                 Stages
   ===================  ==========================================================
   Register target      One read and one write at a time. A write is taken alone,
                        but reads go on while a handoff write waits for its unit.
                        A doorbell write reaches the queue state one cycle after
                        the write is taken.
   Doorbell check       Three stages: queue select, ring distances, compare and
                        write.
   Arbiter              Five pick stages (eligible queues, class, first request in
                        each group of 16 queues, combine groups, candidate pool,
                        burst and CQ credit) and a grant register. The candidate
                        may be five cycles old, so the grant register checks
                        readiness, the recent-grant mask, the pool and the CQ
                        credit again. A grant restarts the pick stages.
   SQ fetch             One grant at a time: lookup (answered two cycles later),
                        sizing, decision, AR issue.
   Parser               Four stages (capture, decode and namespace lookup, LBA
                        high word and PRP offsets, status and route), then tag,
                        context write and routed command.
   Context fields       A read is answered two cycles after its request handshake.
                        Parser writes win the port.
   Context update       Issue with the state RAM read, read latency, modify, write
                        back. The last three write-backs are forwarded, so
                        back-to-back events on one tag run without a stall.
   Descriptor prefetch  Intake and field read, two classify stages, then a
                        direct queue of eight results or the list queue. The
                        walk takes one list command at a time (list reads up
                        to eight outstanding on ID 65), packing into the pool
                        and the checks.
   Host port            One register slice on each of AR, R, AW, W and B.
   ===================  ==========================================================

A context field read returns the fields that the parser wrote for the tag,
except SQID, CID, pool and the routed flag, which read as 0. The update
pipeline keeps those four in the state RAM, so the fields RAM holds only 247
of the 274 bits of ``hnv_ctx_fields_t``.

The context table raises ``data_done_valid_o`` once for each context whose
descriptor fetch succeeded, so that the prefetch frees the context's pool
chunks. It is raised when the data phase ends, or with the fetch answer if
that answer finds the data phase already ended. This covers hardware
commands and routed commands for which firmware had the descriptors fetched.
A command that the parser completes with an error, a command whose
descriptor check fails and a routed command without a successful descriptor
fetch never raise it.

A firmware fetch is announced to its context (``CtxEvFetchStart``) before
the prefetch intake takes the request, so the FwFetchCtrl write completes
only after the context knows of the fetch. The routed context then stays in
``CtxFwFetch`` until the answer, success or error, returns it to
``CtxFirmware``. Its data phase cannot end in ``CtxFwFetch``, so a firmware
completion written before the answer waits for it. This keeps the tag from
being freed, and reused, while its fetch is in flight or holds pool chunks.
Failed firmware fetches therefore send ``CtxEvDescError`` to the context as
well as EvtFetchError to firmware. The announcement and the results share
the prefetch's event port, and whichever is shown first keeps it until taken.

Queue state
-----------

The queue state keeps the configuration of every SQ and CQ, the SQ ring
pointers with the doorbell checks (``hnv_queue_ptrs``) and the SQ non-empty
flags. Each pointer table has one writer besides the create of its queue, and
every reader reads it at one index. No port carries a pointer of every queue.

.. table::

   ===============  ======  ==============================  ==================================
   Table            Bits    Written by                      Read by
   ===============  ======  ==============================  ==================================
   SQ tail          1,548   doorbell write stage, create    doorbell check, fetch stage,
                                                            lookup
   SQ fetch         1,548   fetch stage, create             fetch stage, lookup
   pointer
   SQ head          1,548   head stage, create              doorbell check, head stage,
                                                            SQ head read (SQHD)
   SQ size          1,548   create                          doorbell check, fetch and head
                                                            stage (shared)
   CQ head          1,548   doorbell write stage, create    doorbell check
   CQ size          1,548   create                          doorbell check
   Non-empty flag   129     doorbell write stage, fetch     arbiter, through the ready vector
                            stage, create, reinit
   ===============  ======  ==============================  ==================================

The doorbell check reads the tables in its first stage, takes the ring
distances in the second and writes the tail or CQ head in the third. For a CQ
it reads the tail of issued CQEs from the completion engine in its first
stage, and an accepted CQ head doorbell leaves as a head event (queue, new
head, slots freed) to the completion engine and the CQ credit. The fetch
stage is the only writer of the fetch pointer. It takes a fetch advance or a
halt, one per cycle, reads the pointer, size and tail of its SQ a cycle ahead
and writes in the next. A halt that meets an advance waits one cycle in a
holding register, which is enough because the fetcher sends advances and
halts at most every other cycle. A resume writes no pointer, because the halt
left the fetch pointer at the head and no later read of the SQ moved it. The
head stage shares the SQ size read with the fetch stage, and a head advance
that meets a fetch advance waits one cycle in a holding register.

The non-empty flag of an SQ is written by the stage that writes its tail or
fetch pointer, in the same cycle. The fetch stage compares the new fetch
pointer with the tail it read at its request, or with the doorbell's new tail
when the doorbell writes the same SQ in that cycle. The doorbell needs no read
of the fetch pointer. The fetch pointer always lies between the head and the
tail, and an accepted tail stays short of the head, so the new tail differs
from the fetch pointer exactly when the tail moved or the flag was already
set. The doorbell therefore writes the old flag or a nonzero step, and gives
way to the fetch stage's flag when both write one SQ in one cycle.
Back-to-back writes each start from the other's result, since each reads the
table or the flag after the other's write. An assertion per SQ checks that
the flag equals a compare of the two tables in every cycle.

The ready vector to the arbiter is the AND of flops: valid, not halted, not
being deleted, controller enabled and not stopping, and non-empty. It is not
registered again, so a tail doorbell makes its SQ ready three cycles after it
enters the queue state. Because the halted and deleting bits stay out of the
non-empty flag, a doorbell during a halt or a deletion updates the flag but
the SQ stays out of the ready vector.

The queue state sends one-cycle events without a ready: a CQ create or
delete with its size, an SQ create, and a CQ head event. Reinit clears every
copy in every unit instead of sending events, and an event registered in the
cycle before the reinit pulse is dropped with it.

SQ arbiter
----------

The arbiter picks from the ready vector in five stages and checks the
candidate again in the grant register (see Pipelines). Its per-queue inputs
are the ready vector, the per-SQ CQ credit flags, priority, burst and CQID,
all flops. A granted SQ is masked until its fetch advance has reached the
ready vector. The fetcher sends the advance in the cycle in which it takes
grants again, the fetch stage writes the pointer and the flag one cycle
later, and the ready vector shows it in the cycle after that, so the mask
holds one cycle after the fetcher is free.

The CQ credit (``hnv_cq_credit``) keeps for each I/O CQ a credit (entries
minus one, less the slots reserved by grants and the CQEs the host has not
released) and a credit flag, and for each SQ a copy of its CQ's flag.

.. table::

   =============================  =======================================================
   Event                          Credit
   =============================  =======================================================
   CQ create, CQ delete           loaded with the size, cleared
   Grant                          less the SQEs granted
   CQ head event                  plus the slots freed
   Read sized below its grant     plus the unused part, at the sizing
   Grant cancelled by a deletion  plus the whole grant, at the sizing, which finds no SQE
   or a halt
   Dropped read                   plus its SQEs, as its last beat drains
   =============================  =======================================================

The grant, the head events and the returns have one port each, and the returns
by SQ find their CQ in one cycle. The fetcher sends the unused part of a grant
on ``size_ret_o`` and the SQEs of a dropped read on ``sq_count_dec_o``, the
port that also lowers the SQ's command count in the context table. Each port
reads the credit of its own CQ and adds the deltas of every port naming the
same CQ, so ports that meet write one sum. The credit flag is written with the
credit. A size return and a drop return can arrive in one cycle, and the drop
waits one cycle in a holding register. Neither comes twice in two cycles, so
nothing else waits. An assertion per CQ checks that the credit plus what the
unit has charged and not seen returned or released equals the CQ size.

A CQ whose flag changed is queued, and one queued CQ per cycle is broadcast in
round-robin order to every SQ, which compares it with its own CQID. A
candidate refused for credit in the grant register broadcasts its CQ on a
second port, so refusals never delay the queue, and an SQ create loads the
SQ's flag from its CQ. The per-SQ flag therefore lags its CQ's flag by at
most 130 cycles when every CQ changes at once. It only steers the pick. The
grant register caps the grant at the credit it read for the candidate one
cycle earlier, which only returns and head events can have raised since.

The admin SQ is not gated by CQ credit. Its eight contexts bound what it
holds, and an Asynchronous Event Request held by firmware must not keep the
next admin command from being fetched on a two-entry admin CQ. The admin CQ
therefore keeps no credit, and the credit unit ignores its creates and head
events and the returns of the admin SQ.

Completion engine
-----------------

The completion engine keeps, for each of the 129 CQs, a pending list of
completed tags, the tail and phase of the CQEs it has issued, its own copy of
the CQ head and size, a valid bit, a halted bit and a room flag. Each table is
below 2,048 bits, so each is a flop array with one read multiplexer per
reader. S1 reads the tables of the CQ it issues, and the doorbell check reads
the issued tail. R0 and the head doorbell event read only the room flag of
their CQ.

A completion is taken in one cycle and added to its CQ's list in the next. A
two-stage round-robin picker proposes a CQ whose list has a head and whose
room flag is set. R0 takes the proposal when the list head is there, the
room flag is still set, and the issue FIFO and the CQE-B FIFO each have a
place for it. It removes the tag from the list and starts the entry RAM read.
S1 reads the CQ's tables, gives the CQE its slot and phase, writes the new
tail and the room flag and asks the queue state for the CQ base. S2 asks for
the head of the entry's SQ (SQHD), and S3 and S4 add the slot offset to the
64-bit base. The CQE then waits in a six-entry issue FIFO for the AW and W
register, and its acknowledgement waits in the 64-entry CQE-B FIFO for the
B.

.. table::

   ==================  ===========  ==============================================
   Table               Bits         Written by
   ==================  ===========  ==============================================
   Valid, halted       2 x 129      create and delete, CQE write error, reinit
   Room flag           129          every write to the CQ tables below
   Head copy           1,548        CQ head doorbell event, create
   Size copy           1,548        create
   Tail and phase      1,677        CQE issue, create
   List head and tail  2 x 1,290    completion add, removal, link read
   List flags          3 x 129      completion add, removal, link read
   ==================  ===========  ==============================================

Room flag
~~~~~~~~~

The room flag of a CQ is set while the slot after the issued tail is free by
the head copy, or while the CQ is halted or deleted, because such a list
drains without a slot. Every writer of the tables writes the flag of its CQ in
the same cycle:

* a CQE issue, from the slot after the new tail and the head copy, with a head
  event of the same CQ in that cycle forwarded,
* a head doorbell event, which sets it when the head moves, because the
  doorbell check keeps the new head between the old head and the issued
  tail,
* a create, which starts the CQ with head and tail at 0,
* a delete and a halt, which set it.

When two writes meet on one CQ, a create or delete wins over a halt, a halt
over an issue, and an issue over a head event alone. The flag therefore equals
a fresh compare of the tables in every cycle, and an assertion per CQ checks
exactly that. Reset and reinit leave every CQ deleted, with its flag set.

R0 reads only the list's ready bit and the room flag of its CQ, which keeps
the wide table read and the ring arithmetic off the path from the picker. R0
does not take the CQ whose issue is in S1 in the same cycle, so a CQ is
issued at most every second cycle, each issue reads the tail that the one
before wrote, and the flag that R0 reads is current for its CQ. The picker's
request vector is two cycles old, so a proposal can name a CQ that has filled
since. R0 refuses it, the tag stays at the head of its list and the picker
goes on to other CQs. A full CQ therefore holds only its own list, which
matters for the admin CQ, the only CQ that can hold more completions than
free slots. The one input R0 does not see is a head event in its own cycle,
so a CQE can wait one more proposal but never takes a slot that the host has
not released. A CQ halted or deleted between R0 and S1 is seen in S1, and its
CQE is dropped there.

Pending lists
~~~~~~~~~~~~~

Each list keeps its head tag, its tail tag and a filled, a busy and a multi
bit, and the links sit in a 1,024-entry RAM indexed by tag. The multi bit
marks two entries or more. An add sets it on a list that keeps an entry, and
it is recomputed when a new head arrives from the link RAM, as the new head
differing from the tail, because tags are unique. Only a removal from a list
with the multi bit reads the link. The new head arrives two cycles later,
and the CQ is not offered while that read is in flight. With the two picker
stages, one list gives up at most one entry in five cycles, except that an
add that meets the removal of the last entry becomes the new head and can be
issued two cycles later.

RAMs
----

ASAP7 has single-port fakeram7 macros without a write mask and 1R1W
fakeregfile macros. A wrapper keeps an array of up to 4,096 bits in flops,
unless its user asks for a macro (``UseMacro`` of ``hnv_ram_1r1w``), and maps
anything larger onto the macro shape with the smallest area, counting a
50 um2 halo per macro. Both wrappers take the shape from one function in
``hnv_ram_pkg``, which holds the two macro tables. Simulation and ``make elab`` use a behavioral array of
the same shape. RAM contents are not reset, and no unit reads a word that it
has not written since reset.

.. table::

   ============================  =============  ================  ========================
   RAM                           Words x bits   Wrapper           ASAP7 tiling
   ============================  =============  ================  ========================
   Context fields                1,024 x 247    ``hnv_ram_sp``    4 fakeram7_256x256
   Context state                 1,024 x 128    ``hnv_ram_1r1w``  8 x 2 fakeregfile_128x64
   Free tags                     1,024 x 10     ``hnv_fifo_ram``  8 fakeregfile_128x64
   List command queue            1,024 x 117    ``hnv_fifo_ram``  8 x 2 fakeregfile_128x64
   SQE staging (128 SQEs)        256 x 256      ``hnv_ram_sp``    1 fakeram7_256x256
   Descriptor pool (32 chunks)   512 x 256      ``hnv_ram_sp``    2 fakeram7_256x256
   Pool chunk map                1,024 x 45     ``hnv_ram_sp``    4 x 2 fakeram7_256x32
   SGL cursors                   1,024 x 41     ``hnv_ram_sp``    4 x 2 fakeram7_256x32
   Reassembly (64 slots)         4 x 256 x 256  ``hnv_ram_sp``    4 fakeram7_256x256
   Host write staging (8 slots)  128 x 256      ``hnv_ram_1r1w``  4 fakeregfile_128x64
   Routed-command FIFO           32 x 530       ``hnv_fifo_ram``  12 fakeregfile_32x46
   Completion entries            1,024 x 73     ``hnv_ram_1r1w``  8 x 2 fakeregfile_128x64
   Pending-list links            1,024 x 10     ``hnv_ram_1r1w``  8 fakeregfile_128x64
   SQ base address and size      129 x 64       ``hnv_ram_sp``    2 fakeram7_256x32
   CQ base, vector and IEN       129 x 61       ``hnv_ram_sp``    2 fakeram7_256x32
   Host read request table       64 x 51        ``hnv_ram_1r1w``  1 fakeregfile_64x64
   ============================  =============  ================  ========================

The per-queue tables of the queue state, the CQ credit and the completion
engine stay in flops with one read multiplexer per reader. Each is below the
2,048 bits above which we put a table read at one index behind a wrapper. The
SQ CQID, priority and burst (1,032 + 645 bits) are read per SQ in parallel by
the arbiter and the credit broadcast, so they are flops too.

The four SQ pointer fields reach a macro only as one word. That word would
need one write port for the doorbell, the fetch stage and the head stage,
which update different queues in the same cycle and cannot be held back,
because none of their inputs has a ready. Kept apart, each field stays below
the 4,096 bits at which the wrapper places a macro, so a wrapper would still
hold it in flops and add its read latency.

The pointers and SQ sizes are flops without a reset. The create of a queue
writes them, and until then they decide nothing, because the queue's valid bit
refuses its doorbells, gates its ready bit and its CQE writes, and answers
its lookups with zeros.

Filling and draining a staging RAM do not share a port. The host write staging
is a 1R1W RAM. The reassembly RAM is banked by row (row modulo 4) with a
four-beat landing buffer. An R beat and a drain read then each find a free
bank.

Host-to-device DMA storage
~~~~~~~~~~~~~~~~~~~~~~~~~~

``hnv_dma_h2c`` holds the tables below. A table above 2,048 bits that is read
at one index sits in a RAM. Tables that a reader needs at several indices in
one cycle, or whole, stay in flops.

.. table::

   ===========================  ==============  ==================================  ====================
   Table                        Bits            Read                                Storage
   ===========================  ==============  ==================================  ====================
   Reassembly data              4 x 256 x 256   one row per bank and cycle          4 fakeram7_256x256
   Host read requests           64 x 51         one slot, when the slot completes   1 fakeregfile_64x64
   Beat counts, error per slot  64 x 15         at the R beat's slot and at the     flops
                                                landing write's slot, same cycle
   Landing buffer               4 x 267         every entry, for the bank pick      flops
   Complete slots               64 x 7          head of a FIFO                      flops
   Slot busy flags              64              whole, for the lowest free slot     flops
   Transfer tracker             16 x 40         whole, for the free slot, the       flops
                                                finished slots and the tag order
   Drain queues                 232 + 44 + 104  heads of FIFOs (jobs, read rows,    flops
                                                lane shift jobs)
   Read data and W beats        1,024 + 578     heads of FIFOs                      flops
   Bank read registers          4 x 256         one bank, the wrapper's output      flops
   Held shift word              256             whole                               flops
   Buffer B queue               16 x 4          head of a FIFO                      flops
   ===========================  ==============  ==================================  ====================

The request table is below the 4,096 bits at which the wrapper would place a
macro by itself. We ask for the macro anyway, because in flops the table
costs 3,264 flops and a 64-way read multiplexer of 51 bits. The beat counts
are read for the R beat that lands and for the landing entry that is written
in the same cycle, and are updated at up to three slots in a cycle, which one
RAM port cannot serve.

Ordering
--------

These rules are what keeps data safe behind a root complex that reorders.

* A CQE is written only when the command's open-transfer count is zero and its
  command response (or firmware completion) has arrived. A transfer response
  for data going to the host is sent only after all host B responses of that
  transfer. We enforce this in the block and do not rely on the back end.
* All CQE writes use one AXI ID, and a FIFO of outstanding CQE writes credits
  the vector only on the CQE's B with OKAY. The coalescer requests MSI-X only
  from credited counts. An interrupt therefore cannot overtake its CQE.
* A CQ slot is written only if it is free by the CQ head the host last wrote.
  One slot always stays empty.
* The phase tag flips each time the CQ tail wraps. The completion engine alone
  reads and writes CQ tail and phase. The doorbell check reads the tail of
  CQEs it has issued, and the CQ head doorbell is checked against that tail.
* The pending lists (links and each CQ's head and tail) belong to the
  completion engine. Adds and removals pass one pipeline that is serialized
  per CQ. An add that meets the removal of the last entry makes the added tag
  the new head.
* A context changes only in the update pipeline, which serializes events on
  one tag and forwards results between back-to-back events.
* SQE reads share ID 64 and descriptor reads share ID 65, and their data
  returns in issue order.

The completion rules are model-checked with ``make model``: a message model of
back end, DMA, completion engine, coalescer and host, and a cycle model of the
completion pipeline.

Flow control and reservations
-----------------------------

Nothing an accepted command needs in order to finish waits for a resource held
by a command that has not started.

* Contexts and staging slots are taken at the grant, before the SQE read
  issues. Eight of each are kept for the admin queue and 16 for the urgent
  class.
* A staging slot returns when the parser takes its SQE, and a context when
  the CQE's B frees it. The unused part of a grant returns both at the
  sizing, and a dropped read returns both for its SQEs as its last beat
  drains. The fetcher adds up the returns of one cycle per pool, and the
  arbiter gets the sums on ``ctx_ret_o`` and ``stage_ret_o`` in the next
  cycle.
* Each grant of an I/O SQ reserves one slot of the SQ's CQ per SQE, so a CQ
  that the host does not service holds at most its own size in contexts (see
  SQ arbiter for the credit and its flags). The admin SQ takes no slot.
* SQE reads are reserved as well. At most eight are outstanding, the normal
  classes use at most six and normal plus urgent at most seven. An admin or
  urgent fetch does not wait behind a host round trip of normal reads.
* A command waiting for pool space holds no later command. The list queue
  has a place for each context, and commands without a list take their own
  queue. An assertion checks that the list queue is never full when a list
  command arrives.
* A list fetch starts only when the pool can hold the command's largest list
  (exact for PRP, eight chunks for SGL). Unused chunks return at the end of
  the fetch, and the rest when the data phase ends or on a descriptor error. A
  full CQ therefore holds no pool space.
* A command reaches the back end only with its descriptors in the pool, and a
  transfer does not wait for a descriptor fetch.
* A full CQ holds only its pending list, and other CQs keep completing.
* The DMA issues a host write only when its whole payload is staged. The host
  W channel then does not wait on the data buffer. A staging slot is freed at
  WLAST, and the 64 write IDs are tracked in flops until their B.
* The device-to-host DMA offers a write's AW at least three cycles before the
  write's first W beat, and its W beats follow AW order. Neither handshake
  waits for the other, so AW and W may be taken in any order at its port.
  The host port takes a source's W only after its AW.
* The routed-command FIFO stalls the parser when it is full, and event sources
  other than the doorbell checks wait for room in the event queue. Firmware
  must drain both without waiting on I/O progress.

Error handling
--------------

Errors found in a command become its CQE status. The parser checks the
namespace, PSDT, MDTS, LBA range and PRP offsets and completes a failing
command without a back-end request. The descriptor prefetch checks PRP list
entries and SGL descriptors and does the same. Host SLVERR or DECERR on a data
request, a data buffer error, or an aborted transfer is reported in the
transfer response and recorded in the context. The first error recorded for a
command is the one its CQE carries, and a back-end status is copied only when
no error is recorded.

Errors that are not about one command go to firmware as events: a bad
doorbell, an SQE read error, a CQE write error and a back-end protocol breach.
An SQE read error halts the SQ. The read's data and that of all later
outstanding reads of the same SQ are dropped, their reservations return, and
head and fetch pointer stay on the failed read's first slot. Firmware may
resume the SQ, which then refetches from the head, or set CSTS.CFS. A CQE
write error halts the CQ. Its pending commands are then drained without CQE
writes or interrupts, and its SQs can still be deleted. Codes and arguments
are listed in ``doc/interface.rst``.

Recovery
--------

Controller enable
   CC.EN going from 0 to 1 makes the recovery unit create the admin CQ from
   ACQ and AQA.ACQS (vector 0, interrupts on) and then the admin SQ from ASQ
   and AQA.ASQS. It then sets CSTS.RDY and the queues run. After ``rst_ni``
   the block acts on CC.EN = 1 only once firmware has set the tags-clear bit
   (see Reset).

Controller disable
   CC.EN going to 0 raises ``stop`` in all units, and from that cycle no unit
   issues a new host, buffer or back-end request. The drain then runs as
   follows.

   * W beats of writes whose AW was taken are sent, and arriving R data is
     dropped.
   * Queued and running transfers and new transfer requests are answered as
     aborted. A transfer that the dispatcher answers itself, because it was
     refused or came during the disable, is answered only after every
     transfer sent to the walker before it has been answered. The back end
     matches a response to the oldest open transfer of its tag, so an
     earlier answer would stand for a transfer whose host writes still wait
     for their B. Staged SQEs, a routed command not yet in the routed-command
     FIFO and pending CQEs are dropped.
   * ``abort_all`` goes high to the back end, and firmware gets EvtDisable.
   * The recovery unit waits until all units report idle, which means that
     all responses owed to requests issued before the disable have arrived.
     It also waits for the firmware drain acknowledge, which firmware writes
     once the back end has answered all its commands and firmware holds no
     tag.
   * A one-cycle ``reinit`` pulse returns the allocator, reservations,
     staging, pool, per-SQ counts, halt flags, pending lists with CQ tail and
     phase, coalescer counts and timers, the CQE-B FIFO, the routed-command
     FIFO and the queue state to their reset values. CSTS.RDY falls in the
     next cycle.

   A CC.EN = 1 written before RDY falls takes effect after it falls. The
   firmware window registers, the namespace table, the arbitration weights
   and the vector settings are kept.

Queue deletion
   Firmware deletes an SQ through the firmware window. Fetching from it stops
   at once. Hardware commands whose SQEs reach the parser after that complete
   with Command Aborted due to SQ Deletion, and commands already past the
   parser complete normally. Each SQ counts its commands from the moment an
   SQE read is sized to the CQE's B. Deletion completes when that count is
   zero, tested as a level once the fetch stop has settled (32 cycles), no
   read of the SQ is being dropped, and no grant of the SQ is offered to the
   fetcher or in it with its CQ slots not yet returned. It therefore also
   completes when the count was already zero. A CQ is deleted at once, and firmware deletes its SQs
   first.

Reset
-----

``rst_ni`` is active low and asynchronous and is released synchronously
outside the block. It is the only reset. While it is low all ready and valid
outputs are low, and no port takes or offers a transfer. Some units keep their
ready outputs low for one more cycle after it rises. Control state is reset,
RAM contents are not, and nothing reads a RAM word not written since reset.
After reset the controller is disabled (CC.EN = 0, CSTS.RDY = 0) and all
queues are deleted.

The rule for ready and valid outputs in reset holds at the ports of
``hnv_top``. The units inside share ``rst_ni``, so a unit output that is high
in reset meets a unit that is held in reset too, and the handshake has no
effect. ``grant_ready_o`` of ``hnv_sq_fetch``, ``sqe_ready_o`` of
``hnv_cmd_parser`` and ``tag_valid_o`` of ``hnv_ctx_table`` are high in reset.
The tag allocator offers tag 0 from the first cycle after reset or reinit,
with no wait. It hands out tags 0 to 1,023 in order and then the returned tags
in the order they were freed.

The AXI interconnects on our ports must be reset with us, because a response
to a request from before the reset must not arrive after it. The back end and
firmware may still hold tags and messages from before the reset, and a reused
tag could then match a stale transfer. After a reset we therefore act on CC.EN
= 1 only once firmware has set the tags-clear bit in FwCtrl. Firmware sets it
after the back end and firmware have discarded all tags and messages from
before the reset. The integrator resets the back end with the block, or
firmware aborts it.

Budgets
-------

* Clock. At the ASAP7 slow corner a 32-bit add takes about 1.1 ns of the 2.083
  ns period, so 64-bit LBA and address sums are split over two stages and the
  129-entry pickers are pipelined.
* Data rate. 256 bits at 480 MHz is 15.36 GB/s, so 13.5 GB/s needs a data beat
  in 88% of cycles. The DMA paths stream one beat per cycle with no bubble
  between requests.
* Command rate. 3.0 M commands a second leaves 160 cycles per command.
  Command-rate units sustain at least one command in 16 cycles and do not wait
  on a host or back-end round trip one request at a time.
* Reads in flight. 64 reads of 512 bytes (32 KiB) cover the 28 KB that 2 us of
  host latency needs at 14 GB/s. Writes also keep 64 outstanding, since B
  takes as long.
* Contexts. 3.0 M commands a second at about 64 us each is under 200 contexts,
  well inside 1,024.

.. table:: Targets

   ==========================  ==========================================================
   Target                      Definition
   ==========================  ==========================================================
   QD1 4 KiB read, 120 cycles  At most 120 cycles from the doorbell handshake to the
                               MSI-X handshake, with host memory, data buffer and back
                               end answering in the next cycle at full rate, less the 128
                               data beats on host W.
   Urgent SQE, 256 cycles      At most 256 cycles from the doorbell handshake to the AR
                               handshake of its fetch, in WRR mode with every other I/O
                               queue loaded, contexts exhausted by the normal classes and
                               fewer than 16 urgent commands in flight.
   3.0 M reads a second        4 KiB random reads, 64 queues at QD 32, back end 60 us,
                               host latency up to 2 us.
   13.5 GB/s                   128 KiB sequential reads, and separately writes, with 1 us
                               host latency.
   Disable                     The bound ``T_drain`` defined in ``doc/interface.rst``.
   ==========================  ==========================================================
