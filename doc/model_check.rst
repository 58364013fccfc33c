Completion ordering model check
===============================

Completion ordering is a memory-ordering protocol, so we model-check it with
two Murphi models run by rumur. The message model (``model/hnv_cpl_msg.m``)
checks the protocol between the back end, the host DMA, the completion engine,
the interrupt coalescer and the host. The cycle model (``model/hnv_cpl_pipe.m``) checks the completion pipeline that
the RTL implements, one clock at a time, with its flops, its RAM latencies and
its stalls.

Both models pass. The counterexamples at the end come from variants in which
one rule was dropped or reversed, and each names the RTL test that covers the
same rule.

Message model
-------------

Each actor is a set of Murphi rules, and every handshake is one atomic step.
The interconnect and the back end keep their own copy of what is in flight, so
a response that reaches a block state that does not expect it is an error.

- The back end sends transfer requests of a tag in offset order and then the
  command response. It may send the command response at any time after the
  command request, including before it has every transfer response, and a
  command may have no transfer at all.
- The DMA issues the data writes of an accepted transfer. Host memory returns
  their B in any order and with any delay. The transfer response follows the
  last B of the transfer. The context counts open transfers, plus one at the
  transfer request handshake and minus one at the transfer response.
- The data phase ends when the command response has arrived and the
  open-transfer count is zero. The command then joins the pending list of the
  CQ.
- The engine writes the CQE of the oldest pending command when the slot at the
  tail is free and the CQE-B FIFO has room. CQE writes use one AXI ID, so they
  land and are acknowledged in issue order. The B pops the FIFO and credits the
  vector.
- The coalescer keeps one count, credited on CQE B. The timer expiry is a free
  event that is only enabled while the count is non-zero. An MSI-X request is
  raised when the count reaches the threshold or the timer has expired, and
  the handshake clears the count and the timer.
- The host consumes CQEs by phase tag and writes the CQ head doorbell with its
  current head whenever it likes, so doorbells can be late or cover several
  entries. The block accepts a head anywhere from the old head to its issued
  tail.
- The host can disable the controller once on any path. The block then drains
  and reinitializes, and the host rebuilds its CQ with the phase tags cleared.
  The back end and the interconnect are not reset by the disable.

Cycle model
-----------

One rule is one clock. It copies the flops, computes the next value of every
stage from that copy, and takes the inputs of the cycle as rule parameters:
at most one completion request {tag, CQ}, one host action (read a CQE of a CQ,
or write the head doorbell of a CQ), a CQE B, and the choice of the picker
when both CQs are ready.

- Each CQ has the flops count, head tag, tail tag and busy, and the pointers
  issued tail, phase and head (from the doorbell).
- The link RAM and the entry RAM are indexed by tag. A read addressed in cycle
  t is usable in cycle t+2.
- The add path appends at most one completion per cycle. It sees the count
  after this cycle's removal. On an empty list the tag becomes head and tail,
  and otherwise link[tail] is written and the tag becomes the tail.
- The picker is registered from the flops of the previous cycle. R0 checks the
  proposal again against the current flops and drops it if the CQ is no longer
  ready. At R0 the engine takes the head tag, the slot at the issued tail and
  the phase, advances the tail, flips the phase on wrap and decrements the
  count. A removal that leaves entries sets busy and reads link[head]. R2 loads
  the head from that read and clears busy. A removal of the last entry
  empties the list and issues no read.
- The CQE write issues AW two cycles after R0, when the entry data is usable,
  and pushes the CQE-B FIFO. The host B pops the FIFO in order after any
  delay.
- The host doorbell can come in any cycle, including the cycle of an R0. R0
  uses the head flop, with no bypass of a doorbell in the same cycle.

Running
-------

``make model`` runs each model with the commands below, from the repository
root. rumur needs no option beyond ``--output``. The generated verifier uses as
many threads as the machine that ran rumur has cores.

.. code-block:: sh

   rumur --output build/model/hnv_cpl_msg.c model/hnv_cpl_msg.m
   cc -O2 -mcx16 -o build/model/hnv_cpl_msg build/model/hnv_cpl_msg.c -lpthread
   timeout 300 build/model/hnv_cpl_msg

The binary exits with status 0 and prints ``No error found.`` on a pass. Any
assertion, invariant, ``error`` statement, read of an undefined value,
deadlock or liveness failure makes it exit non-zero with a trace.

Sizes
-----

The sizes are the smallest at which the requests collide, and the largest
whose run fits in five minutes.

.. table::

   =======  =====================================================================
   Model    Size
   =======  =====================================================================
   message  2 tags, up to 2 transfers per command, 1 data write per transfer,
            one CQ of 3 slots, one vector, CQE-B FIFO of 2, coalescing threshold 2
   cycle    2 CQs of 3 slots, 4 tags, 2 CQE stages after R0, CQE-B FIFO of 2
   =======  =====================================================================

Tags recycle in both models, so the CQ wraps without bound and a tag is reused
while the B of its previous CQE is still outstanding. Each field that is idle
in a state is undefined (for example the head and tail of an empty list, the
link of a tag that is not listed, and every field of an empty pipeline stage),
and tags are a scalarset.

We use 3 slots in the cycle model because a 2-slot CQ never exercises the busy
stall. With 2 slots the second removal from a CQ waits for the host to read
and release the first CQE, which takes longer than the head update, and a
variant without the busy stall passed at that size.

Properties
----------

.. list-table::
   :header-rows: 1

   * - property
     - model
     - how it is checked
   * - no CQE before its data is acknowledged
     - message
     - assertion at CQE issue and at the host read that no data write of the
       command is outstanding
   * - no MSI-X before the B of its CQE
     - message
     - assertion at the MSI-X handshake that a CQE B arrived since the last
       one
   * - no CQ slot written before the host released it
     - both
     - each host slot is free, written or read. A write needs a free slot, and
       only a doorbell frees a slot.
   * - one slot always empty
     - both
     - invariant on the slot states
   * - phase correct across wrap
     - both
     - invariant that the phase equals the host's expected phase exactly at
       the written and unread slots
   * - exactly one CQE per command
     - message
     - invariant that an outstanding command has a live context or one CQE,
       never both, and assertion at the host read that the command is
       outstanding
   * - order within a CQ, nothing lost or duplicated, ownership
     - cycle
     - a reference queue per CQ appended at add. R0 must remove its oldest
       tag, counts must match, an idle head must be its oldest tag, and an add
       must use a tag that is in no list.
   * - no stale message after a disable
     - message
     - assertions at reinitialization that nothing is in flight, and errors
       on any response that the receiving state does not expect
   * - no deadlock
     - both
     - rumur deadlock detection, and a liveness property (from every reached
       state a state is reachable where every command has completed, or where
       every list and the pipeline are empty)

The liveness property is checked as "always, eventually reachable". It shows
that no state is a trap, and it does not assume fairness. A disable would
trivially complete every command, so the message model allows one disable on a
path. Reinitialization returns the block to its reset state, so every state
reachable without a disable is also reached after one, where no further
disable can hide a hang.

Results
-------

The commit of these runs was not recorded. The 8-core column is one run of
``make model``. Each verifier was also generated with ``--threads 2`` and
pinned to two cores, because other machines may have only two. Most of the
time goes to the liveness pass, which runs on one thread, and the message
model took between 71 s and 108 s over our runs on one machine.

.. table::

   ================  ========  =========  ============  =============  =============
   Model             Result    States     Rules fired   Time, 8 cores  Time, 2 cores
   ================  ========  =========  ============  =============  =============
   ``hnv_cpl_msg``   no error  2,634,912  17,456,376    71 s           111 s
   ``hnv_cpl_pipe``  no error  297,432    4,759,920     126 s          155 s
   ================  ========  =========  ============  =============  =============

Other sizes were run by editing the constants. They are not part of ``make
model``, and they set the sizes above.

.. table::

   =============================================  ============  ===================  ================
   Model and size                                 Result        States               Time, 8 cores
   =============================================  ============  ===================  ================
   message, 2 tags, 1 transfer of 2 writes        no error      424,512              9 s
   message, 3 tags, 1 transfer of 1 write         no error      1,163,616            38 s
   message, 2 tags, 2 transfers of 2 writes       not finished  about 19.6 million   exploration 85 s,
                                                                                     liveness over
                                                                                     300 s
   message, 3 tags, 2 transfers of 1 write        not finished  over 37.8 million    over 300 s
   cycle, 2 CQs of 2 slots, 3 tags                no error      13,824               4 s
   cycle, 2 CQs of 2 slots, 4 tags                no error      22,688               9 s
   =============================================  ============  ===================  ================

What the models leave out
-------------------------

The message model leaves out:

- more than one data write per transfer together with two transfers per
  command (B reordering inside one transfer is covered by the separate run
  with one transfer of two writes)
- a third command, other than in the separate run with one transfer per
  command
- more than one CQ and more than one vector, and the SQ side (fetch, parse,
  SQHD)
- host-to-device data, whose transfer response waits for the data buffer B
  instead of the host B
- error statuses, CQE write errors and the CQ halt, and queue deletion
- more than one disable on a path
- a back end that sends a transfer request after the command response of its
  tag (the model treats it as an error, see the rules below)
- the coalescer count above the threshold, since the count saturates there
  and only "at threshold" and "non-zero" are observed

The cycle model leaves out:

- the coalescer and the vector credit (the CQE-B FIFO is an occupancy count)
- the halted flag of a CQ and CQE write errors
- AW backpressure (AW is issued at a fixed stage)
- controller disable
- the arbitration policy of the picker (any ready CQ may be proposed, which
  covers round robin)

Rules for the specification
---------------------------

Writing the models forced the following decisions. Each is a rule of the
specification.

- The data phase of a command ends when its command response has arrived and
  its open-transfer count is zero. Both events re-evaluate the condition, and
  a command response that arrives while transfers are open is held until the
  count reaches zero.
- The open-transfer count is incremented in the same context update that
  accepts the transfer request, so a command response accepted in a later
  cycle sees it.
- A transfer request that arrives after the command response of its tag is
  never counted. It is answered with an error and reported as a back-end
  protocol event.
- A transfer response is sent only after the B of every data write issued for
  the transfer, also when a disable aborts the transfer.
- The model releases a context when the CQE write is issued, the earliest
  point at which the CQE-B FIFO entry carries everything the B needs. The RTL
  releases it later, at the CQE's B, because the per-SQ command count used by
  queue deletion runs until that B. Holding a context longer only removes
  interleavings from those the model explored.
- CQE writes outstanding are bounded by the CQE-B FIFO, not by the CQ size,
  because the host can read and release a slot before the B of its CQE. R0
  removes an entry only if the FIFO has room for it and for every CQE in the
  stages between R0 and AW.
- The slot at the tail is free when (tail + 1) mod size differs from the head
  of the last accepted doorbell. A head doorbell is legal from the old head up
  to the issued tail. R0 uses the head flop and ignores a doorbell in the same
  cycle.
- The vector count is credited only on CQE B. The MSI-X request is raised only
  from a credited count or an expired timer, and its handshake clears the
  count and the timer. CQE Bs that arrive between the request and the
  handshake are covered by that request. The timer runs only while the count
  is non-zero. The count saturates and never wraps.
- From a disable on, no CQE write, data write or MSI-X request starts. Pending
  CQEs are dropped and their contexts are freed. A valid MSI-X request stays
  valid until its handshake. A transfer in progress is answered aborted after
  the B of its issued writes, and a new transfer request is answered aborted
  at once without a write. A command whose data phase ends during the drain is
  freed, not queued. Head doorbells are still accepted during the drain.
- Reinitialization waits until every context is free, no transfer is active,
  the CQE-B FIFO is empty and no MSI-X request is valid. It then resets the
  pending lists, CQ tail and phase, coalescer counts and timers and the CQE-B
  FIFO in one step.
- The add path uses the count after the removal of the same cycle. An add that
  meets the removal of the last entry makes the added tag the new head and
  tail.
- A removal that leaves entries sets busy, and the CQ cannot be removed from
  again until R2 has loaded the new head and cleared busy. The same CQ can
  therefore see a removal at most every third cycle. A removal of the last
  entry never writes the head.
- The picker proposal is dropped when R0 finds the CQ no longer ready (count,
  busy, free slot or FIFO room).
- The link RAM and the entry RAM take a write (add) and a read (R0) of
  different tags in the same cycle, so each is a 1R1W macro. They are never
  read and written at one address in one cycle. The entry RAM read of a tag is
  taken at the R0 clock edge, so the tag can be added again from the next
  cycle on.

Counterexamples
---------------

Each row is a variant of a model with one rule removed or changed. Rows marked
(a), (b) and (c) are the planted bugs that we ran as sanity checks of the
models: the removal of the last entry loads the head at R2 (a), the busy stall
is removed (b), and the slot-free or doorbell check uses the B-acknowledged
tail instead of the issued tail (c). Every variant was caught. None of them is
in the repository.

.. list-table::
   :header-rows: 1

   * - variant
     - counterexample
     - RTL test
   * - data phase ends at the command response, ignoring the open-transfer
       count
     - a transfer is accepted, the back end sends the command response early,
       and the CQE is issued before the data B
     - ``top_cpl_early_cmd_response_waits_data_b``
   * - the data phase is checked only at the command response
     - the command response arrives before the last transfer response, the
       count then reaches zero, and the command never completes (deadlock)
     - ``top_cpl_cmd_response_before_last_transfer_response``
   * - (c) head doorbell checked against the B-acknowledged tail
     - the host reads a CQE that has landed but whose B is outstanding, and
       its head doorbell is rejected
     - ``cpl_head_doorbell_before_cqe_b``
   * - (c) slot-free check against the B-acknowledged tail
     - with one CQE B outstanding the engine writes the last empty slot, the
       tail catches the head, and the CQ looks empty with 3 slots in use
     - ``cpl_cq_full_with_cqe_b_outstanding``
   * - vector credited at CQE issue
     - the timer expires and the MSI-X handshake completes before the CQE B
     - ``cpl_msix_waits_cqe_b``
   * - no stall for a full CQE-B FIFO (message model)
     - the host reads and releases slots faster than CQE Bs return, and a
       third CQE write overflows the 2-entry FIFO
     - ``cpl_cqe_b_fifo_full``
   * - no FIFO credit at R0 (cycle model)
     - with no CQE B returning, a third CQE of the two CQs reaches AW while
       the 2-entry FIFO is full
     - ``cpl_cqe_b_fifo_full``
   * - reinitialization without waiting for CQE B
     - a CQE write issued before the disable is still in flight when the block
       reinitializes
     - ``cpl_disable_with_cqe_b_outstanding``
   * - coalescer not reinitialized
     - CQE Bs during the drain credit the count, it survives reinitialization,
       and an MSI-X fires with no CQE
     - ``cpl_disable_clears_coalescer``
   * - aborted transfer answered before its B
     - a transfer is aborted by the disable with a write outstanding, and the
       host B then reaches an idle transfer
     - none directed. The disable tests (``top_disable`` and its variants)
       abort transfers with host writes outstanding. The assertions
       ``a_drain_host_b`` and ``a_drain_buf_b`` of ``hnv_top`` require every
       B of the drain to be taken, but no check looks at when the aborted
       transfer is answered
   * - (a) removal of the last entry loads the head at R2
     - the last entry is removed, an add in the next cycle makes a new head,
       and R2 overwrites it with the stale link
     - ``cpl_add_after_last_remove``
   * - (b) no busy stall
     - a 2-entry list is removed from in two consecutive cycles, and the
       second R0 takes the old head again
     - ``cpl_back_to_back_remove_one_cq``
   * - add sees the count before the removal
     - an add meets the removal of the last entry, writes the link of the
       removed tag, and the added tag is lost
     - ``cpl_add_meets_last_remove``
   * - R0 trusts the stale proposal
     - the picker proposes a CQ whose only entry R0 removes in the same cycle,
       and the next R0 removes from an empty list
     - ``cpl_stale_pick_dropped``

The (b) variant also ran with 2-slot CQs and was not caught there, which is why
the cycle model uses 3 slots. The RTL test for it needs a CQ of at least 3
entries and a host that releases slots at once.
