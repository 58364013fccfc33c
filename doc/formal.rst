Formal proofs
=============

We prove the properties that random simulation misses most easily on the
shared queues, the arbiter and the context update pipeline. Each proof is a
SymbiYosys job (``formal/<name>.sby``) around a small harness
(``formal/hnv_formal_<name>.sv``) that instantiates the unit at a reduced
size, drives its own reference logic, constrains the inputs with assumptions
and states the properties.

Yosys reads the sources with ``read_slang`` and ``SYNTHESIS`` defined. The
frontend takes immediate assertions and single-expression ``assert property``
only, so the implications in the units are left to simulation, and every
harness property is written as one expression. The macro tiles stay behavioral
arrays at these sizes. The harnesses also run in Verilator
(``formal_harness_random`` in ``dv/unit/formal``), where random stimulus that
obeys the same assumptions checks the same concurrent assertions.

Every proof is unbounded. The solver starts from any state with reset held in
the first cycle, and reset is free afterwards, so the properties also hold
across a reset in mid-traffic.

Results
-------

``make formal`` runs every ``formal/*.sby`` and fails on a failed or
undecided proof or a missing tool. The proofs run one after another and each
uses one core, so the total of about a minute also holds on a two-core
machine. The times are from one run, and ``fifo_ram`` took between 41 s and
59 s over two runs on a loaded machine.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Engine
     - Result
     - Time
   * - ``fifo``
     - ``hnv_fifo``, 4 entries
     - abc pdr
     - pass, unbounded
     - 1 s
   * - ``fifo_ram``
     - ``hnv_fifo_ram``, 8 entries (RAM path and prefetch buffer)
     - abc pdr
     - pass, unbounded
     - 59 s
   * - ``rr_arb``
     - ``hnv_rr_arb``, 5 requesters
     - abc pdr
     - pass, unbounded
     - 1 s
   * - ``ctx_update``
     - ``hnv_ctx_update``, 4 contexts, 3 event sources
     - smtbmc bitwuzla, k-induction at depth 10
     - pass, unbounded
     - 4 s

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

Arbiter
-------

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

The assumptions are the unit's input protocol: an offered event is held,
unchanged, until it is taken or the unit is reinitialized, event and init tags
are below the context count, an init tag has been handed out by the
allocator, and op codes and routes are legal. Reinit is free. The SQ number,
CID and pool of an init are tied to constants because the pipeline only
carries them. With the forward from the write-back stage removed
(``s1_match4`` tied low), the proof fails in 8 steps.

Not covered
-----------

- The pending lists of ``hnv_cpl_engine`` (exclusive ownership, nothing lost
  or duplicated, CQ order) have no proof yet.
- ``hnv_sq_arbiter`` (pool counters and the urgent-class bound) has no proof
  yet.
