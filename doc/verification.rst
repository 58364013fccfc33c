Verification
============

The block is verified by one top-level testbench, ``tb_top`` in ``dv/top``,
that drives ``hnv_top`` only through its ports. Behavioral models sit on every
port, one transaction-level reference model predicts every CQE and the data
that must end up in host memory and on the media, and checkers compare what
the ports show against it. The testbench and its model were written from the
requirements, the architecture and the interface specification, without
reading the RTL. Where the testbench and the RTL disagree, the specification
decides which one is fixed.

Every unit also has a testbench of its own in ``dv/unit``, written by the
designer of the unit. Every test runs on Verilator with assertions on and random initial state
(``--x-initial unique --x-assign unique``, ``+verilator+rand+reset+2`` and a
fixed seed per test), and prints ``TEST PASSED`` or ``TEST FAILED``.

Make targets
------------

.. table::

   ==============  ======  ==========================================================================================
   Target          In CI   What it runs and checks
   ==============  ======  ==========================================================================================
   ``lint``        yes     Verilator ``-Wall`` and slang on both file lists, waivers in ``rtl/lint_waivers.vlt``
   ``elab``        yes     Yosys reads the whole design and finds no latch, loop, undriven or multiply driven net
   ``formal``      yes     Every SymbiYosys proof of ``formal/`` (see Formal proofs)
   ``mutants``     yes     The drawn RTL faults of ``dv/mutants.tsv`` against their tests (see Mutation testing)
   ``test``        no      Every unit and top-level test of the ``tests.txt`` files, 900 s limit per test
   ``coverage``    yes     The tests of ``make test`` with line, branch and cover-point coverage, 1,800 s limit
   ``acceptance``  no      200,000 random commands in 16 jobs of fixed seed
   ``model``       no      The Murphi models of the completion ordering (see Completion ordering model check)
   ``gate``        no      Unit netlists in Icarus, and a top-level test of the whole block in Verilator
   ==============  ======  ==========================================================================================

CI runs ``.ci/run`` on a clean clone. ``lint``, ``elab`` and ``formal`` run
on one core beside ``mutants``, and ``coverage`` runs last. It fails if any of
them fails. ``coverage`` takes the place of ``test``: it runs the same test
lists with the same seeds, assertions, pass rule, METRIC checks and known
issues, and adds the coverage counters, so a failing test, a coverage figure
below 90 %, a missed cover point or an exclusion without a reason fails it.
The instrumented build takes random values in another order, so its cycle
counts can differ by a few cycles from ``make test`` on the same seed. A test
listed in ``dv/known_issues.txt`` is run and reported but does not fail the
target.

A test fails when any line of its log holds ``ERROR`` as a word, ``%Error``,
``%Fatal``, ``FAIL`` or ``Assertion failed``, wherever it stands against
``TEST PASSED``. A ``tests.txt`` that lists no test, a missing file list and
a test name used twice fail the run, ``make test-one`` included. Every entry
of ``dv/known_issues.txt`` must name an existing test that fails and give a
reason, so an entry whose test now passes fails the run as well. A proof of
``make formal`` passes only when sby reports PASS and its prepared model
(``model/design_prep.il``) holds at least one assertion, and the same rule
applies to the waiver proofs of ``scripts/mutants.py prove``.

Top-level testbench
-------------------

Bus-level models are modules clocked with the block. The host driver, the
firmware model and the tests are methods of one class, ``hnv_env``, which
reaches the register port and the reset through a virtual interface. The
reference model is a class, ``hnv_ref_model``, that the environment extends.
All models share the package ``hnv_tb_pkg``, which holds the sparse memories,
the queue models, the commands in flight and the knobs.

Memories are sparse arrays of 32-byte lines. A line that was never written
reads as a hash of its address, so unwritten host memory, data buffer and
media all have known and distinct contents. The back end's media and the
media that the reference model expects share that hash.

Random values come from streams of our own, one for each model, one for the
register port master and one for the test stimulus (the builder, the host
driver and the tests). Each is a SplitMix64 generator seeded from the test
seed and the stream's name, so a model's values depend only on its own
draws. In a Verilator build, ``$urandom`` serves every process from one
generator, and the order in which the models' always blocks run within a
time step follows the compiled design. With ``$urandom``, a latency drawn for
the host memory on the RTL could go to the data buffer on the netlist, and
the two runs would get different stimulus although the block answered alike.

.. table::

   ===============  ==========================================================================
   Port             Model
   ===============  ==========================================================================
   Register target  One AXI4-Lite master shared by the host driver and the firmware model,
                    with random B and R ready. An access cut by a reset, or offered while
                    a test drives the port by hand, is not counted as answered. The
                    handoff tests take the port for a channel-level master that offers
                    reads and writes while a handoff waits and matches each B and R to
                    the oldest access accepted. It counts an access as taken in the
                    cycle before its BVALID or RVALID rises.
   Host memory      AXI4 slave. Read data and write responses come after a latency drawn
                    per burst (up to 960 cycles, 2 us), in order per ID and in any order
                    across IDs when reordering is on. R beats of different IDs may
                    interleave and W beats may be taken ahead of their AW. AR, AW and W
                    ready follow a probability. SLVERR or DECERR is returned for bursts
                    that touch an injected address range.
   Data buffer      AXI4 slave with its own latencies, backpressure and error ranges
   MSI-X            Ready with a probability
   Back end         Issues transfer requests of random length in offset order, several
                    open per tag, fills the buffer from its media before a Read transfer
                    and writes a Write's data to the media at its command response.
                    Commands complete in random order after a latency. While
                    ``abort_all`` is high it starts no transfer and answers every command
                    it holds. On request it offers one transfer that breaks a stated rule.
   Firmware         Serves ``fw_irq_o``. It loads the namespace table, sets tags clear
                    after reset, creates and deletes queues for the admin commands it
                    pops, completes other routed commands with a fixed policy, records
                    every event and acknowledges the drain after a disable. A test may
                    give it a plan for one routed command (status, DW0, descriptor fetch
                    and transfers with their expected answers).
   ===============  ==========================================================================

The host driver builds every queue through the admin queue. It enables the
controller with AQA, ASQ and ACQ, submits Create I/O CQ and Create I/O SQ
commands that the firmware model serves, writes SQEs into host memory, rings
SQ tail doorbells one at a time or in batches, finds CQEs by their phase tag,
frees SQ slots from SQHD and writes the CQ head doorbell after each batch it
consumes.

Reference model
~~~~~~~~~~~~~~~

The builder makes each command: its SQE, its PRP list or SGL in host memory
and the ownership of every host page it uses. The model then predicts:

* the route (hardware, firmware or an immediate error) from SQID, FUSE,
  opcode and NSID,
* the status, from the parser checks in their order of priority, then the
  descriptor checks, then the injected errors (a host data or descriptor read
  error gives Data Transfer Error, a buffer error gives Internal Error and a
  back-end status is copied),
* DNR, set on Invalid Field, Invalid Namespace, LBA Out of Range, PRP Offset
  Invalid and the SGL statuses and clear on Data Transfer Error, Internal
  Error and Command Aborted due to SQ Deletion. A firmware completion keeps
  the DNR it was written with.
* DW0, as the firmware model writes it for routed commands and 0 otherwise,
* whether the command reaches the back end and whether data moves,
* the data. For a successful Read, host memory over every data segment must
  equal the expected media when the CQE arrives. A successful Write copies
  the host data into the expected media at its CQE.

SQHD cannot be predicted exactly, because the head moves when SQE data
arrives. Read as a count of SQEs placed, it must lie past the command's own
slot and the last reported head and no further than the tail the block has
been given. The SQE just below that head must also have had the last beat
of its read before the CQE's AW. At the end of a test the expected media and the back end's media
must agree on every line that either has written.

Checkers
~~~~~~~~

Every check fails the test at once with a line that names the command.

* Exactly one CQE per command. A CQE for no command in flight, a second CQE,
  and a command without a CQE at the end all fail.
* A CQE comes after its data. Every data write of the command must have its
  B before the CQE's AW, and a Read's data must be complete in host memory.
  For a command that reached the back end, the CQE's AW must also follow its
  back-end command response.
* An MSI-X comes after a CQE. The sink counts each OKAY B of a CQE of an
  interrupt-enabled CQ as a credit one cycle after the B handshake, unless a
  CQE B of that CQ has failed since the CQ was created. Every request must
  cover at least one credit counted before its valid rises, and a credit
  counted in the handshake cycle waits for the next request.
* Coalescing. A request of a coalescing vector (CD clear, TIME not 0, vector
  not 0) that rises with at most THR credits counted must not rise before the
  earliest expiry of its timer. The timer starts at the first credit after
  the previous handshake, and the expiry follows the prescaler ticks counted
  from the release of ``rst_ni``, or any phase after a drain. A FwVectorCtrl
  write since the handshake lifts this check. After such a write the looser
  of the old and new settings holds until the next request. A credited CQE
  that no request covers by the end fails.
* Coalescing deadlines. A timer request must be valid within T_timer + N
  cycles of the latest expiry while no other vector requests. A vector made
  due by a credit under settings unchanged since its handshake must request
  within T_due cycles in which no other request is valid.
* CQ slots. A CQE must go to the slot after the previous one, with the phase
  of that pass, into a slot freed by a head doorbell taken before its AW.
* CQ slot reservations. ``hnv_tb_port_bounds`` counts for each I/O CQ the
  SQEs read for its SQs, from the start of each read, less the slots freed by
  the CQ's head doorbells at their write handshake. The count must never pass
  the CQ's entries less one. The block reserves at the grant and frees at the
  head event, so its own count is never lower. The count starts at 0 when the
  CQ is created. A CQ is not checked after a head doorbell that the ports
  cannot account for, or after a failed SQE read of one of its SQs, until it
  is created again, because dropped reads return their slots without a CQE.
  Every test ends with a line that gives the reads checked and the fewest
  slots left.
* SQE reads start at the next unfetched slot, take at most eight SQEs, stay
  inside the queue and the page, and never go past the tail doorbell.
* SQE reads of halted and deleted SQs. No SQE read starts at the failed slot
  between the first error beat of a failed read and the B of the Resume SQ
  write, and none starts after the firmware model has read the SQ's
  EvtSqDeleted until the SQ is created again. A read of a halted SQ that
  starts before the refetch of the failed slot must begin where the reads
  before it ended, and is not counted as a fetch.
* SQE reads after a delete or halt, against ``N_delete``, ``K_delete``,
  ``N_halt`` and ``K_halt``. ``hnv_tb_sqe_stop`` watches the register and
  host ports only. It takes the queue memory from the Create SQ writes and
  from ASQ and AQA at CC.EN, cycle 0 of a delete from the rise of BVALID of
  the Delete SQ write, and cycle 0 of a halt from the R handshake of the
  failed read's last beat, moved to the end of a run of low RREADY that
  follows it. The failed read is the first SQE read with an error beat while
  its SQ is not halted. A read starts when ARVALID rises or stays high after
  a handshake, and ``H`` counts the cycles with ARVALID high and ARREADY low
  between cycle 0 and the start. Each read after cycle 0 must start by
  cycle N + H, and its index in the window must not pass K. The windows end
  at the next Create SQ of the QID, and a halt window also at the refetch.
  Every EvtSqeFetchError that firmware reads must name the oldest failed
  read whose event it has not popped. A halt in which four other such events
  were not popped at some cycle from its first error beat to the cycle after
  its cycle 0 is counted and not checked, since the bounds assume room in
  the fetcher's event queue. Every test ends with a line that gives the
  worst figure against each bound, the reads, deletions, halts and
  refetches, the halts whose cycle 0 moved, and the halts left unchecked with
  their reads. A second line from the host memory model gives the reads
  checked by the rule above.
* Admin and urgent SQE reads in WRR mode, against the four reads of the SQ
  arbitration rules. ``hnv_tb_port_bounds`` watches the register and host
  ports only. A tail doorbell of the admin SQ or an urgent SQ that finds
  every posted SQE of its SQ read opens a window at its write handshake
  (cycle 0), and the next SQE read of the SQ closes it. Each SQE read of
  another SQ that starts in the window counts, and a fifth fails the test
  when the window is checked. A window is checked only where the ports show
  every condition of the rule, from cycle 0 to the SQ's own read:

  - no other AR, AW or W valid on the register port,
  - the SQ created, not deleted and without a failed SQE read,
  - a free context in its pool, counted as SQEs read less CQEs acknowledged
    64 cycles earlier, against 8 for the admin SQ and 16 for the urgent
    class, where every CQ of an urgent SQ serves urgent SQs alone,
  - no SQE read of the admin SQ or of an urgent SQ open or ended within the
    last 8 cycles, so that the pool has a read slot,
  - for an urgent SQ, a CQ slot not reserved, counted as SQEs read less the
    head advances of CQ head doorbells taken 136 cycles earlier,
  - no other admin or urgent SQ with SQEs posted and not read.

  The other windows are measured only, and the end-of-test line counts them
  by the first condition missed.
* CQE writes of a halted CQ, against the last CQE AW of the completion
  engine table. Cycle 0 is the handshake of the first CQE B of a CQ with
  SLVERR or DECERR, which belongs to the oldest CQE AW without a B. Every
  CQE AW into that CQ's memory that starts after cycle 0, until the CQ is
  deleted or created again, must start by cycle 4. The ports show neither
  when the engine takes the B nor the room in the W order queue, so the
  rule is checked where, from cycle 0 to cycle 4, BREADY stays high, every
  AW and W beat is taken when offered and no data write owes W beats. Other
  halts are measured only.
* Transfer answers after their host writes. A transfer response of a Read
  at the back-end port, and an EvtXferDone that firmware reads for a
  firmware transfer to the host, whatever its status, must come after the B
  of every host write issued for that transfer. The writes are tied to their
  transfer by tag and data offset, and a test fails if it moved host data
  for such transfers and tied none of it.
* Host data reads and writes touch only pages of a command in flight that
  has reached the back end, and writes only the bytes of its segments.
  Descriptor reads touch only list and segment pages of a command being
  fetched.
* Host port protocol: AxSIZE 5, INCR, AxCACHE and AxPROT 0, at most 16 beats,
  no 4 KiB crossing, data requests inside one 512-byte block, descriptor reads
  qword aligned and ending by the next 512-byte boundary, IDs in range, a data
  ID reused only after its last beat or its B, WLAST on the last beat and no
  strobe below the start address.
* Buffer port protocol: bursts of at most 17 beats that do not cross 4 KiB,
  at most eight reads and 16 writes outstanding, accesses only inside an open
  transfer's buffer range. A buffer read that finishes after its transfer's
  buffer was freed fails.
* Valid is held with a stable payload until ready on every channel the block
  drives, every ready and valid output is low while ``rst_ni`` is low, and
  no request valid rises more than 64 cycles after the B of a CC.EN = 0 write
  (concurrent assertions).
* Back end. Every command request matches a fetched command with the same
  opcode, NSID, SLBA, NLB, FUA and LBA size. Commands with equal fields are
  matched oldest first, preferring the same FUA.
* Nothing left open at the host port. A ledger at the host pins records
  every AR and AW taken and the R beats, W beats and B each one is owed. An
  R beat or B that no request asked for fails at once. At the end of every
  test the host memory model stops its response gaps and ready drops and
  drains for at most 4,482 cycles (derived below), counted from
  the last AR, AW or W taken. The test then fails if any request is
  unanswered, a W beat is owed or a request waits at the port. A test that
  ends in a disable is checked the same way, and one that ends in reset must
  leave the ledger and the model empty.
* CQE B cycles. Every test reads the B cycle of a CQE through one helper,
  which waits for the B for at most the drain bound and fails the test if it
  has not come, because the host can take a CQE by its phase before its B.
* Open SQE reads are recorded per SQ. ``top_sqe_fetch_error`` requires a
  read of the failed SQ to be open at its resume.
* Every test ends with a "Checked:" line that counts the CQEs, SQHD
  values, read segments, deletion aborts, media lines, SQE reads after a
  resume and MSI-X rises that were checked. A test that submitted commands
  and checked no CQE fails.
* A cycle limit and a stall watchdog (no completion for 400,000 cycles while
  commands are open) end a hung test with a dump of every queue. An admin
  command whose CQE is not consumed 200,000 cycles after its submission ends
  the test the same way.

The host drain bound is derived from stated limits before any run:

* L = 3,200 cycles is the longest latency the host model may be set to for
  one answer (the first R beat after the AR handshake, or the B after the
  last W beat). The model fails a test whose knobs allow more. It is the
  setting of the slow SQE reads of ``top_delete_sq_in_flight`` (200 + 3,000)
  and lies above the 2 us (960 cycles) of the requirements. A descriptor
  read that a test holds is answered at its release, which every such test
  passes before it ends.
* R = 1,280 is the most R beats the block can owe: 64 data reads, 8 SQE
  reads and 8 descriptor reads of at most 16 beats each. At most 128 B are
  owed (64 data writes and the 64 entries of the CQE-B FIFO), which is fewer.
* 2 cycles cover the model's output register and the ledger.

Every answer owed is due within L, and R then carries one beat a cycle, so
the bound is L + R + 2 = 4,482 cycles. It assumes that the block takes every
R beat and B when offered and sends the W beats of a taken AW without a gap.
The interface states this only during a disable (Controller disable), so a
block that stalled its host port longer outside a disable would fail this
check without breaking a stated rule. The longest drain of the top-level
tests (``make test-one`` of all of them) was 2,718 cycles
(``top_end_in_disable``).

The recovery tests add these checks:

* Capacity after a recovery. With the back end holding every command, 1,024
  Reads on 16 SQs must bring 1,016 commands to the back end at once (the
  eight admin contexts excluded). 200 routed SQEs behind a routed-command
  FIFO that firmware leaves alone must fetch at least 152 (32 FIFO entries
  and 120 staging slots). 48 Reads with a one-chunk PRP list must bring 32 to
  the back end at once, and a 64-entry CQ that the host does not consume
  must fill to 63 CQEs.
* Queue deletion. Every fetched SQE of the deleted SQ has its CQE, and the
  last B comes before EvtSqDeleted. A command whose SQE data arrived after
  the FwQueueCmd write completes with Command Aborted due to SQ Deletion, a
  command at the back end completes with its own status, and SQEs not
  fetched are never fetched. Every CQE with Command Aborted due to SQ
  Deletion must follow the handshake of a Delete SQ write for its SQ.
* Reads after a resume. In every test, the first SQE read of an SQ after its
  Resume SQ write must not start while a read of that SQ issued before the
  halt is still open.
* Disable, counted from the B of the CC.EN = 0 write. A request that starts
  on the buffer, back-end command or MSI-X port after ``N_stop`` fails, and
  at most four host reads and three host writes may start after it, each
  only after the handshake of the one before. A CSTS poll whose AR handshake
  comes ``T_drain`` cycles or more after the last response owed must read
  RDY = 0.
* SQE fetch error. EvtSqeFetchError names the first slot of the failed read,
  EvtSqResumed follows the resume, and every SQE reaches the back end once.
* CQE write error. EvtCqeWriteError names the CQ, and no CQE write and no
  MSI-X on its vector follow in the next 8,000 cycles.
* Handoffs with the event queue full. Once a handoff has waited 2,000 cycles
  for its B, a CSTS read and reads of the handoff's own registers must be
  answered within 1,000 cycles and before that B, and the registers must
  read as written. From 5,000 cycles a second context reads FwEvtCount and
  then takes events with FwEvtTake. The takes must find at least as many
  events as FwEvtCount showed, each event must come exactly as often as
  expected, and at the end the events taken plus FwEvtCount must equal the
  events raised.
* Writes during a handoff. A write that follows a handoff must be taken
  after the handoff's B, at least one write must be offered while a handoff
  waits, and the target may accept only one access per channel beyond the
  one it serves. Every write must get an OKAY B, and no wait of the phase
  may pass 400,000 cycles.

Measurements
~~~~~~~~~~~~

Throughput and share figures are taken over a window in steady state.

.. table::

   =================================  =============================================================
   Metric line                        Definition
   =================================  =============================================================
   ``qd1_read_cycles``                QD1 4 KiB Read, from the cycle in which AW and W of the SQ
                                      tail doorbell are both taken to the MSI-X handshake, less
                                      the 128 beats on host W, with host memory, data buffer and
                                      back end answering in the next cycle. Worst of eight reads
                                      after a warm-up read.
   ``urgent_fetch_cycles``            Urgent SQE in WRR mode, from its doorbell handshake to the
                                      AR handshake of its SQE read. Queues 1 to 127 hold 24
                                      Flushes each that the back end holds for 20,000 cycles, and
                                      the normal commands hold the 1,000 normal contexts. Worst of
                                      eight.
   ``read_4k_mcmds_per_s``            4 KiB random Reads, 64 queues at depth 32, back end 60 us,
                                      host latency up to 2 us, counted at CQE consumption over
                                      60,000 cycles after 40,000 of warm-up
   ``seq_read_gbytes_per_s``,         128 KiB sequential Reads, and separately Writes, on four
   ``seq_write_gbytes_per_s``         queues at depth 4, host latency 1 us, 16 KiB transfers.
                                      Bytes at the host port over 60,000 cycles after 30,000 of
                                      warm-up.
   ``disable_stop_cycles``            From the B of the CC.EN = 0 write to the last request start
                                      at the host, buffer, back-end command or MSI-X port
   ``disable_drain_cycles``           From the last response owed (host R or B, buffer R or B,
                                      back-end command response, MSI-X handshake, B of the
                                      firmware drain acknowledge) to the AR handshake of the last
                                      CSTS poll that read RDY = 1, with CSTS polled back to back
   ``disable_fw_xfer_answer_cycles``  From the B of the CC.EN = 0 write to the last EvtXferDone
                                      taken by firmware, in the ``disable_fw_xfer`` tests
   ``hol_wait_cycles``                ``W_hol`` of each 4 KiB Read transfer offered during a 1 MiB
                                      Read cut into 512-byte transfers, less the largest such time
                                      at idle. Bound 16 x 16 + 148 + 16 = 420 cycles.
   ``wrr_all_busy``,                  SQE reads per class over 150,000 cycles in which host reads
   ``wrr_medium_empty``,              answer after 1,000 cycles. Each class must get
   ``rr_shares``                      N x (W + 1) / P of the N reads with an error below W + 1,
                                      and SQEs equal to its reads times 2^burst.
   ``wrr_strict``                     Doorbell-to-fetch cycles of an urgent and an admin SQE rung
                                      under that load. At most the three grants already picked
                                      may come first.
   ``strict_reads_ahead``             SQE reads of other SQs that start from the tail doorbell
                                      handshake of an admin or urgent SQ to its own SQE read, worst
                                      over the checked windows and then over the windows measured
                                      only. Bound 4.
   ``halted_cqe_aw_cycles``           Cycles from a failed CQE B to the latest CQE AW of its CQ
                                      started after it, worst over the checked halts and then over
                                      the halts measured only. Bound 4.
   ``arb_burst``                      SQEs and SQE reads of each burst case, against the posted
                                      count, the burst and the page end
   ``coalesce_msix``,                 MSI-X requests per vector after every CQE against the
   ``shared_vector_msix``             model's prediction. A timer request must come between
                                      (TIME - 1) and TIME units, plus 64 cycles, after the first
                                      CQE B that follows the previous request. The MSI-X sink
                                      applies the tighter bounds above.
   =================================  =============================================================

Tests
~~~~~

Each test is a ``+TEST`` name of ``tb_top``. ``dv/top/tests.txt`` gives every
line its own seed, and the suffixes ``_a``, ``_b`` and ``_s1`` to ``_s5`` are
seeds of one test.

.. table::

   ======================================  ===============================================================
   Test                                    What it does
   ======================================  ===============================================================
   qd1_read, qd1_write, qd1_flush, qd1     One Read, one Write read back, Flush on two namespaces, and all
                                           three with 512-byte LBAs
   prp_two_pages                           PRP1 at an offset with exactly two pages
   prp_list_chain                          Lists that chain in a page's last entry, a list that fills its
                                           page, a 1 MiB list, chained pages that start at an offset
   xfer_1mib_4k, xfer_1mib_512             1 MiB Write and Read, whole and split transfers
   prp1_offsets                            Reads and Writes with PRP1 at every dword offset
   doorbell_wrap                           SQs of 8 and 5 entries and CQs of 4 and 3, wrapped many times
   doorbell_invalid                        Values at or past the size, a head past the issued tail, a head
                                           overrun, missing queues, doorbells while disabled
   parser_errors, host_errors              Every parser status and its priority, and host, buffer,
                                           back-end and descriptor read errors
   sgl, sgl_count, sgl_lengths             SGL descriptor kinds, 256 and 257 descriptors, lengths past the
                                           data and past 32 bits, bad subtypes
   cq_full                                 32 SQs feed one 64-entry CQ that stops draining, 1,024 commands
   full_cq_lists                           A 10-entry CQ full of 1 MiB list Reads beside three other CQs
   random_one, random_many                 Random commands and errors on one queue, or on 4 to 16 queues
                                           in RR or WRR, reordering host, backpressure everywhere
   errors_directed, errors_random          SLVERR and DECERR on every access kind, and random traffic with
                                           a quarter of the commands failing and SQE reads resumed
   xfer_order                              A transfer into a bit bucket while the one before still reads
   acceptance                              2,000 commands of the acceptance mix
   reset_only, reset_mid_traffic           Reset after bring-up and in random traffic, then bring-up.
                                           ``reset_mid_traffic`` fails unless the reset finds a Write
                                           whose CQE was checked and not yet consumed
   reset_first_cycle                       Accesses and a transfer offered through reset and just after
   reset_stale_tag                         ``rst_ni`` while tags are held, a stale transfer, CC.EN = 1
                                           before tags clear
   disable                                 Disable with 64 host reads open, W beats owed, transfers and CQE
                                           writes in flight, routed commands and a full CQ, then enable
                                           and the capacity check
   disable_host, _buffer, _backend,        The same with a slow host (ready 30 %), buffer or back end
   _msix, _desc                            (ready 10 %), MSI-X ready 3 %, or list reads 1,500 cycles late
   disable_*_s2, disable_*_s3,             Every disable and drain test again on two more seeds
   drain_worst_s2, drain_worst_s3
   disable_routed_fifo, disable_full_cq    Twelve routed commands queued, or a full CQ of list commands
   disable_full_rcmd                       33 routed Write Zeroes that firmware never pops, so the FIFO is
                                           full and one waits in the parser, then the disable
   disable_enable_during_drain             New admin queues and CC.EN = 1 written during the drain
   disable_fw_xfer_read, _write, _queued   A routed 1 MiB Read or Write on a three-page PRP list with
                                           three firmware transfers sent, disabled while the first moves
                                           data or, in ``_queued``, while the large one waits behind it at
                                           the walker. Firmware acknowledges the drain after all three
                                           EvtXferDone events, each test on three seeds
   delete_sq_in_flight                     Delete SQ with SQEs at every stage, re-create, admin delete
   delete_sq_desc_held                     Four rounds of a PRP list or SGL command whose descriptor read
                                           the host holds for 6,000 cycles while SQ 1 is deleted. The
                                           held command must complete with its own status, and no
                                           EvtSqDeleted may come while the read is held or before any
                                           CQE B of the SQ
   end_in_disable, end_in_reset            The test ends with 8 host data writes waiting 2,000 cycles
                                           for their B, in a disable with RDY = 1 or in reset
   stale_grant_delete                      A grant of SQ 1 waits behind a held host AR while firmware
                                           deletes SQ 1 and then creates CQ 1, SQ 1 on CQ 3, or both
                                           again. The new SQ 1 is rung past its CQ's free slots before AR
                                           opens. Each new queue and the old CQ 1 must then take exactly
                                           63 SQEs of a 64-entry CQ that the host holds.
   cqe_write_error_delete                  SLVERR on a CQE write, the CQ halt, then deletion
   disable_meets_tag                       40 rounds of one eight-SQE doorbell and CC.EN = 0 written 0 to
                                           39 cycles after the last R beat of the SQE read, so the stop
                                           meets a command that waits for its tag in the parser
   finish_full_event_queue                 Refused doorbells fill the event queue and the doorbell check
                                           queue while firmware takes no event, then SQ 1 is deleted. For
                                           2,000 cycles FwEvtCount reads 32 and FwStatus bit 5 stays
                                           clear, and EvtSqDeleted follows the 36 doorbell events once
                                           firmware takes them
   cqe_error_last_aw                       24 failed CQE writes among Flushes on two CQs, with the B
                                           latency swept from 1 to 8 cycles and the slot from 3 to 7,
                                           the CQ deleted and created again each time. Fails unless a
                                           checked halt has a CQE AW after its failed B.
   sqe_fetch_error                         SLVERR and DECERR on one of several SQE reads, resume at once
   halt_rready_low                         Eight failed SQE reads on SQs 1 to 4 whose last beat waits in
                                           the R skid entry behind a list beat that the descriptor
                                           prefetch refused while the event queue is full, so that RREADY
                                           stays low after it for 13 to 212 cycles. Fails unless cycle 0
                                           of each halt moves and the halt is checked.
   halt_meets_grant                        A failing SQE read whose last beat is swept across the next two
                                           reads of its SQ, one held at the host port and one in the
                                           fetcher, then resume
   sq_stop_late_reads                      SQ 1 deleted 48 times while its reads are sized and issued,
                                           beside list Reads and Writes on the AR port, with AR ready 60 %
                                           or held across the delete's B. Then 32 halts behind a held AR,
                                           half with interleaved data beats and a slow buffer, and five
                                           halts while firmware reads no event. Fails unless a delete and
                                           a halt are each followed by two reads, delete reads start both
                                           with and without held cycles, and a halt is left unchecked.
   fw_routed_list, fw_xfer_errors          Firmware data movement after a descriptor fetch, and bad
                                           firmware transfers and fetches
   fw_routing, fw_ns_route                 Routed opcodes, fused and broadcast commands, a full routed
                                           FIFO, and a namespace routed to firmware
   fw_window_regs, fw_events               Firmware window read-back, back-end rule breaches, shutdown
   fw_backend_tag                          A back-end transfer for the tag of a routed command
   rcmd_header_reset                       FwRcmdHeader and FwRcmdSqe read 0 with the FIFO empty after
                                           reset, a pop, a drain and a reset after routed commands
   handoff_evt_full_queue                  40 Delete CQ writes while firmware takes no event. While one
                                           waits, FwEvtCount reads 32, and an SQ doorbell and an INTMS
                                           write are held until its B. A second context then takes the
                                           events with FwEvtTake, and the rung Read must complete
   handoff_evt_full_xfer                   The same with 128 firmware transfers of a 512 KiB routed Read,
                                           the next transfer's parameter writes held behind each
                                           FwXferCtrl
   admin_behind_stalled_backend            Routed commands while a stalled back end holds the contexts
   backend_stall_release                   200 commands behind a stalled back end, then released
   cpl_early_cmd_response_waits_data_b     Command responses early, host B 1,500 to 3,000 cycles late
   cpl_cmd_response_before_last_transfer   Command responses before the last transfer response (full
                                           name ends in ``_response``)
   coalesce, shared_vectors                THR, CD, timers and TIME 0 per vector, and shared vectors
   wrr_weights, rr_shares, arb_burst       Class shares, strict classes under load, SQ bursts
   hol_blocking                            4 KiB Reads beside a 1 MiB Read of 512-byte transfers
   latency, urgent_latency                 The QD1 and urgent figures, five seeds each
   strict_reads_ahead                      48 urgent and 48 admin SQEs rung one at a time, with the
                                           register port quiet, while six normal SQs stream grants.
                                           The gap before each doorbell moves one cycle a round, and
                                           host ready is 60 % in the second half. Fails unless an admin
                                           and an urgent window are checked and a read goes ahead in
                                           one of them.
   perf_reads, perf_seq_read, _write       The three throughput figures
   ======================================  ===============================================================

Every firmware event code is raised and checked by a directed test:

.. table::

   ====================  ==========================================  ====================  ==========================
   Event                 Tests                                       Event                 Tests
   ====================  ==========================================  ====================  ==========================
   EvtDoorbellValue      doorbell_invalid                            EvtShutdown           fw_events
   EvtDoorbellReg        doorbell_invalid                            EvtSqDeleted          delete_sq_in_flight,
                                                                                           cqe_write_error_delete
   EvtSqeFetchError      sqe_fetch_error                             EvtFetchDone          fw_routed_list,
                                                                                           fw_xfer_errors
   EvtCqeWriteError      cqe_write_error_delete,                     EvtFetchError         fw_xfer_errors
                         cqe_error_last_aw
   EvtBackendBreach      fw_events, fw_backend_tag                   EvtXferDone           fw_routed_list,
                                                                                           fw_xfer_errors
   EvtDescNotReady       fw_backend_tag, reset_first_cycle,          EvtSqResumed          sqe_fetch_error
                         reset_stale_tag
   EvtDisable            disable and its variants                    EvtCqDeleted          delete_sq_in_flight,
                                                                                           cqe_write_error_delete
   EvtDrainDone          disable and its variants
   ====================  ==========================================  ====================  ==========================

The corner cases of the requirements are run by these tests:

.. table::

   ===================================================  ==========================================
   Case                                                 Test
   ===================================================  ==========================================
   A PRP list whose last entry chains at the page end   prp_list_chain, acceptance
   PRP1 with an offset and exactly two pages            prp_two_pages, acceptance
   A doorbell that wraps past the queue size            doorbell_wrap, doorbell_invalid
   A full CQ with 1,024 commands completing             cq_full
   SGL bit buckets on reads                             sgl, random_one, random_many, acceptance
   ===================================================  ==========================================

Cover points
------------

The cover points are cover properties in ``hnv_tb_cover``. The models count
the transaction-level ones when a CQE is written, and the module samples the
port-level ones. A point counts the cycles in which it was seen, and the
points are off while ``rst_ni`` is low.

.. table::

   ==============================  ================================================  =========
   Point                           Counted when                                      Hits
   ==============================  ================================================  =========
   ``prp_chain_page_end``          A PRP command used more than one list page        148
   ``prp1_offset_two_pages``       PRP1 at an offset, data over exactly two pages    3,836
   ``sgl_bucket_read``             An SGL Read had a Bit Bucket                      212
   ``sq_tail_doorbell_wrap``       A legal SQ tail doorbell below the one before     443
   ``cq_head_doorbell_wrap``       A legal CQ head doorbell below the one before     513
   ``cq_full``                     A CQE write left its CQ full                      19
   ``cq_full_1024_open``           The same while 1,024 or more commands were open   1
   ``cq_full_1024_cqes``           A CQE write left 1,024 CQEs unreleased in a full  1
                                   CQ, from the CQE addresses and head doorbells
   ``cq_phase_wrap``               A CQE went to the last slot of its CQ             513
   ``host_r_interleave``           An R beat of another ID inside a read burst       863,639
   ``host_b_reorder``              A data write B ahead of an older open write       214,102
   ``status_*``                    A CQE carried that status (15 points)             5 to 58,257
   ``event_*``                     The firmware model read that event (15 points)    1 to 71
   ==============================  ================================================  =========

The PRP and SGL points count successful commands only. The status points are
one per status of the status table, one for Invalid Command Opcode from
firmware and one for a back-end media status (SCT 2). The hit counts are from
``make coverage`` on ``f150508``, whose RTL is older than the current one,
and are the last per-point figures printed. Every point was hit again on
``772dcc9`` (see Results).

Coverage
--------

``make coverage`` builds every testbench of ``make test`` with
``--coverage-line --coverage-user``, runs every test, merges the data with
``verilator_coverage`` and counts only the files under ``rtl/``. A line counts
once whatever the number of instances or testbenches that hold it, and so
does a branch arm (one arm of an ``if`` or ``case`` in the lcov report).
``build/coverage/annotate`` holds the annotated sources. The coverage builds
drop Verilator's UNOPTFLAT warning, which the coverage counters once raised
in ``hnv_irq_coalesce``. The target fails when:

* fewer than 90 % of the lines or of the branch arms are hit,
* a test fails that ``dv/known_issues.txt`` does not list, or a test writes
  no coverage data (a time-out writes none),
* a cover point of ``hnv_tb_cover`` is not hit or is missing from the data,
  or the data holds a point that it does not declare,
* a tool is missing, a ``verilator_coverage`` step fails, or a line of the
  merged data or of the lcov report cannot be parsed,
* an exclusion is malformed or listed twice, or names a line or arm that is
  hit or does not exist,
* a file of ``rtl/hnv.f`` that contains an ``always`` block has no line
  record in the merged data.

Each test's data file is deleted before the test starts. A listed test that
fails still has its data merged, because its stimulus ran to the end.

A line that cannot be reached through the ports is excluded in
``dv/coverage_exclusions.txt`` as ``rtl/<file>:<line>[-<line>]``, and a
branch arm as ``rtl/<file>:<line>:<arm>``, each with its reason.

.. table::

   ===================================  ===================================================
   Excluded                             Reason
   ===================================  ===================================================
   ``hnv_cmd_parser.sv:320``,           Default arm of a state case. The state register is
   ``hnv_desc_list.sv:315``,            reset and only ever assigned named states, each of
   ``hnv_seg_walk.sv:418``,             which has an arm of its own.
   ``hnv_sq_fetch.sv:207``
   ``hnv_desc_pool.sv:277-278``         A translation that leaves at a full count needs
                                        four descriptor reads open, and the segment
                                        walker, the only reader, keeps one. An
                                        assertion of a count of at most 1 held in 15
                                        list tests on a scratch copy.
   ===================================  ===================================================

Verilator 5.052 never counts a branch arm whose statement is a ``return``, as
in ``case`` items that return from a function, so such lines read 0 even where
a test takes them. We leave them in the count as misses rather than exclude
them. They are the class, pool, next-class and weight functions of
``hnv_sq_arbiter`` (ten lines and 14 arms), which the WRR tests take, and the
length saturation of ``hnv_desc_fill`` and ``hnv_seg_walk`` (two lines and
four arms), which ``top_sgl_lengths`` drives.

Acceptance run
--------------

The first use case is accepted on 200,000 commands of the ``acceptance``
test. ``make acceptance`` runs 16 jobs of 12,500 commands, each with its own
fixed seed, ``JOBS`` at a time, and fails when a job fails or when the jobs
together complete fewer than 200,000 commands. Two slices of 2,000 commands
run in ``make test`` as ``top_acceptance_a`` and ``top_acceptance_b``. Every
check of the testbench is on.

Each job draws once:

* RR or WRR arbitration with random weights and SQ bursts,
* 4 to 12 queue pairs of 16 to 256 entries, some sharing CQ 1 or 2, some
  with interrupts off,
* coalescing with a threshold of up to 7 and the shortest timer on about
  40 % of the vectors.

Commands come in rounds of 400 to 1,500. Each round draws new host, buffer
and back-end settings (reordering always on, host latencies up to 960 cycles
in half of the rounds), a queue depth of 8 to 64 and a doorbell batch of 1 to
8. Between rounds the host may create one more queue pair, up to 24, while
other queues still have commands open. Every 20,000 to 100,000 cycles the
host stops taking CQEs for 1,000 to 8,000 cycles, so CQs fill.

.. table::

   ======  ========================================================================
   Share   Commands
   ======  ========================================================================
   80 %    Random: 8 % Flush, then Read or Write on 4 KiB or 512-byte LBAs with
           random PRP1 and list offsets and 15 % SGL (chained segments and bit
           buckets in 30 % of those). 8 % carry one error (namespace, range,
           MDTS, PRP offsets, list and chain pointers, host SLVERR and DECERR,
           descriptor read error, buffer error, media error, routed Write Zeroes).
   10 %    Corner layouts: a PRP list placed 1 to 3 entries before its page end,
           so that it chains there, PRP1 at an offset over exactly two pages,
           and SGL Reads with bit buckets
   2 %     SGL faults in the SQE: a Bit Bucket on a Write, a Data Block 4 bytes
           short, a length that is not a dword multiple, a 24-byte Last Segment
   ======  ========================================================================

About three quarters of the Reads and Writes move 4 KiB or less and one in a
thousand moves up to 1 MiB, so that the simulator completes many commands a
second. The long transfers are run by the directed tests.

Each job prints its worst time from the AR handshake of an I/O command's SQE
read to its CQE write, and the worst admin doorbell-to-CQE time. The
specification bounds neither, so both are reported and not checked. Each
round prints its settings, and every job prints its completed and open
commands every 500,000 cycles. ``+ACCEPT_STEPS`` prints the step cycles of
every I/O command.

Unit testbenches
----------------

The unit testbenches were written by the designers of their units. Every one
was then traced for the source of its expected values, from the testbench
sources and the documents without the RTL bodies. Each checks against a model
or a fixed expectation written in the testbench. None takes an expected value
from a design signal. The exceptions are listed below and in
``doc/known_issues.rst``.

.. table::

   ======================  ====================================================================
   Testbench               Source of the expected values
   ======================  ====================================================================
   ``tb_cpl_engine``       A model of every CQ (slot states, tail, phase, head and size) that
                           plays the queue state, sends CQ creates, deletes and head doorbell
                           events, answers SQ head reads and checks the issued tail read
   ``tb_queue_state``,     A model of every queue's pointers and flags written from the queue
   ``tb_queue_flags``      status flag rules, checked in the exact cycle each rule states
   ``tb_sq_arbiter``       A model of the classes, weights, bursts, reservations and per-CQ
                           credits, including credit returns meeting head events
   ``tb_dma_h2c``,         Host and buffer memory hashed by byte address, the segment map of
   ``tb_dma_c2h``          every transfer and the injected errors. ``tb_dma_c2h`` also checks
                           that no transfer response comes before the B of its host writes.
   ``tb_desc_walk``        A builder that writes PRP lists and SGL segments and predicts
                           status, DNR and the byte-to-host map of each command
   ``tb_irq_coalesce``     The coalescing rules of the interface specification (T_due, the
                           prescaler start, T_timer + N)
   other units             A model of the unit's contract written in the testbench
   ======================  ====================================================================

The fetcher testbench adds ``sq_fetch_halt_meets_grant``. The first read of
a queue fails while a second grant of the same queue passes the fetcher. The
failing beat moves one cycle at a time from 6 cycles before the grant to 26
after it, on the read's first or last beat, with the second AR taken at once
or held for 10 or 400 cycles. Each case must cancel the grant whole at its
sizing or read it whole and drop it, with every cancelled case ahead of every
read one, and must halt at the head and deliver every SQE once after the
resume. Every stage of the grant that lasts a cycle must meet some error.

What these testbenches take from outside the documents:

* ``tb_desc_walk`` reads the pool's free count and map inside the prefetch to
  show that the pool is whole after a test.
* ``tb_ctx_table`` checks its idle flag exactly 2 cycles after the count,
  ``tb_fw_queue`` the FIFO head within 4 cycles of the count, and
  ``tb_recovery`` enable within 64 cycles and reinit within 32. No interface
  section states these timings.
* ``tb_regs`` takes the register reset values from ``hnv_pkg`` and not from
  the register tables of the interface specification.
* ``tb_dma_h2c`` lets a request whose valid rises in the first cycle of a
  stop pass, which the documents do not state.

Results
-------

The simulation figures come from one ``.ci/run`` on a clean clone of
``d3cecbd``, whose RTL is that of this release, and are printed by the
coverage build that CI runs. Every figure that the earlier run on
``8872675`` also measured came out the same. Latencies are in cycles.

.. table::

   ===================================  =======  ==========================  =========================================
   Figure                               Target   Result                      Test
   ===================================  =======  ==========================  =========================================
   Tests passed                         all      257 of 257                  every test of the ``tests.txt`` files
   QD1 4 KiB read, cycles added         <= 120   118 on each seed            ``top_latency_s1`` to ``_s5``
   Urgent SQE doorbell to fetch         <= 256   23 (18 to 23)               ``top_urgent_latency_s1`` to ``_s5``
   4 KiB random reads, M/s              >= 3.0   3.72 (3.72 to 3.74)         ``top_perf_reads_s1`` to ``_s3``
   128 KiB sequential reads, GB/s       >= 13.5  15.36 on each seed          ``top_perf_seq_read_s1`` to ``_s3``
   128 KiB sequential writes, GB/s      >= 13.5  15.32 on each seed          ``top_perf_seq_write_s1`` to ``_s3``
   ``N_stop``                           <= 2     1                           43 tests with a disable
   ``T_drain``                          <= 82    62                          ``top_drain_worst`` on three seeds, the
                                                                                 other 40 tests 1 to 19
   Added wait behind a 1 MiB Read       <= 420   368                         ``top_hol_blocking``
   CQ head doorbell to SQE fetch of     <= 387   21                          ``top_credit_flag_last``
   the last SQ waiting for credit
   Same with 128 CQs regaining credit   <= 1038  529                         ``top_credit_flag_late``
   Timer request after expiry inside    <= 169   69                          ``top_timer_in_credits``
   a run of credits (131 + N, N = 38)
   Urgent SQE on a CQ shared with       none     3,477 (1,761 to 3,477)      ``top_urgent_shared_cq_s1`` to ``_s3``
   loaded normal SQs
   Transfers of 4 to 100 bytes, data    <= 4     4.00                        ``top_small_xfers_read`` and ``_write``
   in PRP1, cycles per transfer
   RTL lines hit                        90 %     99.7 % (4,135 of 4,147)     all
   RTL branch arms hit                  90 %     99.6 % (4,773 of 4,791)     all
   Cover points hit                     all      42 of 42                    all
   ===================================  =======  ==========================  =========================================

Every test passed, with five lines and one branch arm excluded, each with its
reason. The 43 tests with a disable that print the two disable figures are
``top_disable``, its five port variants, ``top_disable_full_cq``,
``top_disable_full_rcmd``, ``top_disable_routed_fifo``,
``top_disable_late_b``, ``top_drain_worst`` and the three
``top_disable_fw_xfer`` tests, each on three seeds, and
``top_rcmd_header_reset``. In the ``top_disable_fw_xfer`` tests the last
response owed was the drain acknowledge, and firmware took the last
EvtXferDone 2,640 to 2,766 cycles after the CC.EN = 0 write. The bounds on SQE reads after a delete or a halt are met in
``top_sq_stop_late_reads`` with ``N_delete`` 4 of 7, ``K_delete`` 2 of 2,
``N_halt`` 5 of 5 and ``K_halt`` 2 of 2, and in ``top_halt_rready_low``,
where cycle 0 of all eight halts moved to the end of a run of low RREADY,
with ``N_halt`` 4 and ``K_halt`` 2 over 16 reads.

The acceptance run of 200,000 commands passed in 16 of 16 jobs of 12,500
commands with ``make acceptance JOBS=4`` on ``cca15ab`` and took 86 minutes
beside layouts on the same machine. Its RTL is that of this release except
the dispatcher, which since ``1a15e2c`` holds the transfer answers it makes
itself behind earlier transfers. The acceptance run has not been repeated
on that change.

DMA throughput in data beats per cycle on the 256-bit path, from the unit
testbenches of ``make test`` on ``772dcc9``. The DMA units have not changed
since, except the host-to-device request table, whose unit tests gave the
same figures on ``11daf78``:

.. table::

   ===============================================  ======  ===============================
   Case                                             Result  Test
   ===============================================  ======  ===============================
   Device to host, aligned, zero-latency memories   1.000   ``dma_c2h_throughput``
   Host to device, aligned, zero-latency memories   1.000   ``dma_h2c_throughput``
   Device to host, random dword offsets             0.948   ``dma_c2h_throughput_offset``
   Host to device, random dword offsets             0.993   ``dma_h2c_throughput_offset``
   Device to host, 128 KiB, host B after 1 us       1.000   ``dma_c2h_latency``
   Host to device, 128 KiB, host R after 1 us       0.984   ``dma_h2c_latency``
   ===============================================  ======  ===============================

The acceptance jobs of ``cca15ab`` printed these figures.

.. table::

   ===  =================  =====  ====================
   Job  Worst SQE read to  Admin  Worst admin doorbell
        CQE (cycles)              to CQE (cycles)
   ===  =================  =====  ====================
   0    936,046            33     1,254
   1    699,912            25     1,054
   2    1,938,401          23     1,440
   3    1,103,950          28     973
   4    1,367,742          25     1,004
   5    726,859            24     1,156
   6    831,496            23     1,135
   7    636,531            16     1,098
   8    1,275,788          33     1,116
   9    10,028,153         25     2,359
   10   1,265,177          23     1,036
   11   775,678            25     1,087
   12   764,940            30     1,083
   13   672,594            31     1,141
   14   380,205            22     1,147
   15   687,247            19     1,059
   ===  =================  =====  ====================

The jobs completed 405 admin commands, the slowest in 2,359 cycles. The
run did not record which command had the worst SQE-read-to-CQE time of each
job, and the longest, 10,028,153 cycles in job 9, was not traced. Known
issues lists the pool wait of list commands behind small back-end transfers,
for which the specification gives no bound, as one cause of such waits.

SQE reads after a delete or halt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These figures come from the end-of-test lines of ``make test-one`` in the
plain build, over ``top_sq_stop_late_reads``, ``top_delete_sq_in_flight``,
``top_halt_meets_grant``, ``top_sqe_fetch_error``, ``top_errors_random_a``,
``top_delete_meets_traffic``, ``top_halt_meets_doorbell``,
``top_resume_before_reads_return``, ``top_qd1_read`` and
``top_acceptance_a``. Worst is the start cycle less cycle 0 less ``H`` for
the N bounds, and the most reads in one window for the K bounds.

.. table::

   ============  =====  =====  ============================================================
   Bound         Value  Worst  Where
   ============  =====  =====  ============================================================
   ``N_delete``  7      4      ``top_sq_stop_late_reads``, 21 reads after 48 deletions. No
                               other test starts a read after cycle 0 of a delete.
   ``K_delete``  2      2      ``top_sq_stop_late_reads``
   ``N_halt``    5      5      ``top_sq_stop_late_reads``, 31 reads after 37 halts.
                               ``top_halt_meets_grant`` 2 (12 reads after 64 halts),
                               ``top_resume_before_reads_return`` 2 (1 read).
   ``K_halt``    2      2      ``top_sq_stop_late_reads``, 1 in the other two
   ============  =====  =====  ============================================================

The ten tests met 255 halts. Cycle 0 moved in none of them, because RREADY
was never low in the cycle after a failed last beat. One halt of
``top_sq_stop_late_reads`` met four other events not popped and was left
unchecked, as that test intends. The coverage build of
``top_sq_stop_late_reads`` gave 4, 2, 5 and 2 on the same seed, with 20
reads after the deletions and 27 after the halts.

Admin and urgent reads ahead, and halted CQs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These figures come from the end-of-test lines of ``make test-one`` in the
plain build on ``1b5a7bf``. Reads ahead is the most SQE reads of other SQs
that started in one window, and a window or halt is checked only where the
ports show every condition of its rule.

.. table::

   =====================================  ==================================  =====================================
   Test                                   Checked                             Measured only
   =====================================  ==================================  =====================================
   ``top_strict_reads_ahead``             4 reads ahead (62 admin and 48      none
                                          urgent windows, 6 of them at 4)
   ``top_urgent_latency_s1``, ``_s4``     0 (256 admin and 8 urgent windows)  none
   ``top_urgent_latency_s2``, ``_s3``,    2 in urgent windows, 0 in admin     none
   ``_s5``                                windows
   ``top_wrr_weights``                    0 (14 admin windows)                8 windows, worst 2. Four met another
                                                                              access at the register target and
                                                                              four the other strict SQ rung with
                                                                              them.
   ``top_urgent_shared_cq_s1`` to         0 (58 admin windows)                8 urgent windows each, worst 396,
   ``_s3``                                                                    406 and 355. The CQ is shared with
                                                                              normal SQs, so the urgent SQ is not
                                                                              shown eligible.
   ``top_cqe_error_last_aw``              3 cycles (24 halts, 9 CQE AWs       none
                                          after cycle 0)
   ``top_cqe_write_error_delete``         none                                1 halt, no CQE AW after cycle 0.
                                                                              Data writes owe W beats.
   =====================================  ==================================  =====================================

The plain build of every top-level test ran with the checks as committed in
``8b1368b``, which gives the same figures without the split by class. Of the
tests not in the table, only ``top_arb_burst`` (6 admin windows checked at
0) and ``top_random_many_a`` (12 admin windows checked at 0, and 5 measured
only with a worst of 3) meet an admin or urgent doorbell in WRR mode, and
none meets a failed CQE write. Every test passed in the coverage build of
the CI run on ``8872675``.

Not run
-------

* A checked halt in which a data write is granted ahead of the last CQE AW,
  since no data write may owe W beats in a checked halt.
* ``make acceptance`` on the dispatcher of ``1a15e2c``. Its last run is on
  ``cca15ab``. ``top_acceptance_a`` and ``_b`` (2,000 commands each) run in
  CI.
