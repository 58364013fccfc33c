Formal proofs
=============

We prove the properties that random simulation misses most easily on the
common FIFOs and round-robin arbiter, the context update pipeline, the completion
engine's pending lists and CQE crediting, the tag allocator and the
descriptor pool's free chunks. Each proof is a SymbiYosys job
(``formal/<name>.sby``) around a small harness
(``formal/hnv_formal_<name>.sv``) that instantiates the unit at a reduced
size, drives its own reference logic, constrains the inputs with assumptions
and states the properties.

Yosys reads the sources with ``read_slang`` and ``SYNTHESIS`` defined. The
frontend takes immediate assertions and single-expression ``assert property``
only, so the implications in the units are left to simulation, and every
harness property is written as one expression. The macro tiles stay behavioral
arrays at these sizes, except the descriptor pool RAM, which maps onto
``fakeram7_64x28`` even at four chunks. Its proof uses a stand-in macro
(``formal/fakeram7_64x28.sv``) whose read data is free, which is sound
because the pool counters never look at descriptor data.

The FIFO, arbiter, context update, pending-list and allocator harnesses also
run in Verilator (``formal_harness_random`` in ``dv/unit/formal``), where
random stimulus that obeys the same assumptions checks the same concurrent
assertions. The pool and credit harnesses do not run there. Their rules are
also concurrent assertions in the units, which run in the unit and top-level
tests.

Every proof except ``cpl_credit`` is unbounded. The solver starts from any
state with reset held in the first cycle, and reset is free afterwards, so
the properties also hold across a reset in mid-traffic. Where k-induction
is used, the harness states the invariants that close the induction
(the list, map and read pipeline contents against the reference) as
assertions of their own, so they are proved too.

FIFOs
-----

The harness marks at most one word in the FIFO at a time and sends zero in
every other word. When the marked word is pushed it records how many words are
ahead of it and counts them down on each pop. Because the FIFO never looks at
its data, a proof for an arbitrary marked word covers every word.

- The output word is marked exactly when the count ahead is zero, so no word
  is lost, duplicated or reordered. A flush drops the marked word with the
  rest, including a word pushed in the flush cycle.
- ``count_o`` equals pushes minus pops since the last flush and never exceeds
  the depth.
- ``out_valid_o`` is never asserted with a zero count, and an offered word
  stays offered until it is taken or flushed.
- ``in_ready_o`` is low in reset and equals "count below depth" from the
  second cycle after reset.
- A stored word reaches the output within 0 cycles for ``hnv_fifo`` and
  3 cycles for ``hnv_fifo_ram``.

The RAM FIFO is proved at 8 entries because at 4 entries every word takes the
bypass into the prefetch buffer and the RAM is never used.

Round-robin arbiter
-------------------

The inputs are free. The harness checks that a grant is one-hot, goes only to
a requester, is given whenever some request is present, and matches
``gnt_idx_o``. A counter per requester counts grants served to others (grant
with ``advance_i``) while its request is held, and the proof shows it never
reaches 5. So a held request is served within 4 grants to others, which is
N - 1. The bound is tight, because the same proof with a limit of 4 fails.

Context update pipeline
-----------------------

The harness supplies the fresh-tag counter of the tag allocator and tracks one
tag, chosen freely and held after reset. Every accepted init or event is
delayed by 3 cycles in the harness and lined up with the write-back stage.

- The write-back stage carries exactly the accepted events, in acceptance
  order, with their tags.
- An answer is given for every accepted ``CtxEvXferStart`` and for nothing
  else, on the source that sent it and with its tag.
- For the tracked tag the reference starts at its init and follows every
  event on it. The open-transfer count written back equals the reference
  (plus one for each accepted start, minus one for each done), and so does
  the count stored in the state RAM. The descriptor-ready flag in each answer
  and in the RAM equals the reference, and a start is accepted only after
  descriptors are ready.
- When the write-back of the tracked tag finishes the command (the
  completion request to the completion engine), the reference open-transfer
  count is zero. A command in the parsed phase has no open transfer.
- A start accepted on a command in the firmware phase came from firmware
  (the ``firmware`` bit of the event), for every tag. With that bit left out
  of the unit's start check, the proof fails in 5 steps.

The assumptions are the unit's input protocol: an offered event is held,
unchanged, until it is taken or the unit is reinitialized, event and init tags
are below the context count, an init tag has been handed out by the
allocator, and op codes and routes are legal. Reinit is free. The SQ number,
CID and pool of an init are tied to constants because the pipeline only
carries them. With the forward from the write-back stage removed
(``s1_match4`` tied low), the proof fails in 8 steps.

Pending lists
-------------

``hnv_cpl_list`` holds the completion engine's per-CQ lists. It is proved at
2 CQs and 4 tags. At this size an add can meet the removal of the last entry
of its own CQ while the other CQ has a link read in flight, and one list can
hold every tag. The harness keeps one reference queue of tags per CQ.

- A removal is never taken from an empty list, and a CQ offers a head only
  while its reference queue holds a tag.
- The removed tag is the head of the reference queue of that CQ, so every
  added tag comes out once, in add order per CQ.
- A CQ with tags waits at most 2 cycles for its head, the link RAM read
  after a removal, so no tag is stranded.

The assumptions are that an added tag is in no list and that a removal
takes a CQ whose head is offered, as the engine's picker does. Reinit is
free. The invariants for k-induction tie the filled bit, head, tail and busy
flag of each CQ, every link word and both stages of the link read to the
reference. With the head update changed to ignore a removal in the same
cycle (the add that meets the last removal), a run of the harness at depth
12 finds a counterexample at step 4. The same rules run in Verilator as
assertions in ``hnv_cpl_list``, where each add takes a sequence number of
its CQ and each removal must return the next one.

CQE acknowledgement and credits
-------------------------------

``cpl_credit`` runs the whole completion engine at 2 CQs, 4 tags and 4-entry
CQs against a host model that takes at most 2 CQE writes at a time and a
queue state that answers a CQ lookup after 2 cycles and every SQ head read
with 0. The CQ base sets bit 20 of the CQE address to the CQ number, so the
harness can tell from each AW which vector its CQE will credit.

- A credit reaches the coalescer only in the cycle after an OKAY B was
  taken.
- The credited vector is the vector of the CQE write that the B answers,
  the oldest one whose AW was taken.
- Every AW of the engine uses the CQE ID, and a CQE done is reported only
  for a tag that was completed and not yet reported.

The assumptions are that a completion is held until taken and names a tag
not already in the engine, that the host answers only a write whose AW and
W it has taken and holds a B until it is taken, and that reinit comes with
a stop and nothing owed. Stop, CQ creates and deletes and CQ head doorbell
events are free, so a CQ can be deleted, created or halted under any CQE.

The proof is bounded at 18 cycles from reset. The first credit can arrive
at step 15 and the second at step 16, which we found with a cover run of the
same harness, so the bound covers two CQEs on different CQs from completion
to credit, with back-to-back B responses. It does not suffice for states
with the CQE-B FIFO or the issue FIFO full, which need far longer traces.
The FIFO itself is proved unbounded (``fifo``), and the engine's assertions
(``a_credit_after_b``, ``a_b_after_aw``) check the same rules in every unit
and top-level test.

CQE after data
--------------

No CQE may be written while a data write of its command lacks its B. The
units share this rule.

- ``hnv_dma_c2h`` answers a transfer only after every host B of it. This is
  covered by the DMA unit tests and not proved.
- The context update finishes a command only with its open-transfer count
  at zero (``ctx_update`` above).
- The completion engine credits the coalescer only on the CQE B
  (``cpl_credit`` above).

The end-to-end rule is a concurrent assertion in ``hnv_top``
(``a_cqe_after_data_b``), which runs in every top-level test. Each data
write ID (0 to 63) is marked open with its tag when the DMA issues its AW
and cleared when its B passes the host port. When the completion engine
loads a CQE into its AW register, no open write may carry the CQE's tag.
Checking at the load rather than at the host AW handshake is stricter,
because the load comes first. ``a_credit_after_cqe_b`` in the same section
requires that every credit to the coalescer is preceded by a CQE B at the
host port that no earlier credit used.

Tag allocator and descriptor pool
---------------------------------

``tag_alloc`` keeps the set of tags held outside the allocator at 4 tags.
The assumption is that only a held tag is returned.

- A handed-out tag is below the context count and not held, so no tag is
  handed out twice.
- The fresh-tag count stays at or below the context count and no tag above
  it is held.
- A returned tag always finds room in the free-tag FIFO.
- A tag is offered in every cycle in which one is free.

``desc_pool`` follows every chunk of a 4-chunk pool with 4 tags. A chunk is
free, reserved, being filled by a list fetch, held by one tag, or on its way
back through the release read.

- The free count never exceeds the chunk count, and the free count plus the
  reserved and owned chunks always equals the chunk count, so it neither
  underflows nor overflows.
- The free map is exactly the set of chunks that no one owns, and an
  allocation always takes a free chunk.
- A release returns exactly the chunks of the released tag.

The assumptions are the prefetch's side of the protocol: a reservation
never exceeds the free count, an allocation or an unused reservation is
returned only against a reservation, a finished or failed list names
distinct chunks that it filled, and a list is written only for a tag that
holds no chunks and whose data done is not in the pool. With the unreserve
term left out of the count, a run of the harness at depth 8 finds a
counterexample at step 4. The units keep their own assertions for the same
rules (``a_hand_out_once`` and
``a_free_out`` in ``hnv_tag_alloc``, ``count_bound_a`` and
``reserve_covered_a`` in ``hnv_desc_pool``).

Results
-------

``make formal`` runs every ``formal/*.sby`` one after another, one core each,
and fails on a failed or undecided proof or a missing tool. The times are
wall-clock times of one run on a machine shared with other jobs (load about
26 on 8 cores), which took 494 s in all and 152 s of CPU time. The commit of
that run was not recorded, and the target has not been timed on an idle
machine.

.. table::

   ==============  ==================================  =============================  ===================  ======
   Proof           Unit and size                       Engine                         Result               Time
   ==============  ==================================  =============================  ===================  ======
   ``fifo``        ``hnv_fifo``, 4 entries             abc pdr                        pass, unbounded      6 s
   ``fifo_ram``    ``hnv_fifo_ram``, 8 entries         abc pdr                        pass, unbounded      313 s
   ``rr_arb``      ``hnv_rr_arb``, 5 requesters        abc pdr                        pass, unbounded      4 s
   ``ctx_update``  ``hnv_ctx_update``, 4 contexts,     smtbmc bitwuzla, k-induction   pass, unbounded      38 s
                   3 event sources                     at depth 10
   ``cpl_list``    ``hnv_cpl_list``, 2 CQs, 4 tags     smtbmc bitwuzla, k-induction   pass, unbounded      11 s
                                                       at depth 4
   ``cpl_credit``  ``hnv_cpl_engine``, 2 CQs, 4        smtbmc bitwuzla, BMC           pass, bounded at 18  38 s
                   tags, 4 CQ entries                                                 cycles
   ``tag_alloc``   ``hnv_tag_alloc``, 4 tags           abc pdr                        pass, unbounded      51 s
   ``desc_pool``   ``hnv_desc_pool``, 4 chunks, 4      smtbmc bitwuzla, k-induction   pass, unbounded      33 s
                   tags, 4 chunks per list             at depth 4
   ==============  ==================================  =============================  ===================  ======

Not covered
-----------

- ``hnv_sq_arbiter`` (pool counters and the urgent-class bound) has no
  proof.
- ``cpl_credit`` is bounded at 18 cycles and does not reach a full CQE-B
  FIFO or issue FIFO.
- The DMA's share of the CQE ordering is checked only in simulation.
- The ``desc_pool`` and ``cpl_credit`` harnesses do not run in Verilator.
