Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. They worked concrete cases
through it and reported faults they could show. A second reading of the plan
added six cases. Each fault below was fixed in the plan before the RTL was
written, or is listed with the reason it stays open.

The last column names the test or run that covers the row. A test marked
*fails* is in the suite and listed in ``doc/known_issues.rst``, which also
carries every open row.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 28 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - QD1 read. The SQ head moves only when SQE data returns, so during a
       2 us fetch the SQ still looks non-empty and slot 0 is fetched again,
       giving duplicate commands and CQEs.
     - data corruption
     - Each SQ has a fetch pointer that advances when the SQE read issues.
       A queue is non-empty while its tail differs from the fetch pointer,
       and reads are sized at issue.
     - ``top_qd1_read`` and ``top_random_*`` with 2 us host latency and the
       exactly-one-CQE checker
   * - 2
     - CQ 5 holds only A. B joins (writes A.link) while A is removed (reads
       A.link as null), so B is lost.
     - hang, lost completion
     - The completion engine owns the pending-list links and each CQ's head
       and tail. Adds and removals are serialized per CQ, and an add that
       meets the removal of the last entry makes the added tag the new head.
     - ``make model`` (completion pipeline model) and ``cpl_add_meets_last_remove``
   * - 3
     - 128 KiB write with PRP1 at offset 0x004. Each 512-byte host read spans
       17 beats, and the 17th overwrites the next reassembly slot.
     - data corruption
     - Data requests stay inside one 512-byte-aligned block of host addresses.
     - ``dma_h2c_sweep`` unit test and ``top_prp1_offsets``
   * - 4
     - A 16 KiB Get Log Page routed to firmware has a PRP list that nobody
       fetches, so firmware transfers walk another command's stale
       descriptors.
     - data corruption
     - Firmware requests a descriptor fetch for a routed command. A transfer
       for a tag without ready descriptors is answered with an error.
     - ``top_fw_routed_list`` (PRP list and SGL segments, to and from the
       host) and ``top_fw_xfer_errors`` (a transfer sent before the fetch, and
       after a failed fetch)
   * - 5
     - Eight 1 MiB reads waiting on full CQ 9 hold all 32 pool chunks, so
       list commands of every other queue stall.
     - hang across queues
     - Pool chunks are freed when the data phase ends. Commands that need no
       pool pass commands that wait for it.
     - ``top_cq_full`` with short transfers, and ``top_full_cq_lists`` with
       1 MiB list commands on a full CQ and list commands on other queues
   * - 6
     - SQ 3 is deleted while one of its SQEs is fetched but not parsed. The
       count is zero, deletion completes, and the CQE later lands in a freed
       or re-created CQ.
     - data corruption
     - Each SQ counts its commands from SQE read issue to CQE B.
       Deletion-done is a level test of that count after the fetch stop has
       settled.
     - ``top_delete_sq_in_flight`` (SQEs at the back end, with their read
       outstanding, and not yet fetched)
   * - 7
     - SQE read A (slots 0 to 7) fails while read B (8 to 15) succeeds. The
       head passes slots 0 to 7 and eight commands vanish.
     - lost commands
     - On an SQE read error every later read of that SQ is dropped, head and
       fetch pointer stay at the failed slot, and the SQ halts until
       firmware resumes it or sets CSTS.CFS.
     - ``sq_fetch_random_1`` to ``_3``, which inject SQE read errors with later
       reads of the same SQ outstanding and then resume, and at the top level
       ``top_sqe_fetch_error``, ``top_errors_directed`` and
       ``top_errors_random_a`` and ``_b``
   * - 8
     - The CQ head doorbell is checked against the acknowledged tail. The host
       consumes a CQE whose B is still in flight, its head write is
       rejected, and the CQ looks full forever.
     - hang
     - The engine exports the issued tail, and any head from the old head up
       to it is legal.
     - ``queue_state_random_1`` and ``_2`` (head bound by the issued tail) and
       ``cpl_head_doorbell_before_cqe_b``
   * - 9
     - Disable drops pending CQEs but pool chunks, coalescer counts and armed
       timers survive, so list commands hang after enable and a stray MSI-X
       fires.
     - hang, wrong interrupt
     - One reinitialization pulse returns every listed piece of state to its
       reset value. CC.EN = 1 acts only after CSTS.RDY falls.
     - ``top_disable`` and ``top_disable_full_cq``, which enable again after
       the drain and fill every context, and
       ``top_disable_enable_during_drain``
   * - 10
     - Host write staging on one single-port RAM needs a fill and a drain per
       beat, so host W gets at most half the cycles.
     - target missed
     - Fill and drain never share a RAM port.
     - ``dma_c2h_throughput`` and ``dma_c2h_latency``, and ``top_perf_seq_read_s1`` to ``_s3``
   * - 11
     - Write IDs tied to staging slots allow 8 writes in flight, about
       3.8 GB/s at 2 us.
     - target missed
     - A staging slot is freed at WLAST. The 64 write IDs are tracked in
       flops until their B.
     - ``dma_c2h_latency`` and ``top_perf_seq_read_s1`` to ``_s3``
   * - 12
     - The arbiter grants a normal queue that has no context, and the fetcher
       waits up to 28,800 cycles while an urgent doorbell waits behind it.
     - target missed
     - A class is eligible only when its pool covers an SQE, and the grant
       takes the reservation. Admin and urgent have their own reserves.
     - ``sq_arbiter_random_1`` and ``_2`` (urgent grant with normal contexts
       exhausted) and ``top_urgent_latency_s1`` to ``_s5``, which measure only
       once the normal classes hold every normal context
   * - 13
     - An accepted 1 MiB host-to-device transfer keeps issuing reads after
       disable, and the bound counted only from the last response.
     - target definition weakened
     - Nothing issues after the disable, transfers in progress abort, and the
       bound runs from the CC.EN write.
     - ``top_disable`` and ``top_disable_host``, ``_buffer``, ``_backend``,
       ``_msix`` and ``_desc``, which check ``N_stop`` and ``T_drain`` and then
       the capacity after the re-enable, and
       the drain-window assertions on the host and buffer responses in
       ``hnv_top``
   * - 14
     - Reassembly banked by slot puts R beats into the bank being drained a
       quarter of the time, capping writes near 12.3 GB/s.
     - target missed
     - Banks by row (row modulo 4) with a landing buffer of a few beats.
     - ``dma_h2c_throughput`` and ``dma_h2c_latency``, and ``top_perf_seq_write_s1`` to ``_s3``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 28 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - Tags 5 to 7 sit in the routed-command FIFO at disable. Firmware has not
       popped them and acknowledges the drain. After enable tag 5 is reused,
       and the stale FIFO entry later completes the new command.
     - data corruption
     - The reinitialization pulse flushes the routed-command FIFO and every
       queue of parsed commands, and the parser accepts nothing while the
       disable drains.
     - ``fw_queue_random_1`` and ``_2`` (flush by reinitialization) and
       ``top_disable_routed_fifo``
   * - 16
     - An SGL with data blocks of 2,046 and 2,050 bytes passes every check and
       a dword data path misplaces bytes.
     - data corruption
     - A data block or bit bucket whose address or length is not a dword
       multiple completes the command with SGL Data Block Granularity
       Invalid.
     - ``desc_walk_sgl``
   * - 17
     - ``rst_ni`` is pulsed alone while the back end works on tag 5. After
       enable tag 5 is reused and the old transfer request matches the new
       context.
     - data corruption
     - After a reset the block acts on CC.EN = 1 only once firmware has set
       the tags-clear bit, which it does after the back end and firmware
       have discarded every tag and message from before the reset.
     - ``top_reset_stale_tag``
   * - 18
     - CQ 5 is never serviced. Its 1,000 pending completions hold every normal
       context and all other queues stop.
     - hang across queues
     - A grant also reserves one CQ slot per SQE. An SQ is eligible only while
       its CQ has unreserved slots, so a CQ that is never serviced holds at
       most its own size in contexts.
     - ``sq_arbiter_random_1`` and ``_2`` (stuck-CQ, credit meet and map
       churn phases)
   * - 19
     - SQ 7 halts on a failed read while a later read is still in flight.
       Firmware resumes it early, the late data is accepted, and slots 8 to
       15 run twice.
     - data corruption
     - A resume takes effect only after every read of that SQ issued before
       the halt has returned and been dropped.
     - ``queue_state_random_1`` and ``_2`` (halt, then resume waiting for the
       dropped reads), and ``top_sqe_fetch_error`` at the top level
   * - 20
     - CQ 3 halts on a CQE write error. Its 19 pending completions are never
       written, the SQ count stays at 19, and the SQ cannot be deleted.
     - hang
     - A halted CQ drains its pending list without writing CQEs. Each drained
       command frees its context and decrements its SQ count, and raises no
       interrupt.
     - ``cpl_b_error`` and ``top_cqe_write_error_delete``

Queue status flags
------------------

The queue pointers were rebuilt as tables read at one index, with three
per-queue flags (SQ non-empty, CQ has room, CQ credit available) recomputed
by the events that change them. The change was reviewed in two passes before
its RTL, each by a reviewer who had no part in it and was given the
requirements and the changed plan. Rows 21 to 26 come from the first pass and
rows 27 to 32 from the second.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 28 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 21
     - CQ 5 has one credit, taken by a grant whose SQE read fails. Credit
       return is not a flag event, so after the resume SQ 5 is never granted.
     - hang
     - Unused grants, dropped reads and cancelled grants return credit
       through the same summed update as the debit, with a per-CQ credit
       assertion.
     - ``top_credit_fetch_error``, ``top_delete_meets_traffic``,
       ``sq_arbiter_random_1`` and ``_2``
   * - 22
     - Back-to-back CQEs to one CQ issued on a stale room flag. The third
       lands in a slot the host has not released.
     - data corruption
     - The flag only steers the pick. The issue stage reads the tables of its
       one CQ with the head event of the same cycle forwarded, and a CQ is
       not issued again while its previous CQE is in that stage.
     - ``cpl_nearly_full_back_to_back``, ``top_cq_doorbell_meets_cqe``,
       assertion ``a_cqe_slot_free``
   * - 23
     - Disable and enable leave the engine's head copy at 1 and the credits
       debited, so the first admin CQE after enable sees a full CQ.
     - hang
     - Reinit clears every copy, flag and credit, and masks the event
       outputs. Enable is a create of the admin pair for every owner.
     - ``top_disable_admin_held`` (four rounds, admin CQ of 32, 2, 4 and 3
       entries)
   * - 24
     - Two-entry admin CQ. A held Asynchronous Event Request takes the only
       credit, so Identify is never fetched.
     - hang
     - The admin queue is not gated by CQ credit. Its eight contexts bound
       what it holds.
     - ``top_admin_cq_two_entries``
   * - 25
     - Resume while a later read of the halted SQ is in flight runs commands
       twice or loses them.
     - data corruption
     - A resume takes effect only after every read issued before the halt
       has returned (restated).
     - ``top_resume_before_reads_return``, ``top_sqe_fetch_error``,
       ``queue_state_random_1`` and ``_2``
   * - 26
     - An urgent SQ that shares its CQ with loaded normal SQs waits for their
       CQE releases, beyond 256 cycles.
     - minor, bound condition
     - The urgent bound holds when the urgent SQ's CQ has an unreserved slot.
       The shared case is measured and reported.
     - ``top_urgent_shared_cq_s1`` to ``_s3`` (figure in
       ``doc/verification.rst``)
   * - 27
     - SQ 3 is being deleted when a tail doorbell arrives. The doorbell sets
       the non-empty flag again and an SQE read issues after the fetch stop.
     - data corruption
     - Halted and deleting stay out of the flag and are combined with it in
       the ready vector in every cycle.
     - ``queue_state_collide``, ``top_delete_meets_traffic``
   * - 28
     - An SQE read error meets a second grant of the same SQ. The halt rewind
       is a second writer of the fetch pointer, and slots run twice or are
       never fetched.
     - data corruption
     - The fetch pointer has one writer. A halt that meets a fetch advance
       waits one cycle, and resume writes no pointer because the halt leaves
       the fetch pointer at the head (assertion).
     - ``queue_state_collide``, ``top_halt_meets_doorbell``,
       ``top_sqe_fetch_error``, ``sq_fetch_halt_meets_grant`` (the error at
       each stage of a second grant) and ``top_halt_meets_grant`` (the next
       two reads waiting at the host port and in the fetcher)
   * - 29
     - Two-entry admin CQ. Sizing still cuts admin reads to the unreserved CQ
       slots, which are 0, so row 24's fix fails.
     - hang
     - Admin reads are sized without CQ slots. CQ 0 keeps no credit and the
       credit assertion covers CQs 1 to 128.
     - ``top_admin_cq_two_entries``
   * - 30
     - The issue stage holds a CQE of a full admin CQ, or of a halted CQ,
       and every other CQ stops behind it.
     - hang of every CQ
     - A refused proposal leaves the tag at the head of its list, and other
       CQs go on. A halted or deleted CQ drains without the room check.
     - ``cpl_admin_cq_full``
   * - 31
     - A head event and the drain of a dropped read on another CQ meet in one
       update path, and one credit is lost.
     - hang
     - One update port per source kind (grant, head event, returns), summed
       per CQ in one write.
     - ``sq_arbiter_random_1`` and ``_2`` (meeting phases)
   * - 32
     - A registered SQ head read and a flag written a cycle after the tail
       add two cycles to the QD1 read, 121 against 120.
     - target missed
     - The SQ head is asked at S2 and used at S3 as before, and the
       doorbell writes the flag in its own write stage.
     - ``top_latency_s1`` to ``_s5`` (118 cycles)

Firmware fetch and completion order
-----------------------------------

A review of the firmware path after its RTL had landed found the case below.
The fix changed the context phases and the prefetch's context events.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 28 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 33
     - Routed Reads of 16 KiB with a PRP list, one at a time. Firmware writes
       FwCplCtrl 7 cycles after FwFetchCtrl, before the fetch answers. The
       answer reaches a context whose data phase has ended, no
       ``data_done`` frees its pool chunk, and the tag stays marked as
       holding it. After 32 such commands no list command starts, and a
       routed command with PRP1 and PRP2 alone that reuses such a tag takes
       page 2 from the stale list.
     - hang and data corruption
     - The prefetch announces a firmware fetch to the context before it takes
       the request, and the context stays in ``CtxFwFetch`` until the answer.
       A firmware completion in that phase waits, so the CQE and the tag
       free follow the answer. An answer that finds the data phase ended
       still raises ``data_done``.
     - ``ctx_table_late_fetch``, ``top_fw_cpl_before_fetch``

Register target during a handoff
--------------------------------

Top-level tests found that a handoff write waiting for room in the event
queue held the register target until ``rst_ni``, because the FwEvtPop that
would make the room was queued behind it. The change was reviewed before its
RTL by a reviewer who had no part in it and was given the requirements and
the changed plan. The plan they were first given also took writes behind a
waiting handoff and held their B responses, and rows 34 and 35 come from that
variant.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 28 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 34
     - FwEvtPop is a write, so a handoff that needs more pops than the
       target can hold B responses for never goes on. A fetch answer behind
       eight others, or a Delete CQ behind five other event sources, is
       enough, and fewer when host doorbell writes take places. CC.EN = 0 is
       then never taken either.
     - hang
     - FwEvtTake reads the head event and removes it. No write is taken while
       a handoff waits, so no B responses are held and firmware has no limit
       on outstanding writes.
     - ``top_handoff_evt_full_queue`` (40 Delete CQ) and
       ``top_handoff_evt_full_xfer`` (128 firmware transfers), both taking
       events with FwEvtTake while the host reads CSTS, and
       ``regs_handoff_reads``
   * - 35
     - CC.EN = 0 and the drain acknowledge are taken while a Create SQ of
       SQ 6 waits for the queue state, and the drain finishes before the
       create is applied, so SQ 6 exists after the reinitialization.
     - data corruption
     - No write is taken while a handoff waits, so CC.EN = 0 and the drain
       acknowledge are taken only after the unit has taken the handoff.
     - ``regs_handoff_write_waits`` (CC.EN = 0 or a doorbell presented
       while each kind of handoff waits, each taken after the handoff's B)
       and ``top_handoff_evt_full_queue`` (a host doorbell presented while
       a Delete CQ waits, applied after its B)
   * - 36
     - ``rst_ni`` while a handoff waits leaves the accesses already taken
       without a response, and their masters wait for good.
     - hang of the masters
     - The interface states that accesses taken before ``rst_ni`` get no
       response and that a request no unit has taken is lost. The
       interconnect on the register port is reset with the block.
     - ``top_reset_mid_traffic``, ``top_reset_first_cycle`` and
       ``regs_reset_in_handoff`` (reset with a handoff, a read and a write
       in the target, then a read and a write in the first cycle after it)
   * - 37
     - The parser dropped a routed command waiting in its output stage only
       while the routed-command FIFO was full. A firmware pop after
       EvtDisable let it into the FIFO during the drain.
     - minor
     - The parser drops it from the first stop cycle whether or not the FIFO
       has room.
     - ``top_disable_full_rcmd`` and ``cmd_parser_stop_rcmd_full``

Lookups of SQs that do not exist
--------------------------------

After the gate-level run of the queue state, a lookup of an SQ that does not
exist was made to answer with zeros, and an Init of the context table was
given no state RAM word. The change was reviewed after its RTL had landed.
We worked the cases below through the queue state, the pointer tables, the
fetcher, the arbiter with its CQ credit and the context update pipeline,
and ran ``queue_state_random_1`` and ``_2``, ``queue_state_collide``,
``sq_fetch_random_1``, ``sq_fetch_halt_meets_grant``, ``ctx_table_random_1``
and ``ctx_table_late_fetch``, which pass. Row 38 is older than the change.
Its fix in ``87b52b1`` also makes row 39 unreachable.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 28 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 38
     - AR is held low, so the fetcher waits in its issue state with a read of
       SQ 2, and a grant of 8 SQEs of SQ 1 is loaded into the grant register
       and charged to CQ 1. Firmware deletes SQ 1, which finishes after the
       32-cycle settle because SQ 1 holds no command, then deletes CQ 1 and
       creates it again with 64 entries (credit 63). AR is released, the
       fetcher takes the grant, the lookup answers zeros and the 8 SQEs
       return to CQ 1, whose credit becomes 71. If SQ 1 is created again
       instead, the old grant fetches from the new SQ while its charge stays
       on the old CQ. The grant register waits on the fetcher without a bound,
       so the settle does not cover it, and the old RTL did the same.
     - CQ credit above the CQ size
     - The fetcher reports an SQ busy while a grant of it is offered to the
       fetcher, in it, or has its CQ slots on the way back, and the queue
       state ends a deletion only when the SQ is not busy. The return then
       comes before EvtSqDeleted and so before any delete of the CQ.
     - ``top_stale_grant_delete``, which trips ``a_port_in_range`` of
       ``hnv_cq_credit`` on ``7c33842``
   * - 39
     - A lookup of an SQ whose deletion finishes in the lookup cycle reads the
       SQ RAM, because the valid bit is still set, while the pointer tables
       see it cleared one cycle later. The answer carries the SQ's size and
       base with tail and fetch pointer 0, not the zeros the architecture
       states. The read is still sized to 0. Only a grant that waited as in
       row 38 can meet this cycle.
     - minor
     - None needed after row 38. A lookup is made only while the grant is
       in the fetcher, and the deletion cannot end then.
     - Reasoning only, not run
   * - 40
     - Checked and found sound. A Create SQ is held while a lookup is
       presented, so a create in the next cycle finds both halves of the
       answer at zero and a write in that cycle leaves the RAM read register
       alone. A size of 0 means one entry, so the fetcher sizes the read to
       0 (queue end 1, page 64) and issues no AR, fetch advance, head advance
       or count. The whole grant returns to the pool and to the CQ that the
       SQ's CQID names. Reinit in either lookup cycle drops the answer, and in
       the answer cycle the fetcher ignores it. An Init ignores the word it
       is given, and a forwarded word from stages 3 to 5 after its tag was
       freed is known, so the change only stops an unloaded read register
       from reaching the entry. Events right after an Init take its result by
       forwarding.
     - none
     - None needed
     - ``queue_state_collide``, ``sq_fetch_random_1``,
       ``ctx_table_random_1`` and reasoning

Dispatcher answers behind transfers in flight
---------------------------------------------

The disable tests on new seeds found aborted transfer responses that came
before the host B of the transfer they stood for, so the dispatcher was made
to hold the answers it makes itself until every transfer it sent to the
walker has been answered (``1a15e2c``). The change was reviewed after its RTL
had landed, by reading the dispatcher, the walker, both DMA units and the
register target, with no simulation. Row 42 is older than the change.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 28 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 41
     - A back-end transfer of tag 5 is in flight and firmware sends a
       zero-length transfer of tag 9, which is refused. The DMA answer of
       tag 5 leaves the done FIFO and the count reaches 0, the refused answer
       is pushed as EvtXferDone one cycle later, and firmware reads it while
       the back end still holds ``xrsp_ready`` low. The first wording of the
       rule said the refused transfer is answered after every earlier one,
       which does not hold across the two consumers.
     - minor
     - The interface now states the order per consumer. Responses of one
       tag reach the back end in request order, EvtXferDone events follow
       the answers of every transfer taken before them, and the order
       between a transfer response and an EvtXferDone is free.
     - ``top_disable_msix_s2`` and ``top_disable_buffer_s3``, which fail
       on ``f94f3b9``, for the back-end order. The cross-consumer case is
       reasoning only.
   * - 42
     - A 1 MiB firmware transfer on a PRP list waits in the walker queue at
       CC.EN = 0, and firmware writes the drain acknowledge before its
       EvtXferDone. The walker does not use ``stop`` and walks the queued
       transfer in full (about 2,800 cycles) while the DMA drops its
       segments, and recovery waits for the walker. RDY falls long after
       ``T_drain`` from the acknowledge.
     - major
     - The drain acknowledge procedure now has firmware wait for the
       EvtXferDone of every firmware transfer it sent, so that answer is the
       last response owed. A walker that ends its transfers under ``stop``
       was not built.
     - ``top_disable_fw_xfer_read``, ``_write`` and ``_queued`` on three
       seeds each, in which firmware waits for every EvtXferDone before the
       acknowledge. With that wait taken out of a scratch copy of the
       firmware model, ``_read`` and ``_queued`` failed the ``T_drain``
       check (RDY = 1 on polls 2,165 and 2,288 cycles after the
       acknowledge). An early acknowledge has no specified outcome and no
       test of its own, as listed in ``doc/known_issues.rst``
   * - 43
     - Checked and found sound. Several tags with a refused entry at the
       head of the pending FIFO, a refused transfer behind a long one of
       another tag (a wait, not a hang), firmware transfers counted in and
       out through the done FIFO, a disable with transfers queued, running
       and new, reinit with a count change (reinit wins, every unit idle), a
       new transfer and a DMA answer in one cycle, the 7-bit count against
       at most about 44 transfers in flight, and no answer in flight that
       waits on the held one.
     - none
     - None needed
     - Reasoning only, and the 39 disable and drain tests

Model check
-----------

The Murphi models in ``model/`` found no error in the plan as written. The
rows below are the variants in which one rule was removed or reversed, each
caught by the models (see ``doc/model_check.rst``), with the RTL test that
covers the same rule.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Variant caught by the models
     - Found as
     - Covered by
   * - data phase ignores the open-transfer count
     - CQE before its data B
     - ``ctx_table_random_1`` to ``_3`` at random, directed
       ``top_cpl_early_cmd_response_waits_data_b``
   * - data phase checked only at the command response
     - deadlock
     - ``ctx_table_random_1`` to ``_3`` at random, directed
       ``top_cpl_cmd_response_before_last_transfer_response``
   * - doorbell checked against the acknowledged tail
     - legal doorbell rejected
     - ``cpl_head_doorbell_before_cqe_b``
   * - slot-free check against the acknowledged tail
     - one slot always empty broken
     - ``cpl_cq_full_with_cqe_b_outstanding``
   * - vector credited at CQE issue
     - MSI-X before its CQE B
     - ``cpl_msix_waits_cqe_b``
   * - no stall when the CQE-B FIFO is full
     - FIFO overflow
     - ``cpl_cqe_b_fifo_full``
   * - reinitialization before the last CQE B
     - CQE write in flight after reinitialization
     - ``cpl_disable_with_cqe_b_outstanding``
   * - coalescer not reinitialized
     - MSI-X with no CQE
     - ``cpl_disable_clears_coalescer``
   * - aborted transfer answered before its B
     - B for an idle transfer
     - ``dma_c2h_stop_late_b``, and ``top_disable_late_b`` with the
       transfer response check of every top-level test
   * - last removal loads the head at R2
     - head overwritten
     - ``cpl_add_after_last_remove``
   * - no busy stall
     - removal out of add order
     - ``cpl_back_to_back_remove_one_cq``
   * - add sees the count before the removal
     - added tag lost
     - ``cpl_add_meets_last_remove``
   * - R0 trusts the stale proposal
     - removal from an empty list
     - ``cpl_stale_pick_dropped``
