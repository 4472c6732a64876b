.. ============================================================================
.. formal.rst : formal proofs of ordering, ownership and progress
.. ============================================================================

Formal Proofs
=============

1. Method
---------

``make formal`` runs SymbiYosys on small instances of the blocks whose order
and loss properties are the hardest to reach in simulation. The design is read
with the Yosys ``read_slang`` frontend, and the sizes are set with parameters
only, never by an edit of the RTL. Each proof harness in ``formal/`` drives
every input of the block freely, asserts reset in the first cycle and leaves
``rst_n`` free afterwards, so resets in mid-operation are part of every proof.
Data registers start from any value.

The properties are written once, as clocked ``assert property`` statements of
one expression in the checkers of ``dv/checkers``. The same checker modules
are bound into the blocks in the unit tests (``el_order_bind.sv`` in the
``test-lib-*`` tests, ``el_evq_bind.sv`` in ``test-evq-ring`` and
``test-evq-axi-err``, ``el_pbuf_bind.sv`` in the ``test-pbuf-*`` tests), so
every property also runs as concurrent SVA in Verilator. Each checker holds a
reference model written from the block's documented behaviour, a queue for
the FIFOs and the AXI arbiter, a wait count for the round-robin arbiter, the
ring rules of the event queue, a free bit per cell for the packet buffer's
free list, and the state and per-flow enqueue number of every packet and the
block state of every flow for its release engine. Where a harness constrains
an input with a rule of the surrounding design, the checker asserts the same
rule in simulation (``ASSUME_INPUTS`` selects the form).

el_pbuf_free and el_pbuf_rel take their sizes as parameters whose defaults
come from ``el_defs.vh`` and ``el_pbuf_defs.vh``. el_pbuf_rel moves the
fields of its records that follow the packet and flow numbers by the width
difference, which is zero at the defaults. At the default sizes both modules
elaborate in Yosys (``proc``, ``flatten``, ``opt_clean``) to the same
netlist, apart from source locations, as with the include file's sizes
written in.

el_fcache and its blocks take their sizes and widths as parameters in the
same way (el_fcache unit document, section 1). At the defaults the fcache unit
tests ``random``, ``victim``, ``park``, ``close``, ``refuse_list``,
``error_outcome``, ``reset``, ``sweep`` and ``line_rate`` print the same
counts and figures as before the change. Their netlists were not compared.

Every proof is unbounded except the el_fcache ownership check and the
el_pbuf release bound. The engines are ABC ``pdr`` and k-induction with
``smtbmc`` and Boolector or Bitwuzla. The el_fcache ownership is checked with
ABC ``bmc3``, and the release bound with ``smtbmc`` and Bitwuzla, to the
depths given in section 2 only. Beside its proofs, the el_pbuf release engine has a cover
run from reset (``smtbmc`` with Yices) that shows its properties are
exercised (section 2). A run that ends in UNKNOWN, a time-out or an error
fails like a counterexample, and so does a cover run with a cover point not
reached. Each run writes ``<block>_<task>.pass`` under
``$(BUILD)/formal`` only when SymbiYosys reports PASS.

2. Proofs
---------

The proofs and their sizes are listed in the following table.

================ ======================================= ==============================
Block            Instances                               Engine
================ ======================================= ==============================
``el_fifo``      ``DEPTH`` 2, 3, 4 and 5, ``WIDTH`` 3    ``abc pdr``
``el_fifo_sram`` ``DEPTH`` 8, ``WIDTH`` 1                ``abc pdr``
``el_rr_arb``    ``N`` 1, 3, 4 and 5                     ``abc pdr``
``el_axi_arb``   3 clients with ``ORDER_DEPTH`` 3, and   ``abc pdr``
                 4 clients with ``ORDER_DEPTH`` 2, with
                 8-bit data, 2-bit address, 1-bit tag
                 and 1-bit length
``el_evq``       16-record ring, 4-bit event payload and ``smtbmc boolector``,
                 the full time stamp                     k-induction of depth 8
``el_pbuf_free`` 4 cells (2-bit cell numbers, 3-bit      ``abc pdr``
                 counts)
``el_pbuf_free`` 8 cells                                 ``smtbmc boolector``,
                                                         k-induction of depth 6
``el_pbuf_rel``  2 and 4 packet numbers, 2 flows, queue  ``smtbmc bitwuzla``,
                 depths of ``el_pbuf_defs.vh``           k-induction of depth 2
``el_pbuf_rel``  release bound, 2 packet numbers, 2      ``smtbmc bitwuzla``,
                 flows, queue depths of                  bounded, depth 20 from
                 ``el_pbuf_defs.vh``                     reset
``el_fcache``    4 sets of 2 ways (lookups in 2 of       ``abc bmc3``, bounded,
                 them), 3 miss entries, 1 park entry,    depth 24 from reset
                 2 victim entries, 4 wait-list nodes,
                 2 deletes, 4-bit fingerprints, 2-bit
                 slots, 6-bit keys, context store cut
                 out
================ ======================================= ==============================

One data bit is enough for the RAM FIFO because the data is chosen freely in
every cycle. A word lost, repeated or moved shows as a mismatch once the
solver gives that word a value different from its neighbours.

The release proofs (``prove`` with 2 packet numbers, ``prove4`` with 4) cover
every trace from reset of their instance. Packet numbers are reused, so the
sequence of packets, block verdicts, flow ends and handle fills of a flow has
no bound, but at most four packets are held at a time. The ``cover`` task of
the same harness (``DIRECT`` and ``COVERS`` set) shows that the properties are
exercised. It sends every packet from el_tcp, tracked and with its verdict,
keeps ``rel_ready`` high, and must reach within 30 cycles every cover point of
the checker and three of the harness. The checker's cover points are the
second and the third packet of a flow leaving, a release beside an enqueue of
the same flow, a forward verdict dropped by a block, and a blocked flow ended.
The harness adds a forward verdict dropped in a flow that took its block from
the kept bit on entering an empty queue, and a forward verdict sent after a
block lifted by a flow end, and after one lifted by a handle fill. The last of
them is reached in cycle 28. These constraints only narrow the inputs of the
``prove`` task, so every cover trace is also a trace of that proof.

The ownership check reads el_fcache whole, with the sizes set by its
parameters (el_fcache unit document, section 1). The context store has four
banks selected by the low set bits, so the instance has four sets, and the
lookups name two of them. It has 3 miss entries because with 2 a third flow
of a set waits for a free miss entry until the first wait list has drained,
and the cover run with 2 miss entries found no eviction in the first 29
cycles. The context store is cut out. Its outputs toward the lookup pipeline
and el_tcp, and its data RAMs with them, are free in every cycle, so the
check holds whatever the context store answers, and the bank data paths stay
out of the solver. The tag RAM, key RAMs, miss, park and victim entries,
wait lists, issue, credits and table request and response queues are those
of the design. So are the off-chip hold timers, with 16 entries in two words
of eight, fed by the
free eviction records, installs and entry stamps of the context store, and
the hold-load pseudo-packets, which enter on the AGE_LOAD port with a free
hold bit. The harness plays el_fkey, el_tcp and el_ftbl by the rules of
section 3 and asserts the ownership property of the flow-context ownership
specification (section 6.3) on the tag set words held in the tag RAM, the
miss entries and the victim entries, from the cycle after the tag
invalidation that follows each reset.

The ownership check is bounded because the unbounded engine did not finish
(section 6). Its depth of 24 cycles covers reset, the four-cycle tag
invalidation, three lookups that miss in one set, their table answers (HIT,
NEW, FULL or ABSENT in any order), the first installs and refusals (cycle
20) and a fill held because both ways of its set are attached (cycle 22). It
does not reach a delete, whose way is first deleting in cycle 25, nor an
eviction, whose victim entry is first written in cycle 26, so the victim
buffer, take-back, write-back and delete paths are not checked by ``make
formal``. These cycles are the first in which the ``cover`` task of the same
harness (``smtbmc yices``, depth 27, outside ``make formal``) reaches each
event, counting from 0. A second task (``reach``, ``REACH`` 1) asserts that
no fill is ever held and expects the assertion to fail within 24 cycles, so
that the target fails when the held fill moves beyond the depth. A third
task (``deep``, ``smtbmc yices``, outside ``make formal``) checks 28 cycles
and so reaches the first eviction (section 5).

The properties are given in the next table. A FIFO property covers both FIFOs
unless the table says otherwise.

=================== ==========================================================
Block               Property
=================== ==========================================================
FIFO                No push is accepted beyond ``DEPTH`` words
FIFO                Every word leaves in push order, none lost or repeated
FIFO                ``count`` equals the words held
FIFO                From the second cycle after reset, ``in_ready`` is high
                    exactly while fewer than ``DEPTH`` words are held
FIFO                ``el_fifo`` shows a held word at once. ``el_fifo_sram``
                    hides a held head word for at most three cycles
Round-robin arbiter At most one grant, only to a requester, and some grant
                    whenever a request is present
Round-robin arbiter A requester that keeps its request is passed over by at
                    most ``N`` - 1 accepted grants
AXI arbiter         At most one write address and one write beat taken per
                    cycle, and no more open bursts than ``ORDER_DEPTH``
AXI arbiter         Write data is taken only from the client of the oldest
                    burst whose last beat has not been taken
AXI arbiter         Write addresses and write beats leave on ``m_axi`` in the
                    order taken, none lost or repeated, and no write beat is
                    offered before its burst's address has been issued
AXI arbiter         Write responses and read beats reach the client named in
                    their ID, in arrival order, none lost or repeated
Event ring          At most one source is taken per cycle, and only a valid one
Event ring          Every record is written once, address and data, before the
                    next is taken, with its time stamp and unchanged contents
Event ring          Records take consecutive ring indices, and after a failed
                    write the index returns to the head
Event ring          RING_HEAD advances by one per OKAY response that is not
                    discarded
Event ring          No write lands on a record between RING_TAIL and RING_HEAD,
                    and the slot before RING_TAIL is never written
Event ring          At most four records are taken and unanswered
Event ring          The EVENTS_LOST increment counts every record dropped on a
                    full ring, failed, or discarded after a failure
Free list           A spare cell shown to a writer is free, and the two
                    spares never show the same cell, so no cell is handed out
                    twice
Free list           Every free cell is held exactly once, in the fresh
                    counter's range, the RAM queue, the RAM read in flight or a
                    spare register, and no allocated cell is held, so no cell
                    is lost or duplicated
Free list           ``free_cells`` equals the number of free cells, and
                    ``push_accept`` marks the one return taken in a cycle
Free list           An empty spare is filled within three cycles while at
                    least two cells are free
Release engine      A packet is released once, and only with a verdict
Release engine      A tracked packet leaves only after every packet that
                    el_tcp enqueued before it on the same flow, with that
                    flow's number and the unpin flag set
Release engine      An untracked packet unpins no flow, and a packet is sent
                    only on a forward verdict
Release engine      A flow is blocked from the release of its block verdict
                    until the release of a packet that ends it or a fill of
                    its handle, whether or not packets are queued. A tracked
                    packet of a blocked flow is never sent, every other
                    packet with a forward verdict is sent, and the
                    blocked-drop flag marks exactly the forward verdicts
                    that a block overrides
Release engine      ``busy`` is high while a packet has its verdict and, if
                    tracked, every earlier packet of its flow has left
Release engine      While a packet is due (its verdict known and, if tracked,
                    every earlier packet of its flow gone), a release is
                    offered within 9 counted cycles. A cycle counts unless
                    a release is offered, or the pipeline takes an el_tcp or
                    el_act operation
Flow cache          At most one live way (valid and not deleting), holding
                    miss entry or writing victim entry holds a fingerprint
Flow cache          No waiting, holding or refused miss entry holds the
                    fingerprint of a live way
Flow cache          No lookup, write-back or delete names a miss entry,
                    victim entry or handle whose last request of that kind
                    is unanswered
=================== ==========================================================

The fill bound of the free list follows from its fill order. When both
spares are empty, one is filled first. The other starts a RAM read in the
next cycle, and the cell reaches its register one cycle later.

The release bound follows from the release path. The pipeline takes one
operation per cycle, and while no release is offered the release queue is
empty, so its credit never holds the pipeline back. An operation of the
follow-up queue, el_prs or el_rsm always ends in a release, which is offered
five cycles after the operation is taken. The longest path is an el_tcp
enqueue with its verdict, or an el_act verdict, for a packet at the head of
its flow. It is taken in a cycle that does not count, passes the four stages,
waits one cycle in the follow-up queue, passes the four stages again as a
head release and reaches the release queue, which offers it in the next
cycle, so 9 cycles count. el_tcp and el_act operations go first at the
pipeline input and their rate is set outside the block, so the cycles in
which the pipeline takes one are not counted. The unit tests reach 9 counted
cycles. With those cycles counted, ``test-pbuf-block`` and
``test-pbuf-late`` reach 23 cycles without a release while el_tcp keeps the
pipeline busy with enqueues that release nothing.

3. Assumptions
--------------

The harnesses constrain only what the surrounding design guarantees. The
assumptions are listed in the following table. The el_pbuf rules are
asserted in the unit tests by the same checkers. The el_fcache rules are
those of the flow-context ownership specification (sections 3 and 5) and of
the el_tcp pin discipline, and no unit test asserts them.

================ =============================================================
Harness          Assumption
================ =============================================================
every one        ``rst_n`` is low in the first cycle
``el_axi_arb``   Write responses and read beats carry the ID of an existing
                 client port
``el_evq``       RING_BASE holds its value, RING_TAIL is zero during and just
                 after reset and moves only forward within the records written,
                 and a write response arrives only for a write whose address
                 and data have both been sent
``el_pbuf_free`` Egress and the drop walker return only allocated cells, never
                 the same cell in one cycle, and a writer takes a spare only
                 while it is shown
``el_pbuf_rel``  el_tcp, el_prs and el_rsm name only packets that no channel
                 has named since their last release, never one packet in the
                 same cycle, el_act gives one verdict for a packet that el_tcp
                 enqueued without one in an earlier cycle, and only a tracked
                 packet ends its flow (el_pbuf unit document, section 3).
                 The answer to a held frame's place therefore comes only after
                 the place has left, and an earlier answer is checked in
                 simulation only (el_pbuf unit document, section 3.4).
                 A handle is filled only while no tracked packet of its flow
                 is held and not in the cycle of an enqueue of that flow
                 (el_pbuf unit document, section 3.1)
``el_pbuf_rel``  In the ``cover`` task only, el_act, el_prs and el_rsm stay
                 idle, every el_tcp packet is tracked and carries its
                 verdict, and ``rel_ready`` is high
``el_fcache``    el_fkey and el_ftbl name flows of sets 0 and 1 only. A key
                 is the fingerprint and two free bits, so two flows can
                 share a fingerprint, and a packet record carries only its
                 SYN and UDP flags
``el_fcache``    Every channel holds its transfer until it is taken, and the
                 timeouts and SWEEP_RATE hold their values
``el_fcache``    el_tcp holds one pin per HIT or NEW delivery it takes. It
                 unpins, writes, parks, closes, ages or reopens only a handle
                 on which it holds a pin, unparks only a handle it parked,
                 reopens only a handle it closed, and sends no PIN
``el_fcache``    el_ftbl answers only a request it has taken and not yet
                 answered, once, in any order (which includes every order
                 that its bucket locks allow), FULL with a slot of 0 or 1,
                 ABSENT with slot 0, and acknowledges with HIT. Probes and
                 AGE_LOAD pseudo-packets come at any time
``el_fcache``    el_rsm, el_disp, el_act and el_pbuf stay idle
================ =============================================================

The ``el_evq`` harness also asserts that the checker's ring model equals the
issue index, head, outstanding count, discard count and record stage of the
design. These assertions are proof invariants. They make the ring properties
inductive and are proved with them. The free list checker reads the fresh
counter, the RAM pointers, count and write data of el_pbuf_free, and keeps
its own copy of the RAM contents, to name the cells that the list holds. The
``el_pbuf_free`` harness asserts as proof invariants that every RAM word in
the queue equals the checker's copy, that the write pointer is the read
pointer plus the RAM count, that the read stage and its data agree with the
checker's, and that ``free_cells`` equals the cells held by place. They make
the 8-cell proof inductive.

The ``el_pbuf_rel`` harness (``INVARIANTS`` set) reads every entry of the
four input queues, the follow-up queue and the release queue, the four
pipeline stages, the flow queue, next-packet and packet state tables and the
kept bits, and asserts as proof invariants that they agree with the
checker's model. The invariants are listed below.

#. Every held packet has exactly the operations that its state allows (an
   enqueue, an el_act verdict, an el_prs or el_rsm verdict, a head release
   or a release record), each with the model's flow, verdict and flow end,
   and a free packet has none.
#. The enqueues and the head releases of a flow pass the queues and stages
   in flow order, and an el_act verdict follows its enqueue.
#. A flow queue entry is busy exactly while a packet of the flow has passed
   stage 1 as an enqueue and not as a head release. Its tail is the last
   such packet. Its blocked bit, and the kept bit while the queue is empty,
   equal the model's block state carried through the packets whose head
   release has passed stage 1.
#. The next-packet entry of such a packet names its successor once that has
   passed stage 1. The packet state entry of a tracked packet past stage 4
   holds its flow and flow end, its head bit is set exactly when no
   predecessor is held before the release queue, and while it is not the
   head its verdict bit and verdict give the verdict applied.
#. The stage registers (head found, successor, block seen, packet read)
   agree with the same places, and the table entries read for stages 1 and 4
   equal the tables.
#. The release queue and the follow-up queue never overflow, and at most
   five follow-ups are outstanding.

They make the release properties inductive and are proved with them. The
induction step of depth 2 shows that all of them hold in any cycle that
follows one in which they held.

4. Checks of the proofs
-----------------------

Each harness was run on a faulty copy of its block. The faults and outcomes
are listed in the following table. The copies were made under ``build/`` and
are not part of the repository.

================ ============================================ =====================
Block            Fault                                        Outcome
================ ============================================ =====================
``el_fifo``      read index never advances, ``DEPTH`` of 4    counterexample
``el_rr_arb``    pointer kept on the granted requester,       counterexample
                 ``N`` of 3
``el_axi_arb``   write data released before its address is    counterexample
                 issued, 3 clients
``el_evq``       ring full one index late                     not proved (the
                                                              induction step
                                                              fails), run fails
``el_pbuf_free`` RAM read pointer never advances, 4 and 8     counterexample
                 cells
``el_pbuf_free`` fill bound of the checker set to two         counterexample at 4
                 cycles                                       cells, not proved
                                                              at 8 cells, run
                                                              fails
``el_pbuf_rel``  flow queue read without the write of the     not proved,
                 previous cycle forwarded                     counterexample in
                                                              cycle 16
``el_pbuf_rel``  packet state read without the write of the   not proved,
                 previous cycle forwarded                     counterexample in
                                                              cycle 11
``el_pbuf_rel``  a head release that finds its flow blocked   not proved,
                 treated as the flow's last packet            counterexample in
                                                              cycle 21 (direct)
``el_pbuf_rel``  a block verdict does not set the block       not proved,
                                                              counterexample in
                                                              cycle 20 (direct)
``el_pbuf_rel``  a flow end does not lift the block           not proved,
                                                              counterexample in
                                                              cycle 20 (direct)
``el_pbuf_rel``  an enqueue into an empty queue does not      not proved,
                 take the kept bit                            counterexample in
                                                              cycle 21 (direct)
``el_pbuf_rel``  a handle fill does not clear the kept bit    not proved,
                                                              counterexample in
                                                              cycle 28 (direct)
``el_pbuf_rel``  release bound of the checker lowered to 8    counterexample in
                 (``progress`` task)                          cycle 15
``el_fcache``    a lookup of a flow that waits in a miss      counterexample in
                 entry takes another miss entry (``WAIT``     cycle 20 (a miss
                 left out of the miss-entry match in          entry on a live way)
                 el_fcache_search)
``el_fcache``    the L3 tag write not forwarded to the        counterexample in
                 operation in L1 (el_fcache_tags)             cycle 22 (a miss
                                                              entry on a live way)
================ ============================================ =====================

The el_fcache faults were run with the ``bmc`` task on copies of the RTL
outside the repository tree. The release bound was also run in the pbuf unit
tests on two copies. Lowered to 8 it stops ``test-pbuf-random`` and
``test-pbuf-block`` after 9 counted cycles, and with the follow-up queue held
while stage 2, 3 or 4 is busy it stops ``test-pbuf-random`` after 10.

5. Run time
-----------

``make formal`` starts the twenty runs four at a time (``FORMAL_JOBS``),
the el_fcache ownership and el_pbuf release runs first because they are the
longest. Before the el_fcache runs were added, the whole target took 220
seconds of wall time on the shared 8-core machine, with a load average near
16 from other work. The runs of that target and their times are listed in
the following table.

========================= ============= ======================== =============
Run                       Seconds       Run                      Seconds
========================= ============= ======================== =============
``el_fifo_flop2``         1             ``el_rr_arb_n1``         1
``el_fifo_flop3``         1             ``el_rr_arb_n3``         2
``el_fifo_flop4``         1             ``el_rr_arb_n4``         1
``el_fifo_flop5``         6             ``el_rr_arb_n5``         1
``el_fifo_sram8``         140           ``el_axi_arb_clients3``  12
``el_evq_ring``           16            ``el_axi_arb_clients4``  11
``el_pbuf_free_cells4``   93            ``el_pbuf_rel_prove4``   218
``el_pbuf_free_cells8``   80            ``el_pbuf_rel_prove``    32
                                        ``el_pbuf_rel_cover``    56
========================= ============= ======================== =============

The ``el_pbuf_rel_progress`` run, added later, took 43 seconds of wall time
(27 seconds of processor time) with the ``prove`` task and an elaboration of
the whole design beside it. Each step beyond 15 cycles takes about 1.5 times
as long as the one before.

The ABC ``pdr`` run time of the RAM FIFO varies from run to run. It took 44
seconds in an earlier run with a load average near 28. With three data bits it
took between 31 seconds and ten minutes on the loaded machine, and a 12-entry
RAM FIFO did not finish in ten minutes, so these sizes are not part of the
target. The el_pbuf release script maps the memories to registers
(``memory_map``), without which the conversion of a counterexample trace fails
and the run ends in ERROR. The ``prove4`` task took 131 seconds of processor
time in a separate run. With Boolector instead of Bitwuzla the ``prove``
task took about twice as long, and the cover task took about four times as
long with Bitwuzla as with Yices. Every run has a limit of 900 seconds
(``timeout`` in the ``.sby`` files), and a run that reaches it fails.

The el_fcache ownership runs were timed with ``make formal
FORMAL_RUNS="el_fcache_own:bmc el_fcache_own:reach el_fifo:flop2"``, which
took 214 seconds of wall time with a load average near 20 and 331 seconds in
an earlier run near 22. In the first the ``bmc`` task took 211 seconds (81
seconds of processor time) and the ``reach`` task 151 seconds (55 seconds of
processor time), its assertion failing in cycle 22 as expected. The ABC
``bmc3`` step time of the ownership check grows by 1.3 to 2 times per cycle
beyond 20 (45, 61 and 77 seconds of wall time for cycles 21 to 23 in a run
with a load average near 28), so 28 cycles would take well over the limit.
The ``smtbmc yices`` engine of the ``deep`` and ``cover`` tasks grows more
slowly at these depths. The ``cover`` task took 631 seconds of wall time
(304 seconds of processor time) with a load average near 22. The ``deep``
task passed all 28 cycles in 2,852 seconds of wall time (1,428 seconds of
processor time) with a load average between 20 and 28. It was run before the
``reach`` and ``cover`` tasks were cut down to one event each and before the
long layout expressions of the RTL were wrapped, and neither change touches
the ownership assertions, the harness rules or the logic of the design.

6. Not proved
-------------

The properties below have no unbounded proof at the sizes that matter, or
none at all. They are covered by the bound checkers in simulation and
listed in the known issues.

The release bound of el_pbuf_rel is not part of the ``prove`` and ``prove4``
tasks, which leave it out (``BOUND`` 0). Their induction step starts from
any state that meets the invariants of section 3, and the count does not
advance in cycles that the pipeline gives to el_tcp or el_act, so the step
can start with the count at its limit and a release still several cycles
away. No invariant ties the count to the operations in flight, and the step
failed at depth 2 and at depth 11. The bound is therefore checked from reset
to 20 cycles with 2 packet numbers (``progress``), which covers reset, the
two-cycle clear of the flow queue table and the longest path, whose ninth
counted cycle falls in cycle 15, and in every ``test-pbuf-*`` unit test at
full size and in every top-level test. A wait behind el_tcp
and el_act operations has no bound at the block's ports (section 2).

The release order and block rules of el_pbuf_rel are proved with at most 4
packet numbers, so in the proofs no flow holds more than four packets at a
time, and with 2 flows in ``make formal``. The proof with 4 packet numbers and
4 flows passed outside the target in 604 seconds of wall time and 244 seconds
of processor time with a load average near 20, which is too long for the
target. Boolector did not finish the 4-packet induction step in 19 minutes,
nor Yices in 11 minutes, and at depth 4 Yices did not finish it in 19 minutes.
Without the invariants of section 3, ABC ``pdr`` did not finish the 2-packet
instance in 25 minutes, also with the follow-up queue cut to 5 entries and the
release queue to 2 or 4. Queues of more than four packets of one flow are
checked only in simulation. The bounded check of 4 packet numbers to 23 cycles
with every verdict given at the enqueue (``direct``) was taken out of
``make formal``, because with the block state in the checker's model its ABC
``bmc3`` run had not finished after eight minutes on the loaded machine, and
the unbounded ``prove4`` task covers it.

The free list is proved at 4 and 8 cells only. ABC ``pdr`` did not finish 8
cells in 900 seconds, which k-induction with the invariants of section 3
proves, and at 16 cells the induction step did not finish in ten minutes.

The exclusive ownership of el_fcache has no unbounded proof. ABC ``pdr`` was
given the ownership check with 2 miss entries and had not finished after 25
minutes of wall time on the loaded machine, at frame 24, when it was
stopped. k-induction was not tried, because an induction step from any state
needs invariants that tie every operation in L1 to L3, the forwarding
registers, the holding register and the request and response queues to the
owner, victim and tag state, and these have not been written. Each ABC
``bmc3`` step beyond 22 cycles takes about 1.5 to 2 times as long as the one
before, so ``make formal`` stops at 24 cycles. The check there reaches
installs, refusals and held fills but no delete or eviction (section 2). The
``deep`` task outside ``make formal`` reaches the first delete and the first
eviction (section 5). A take-back from the victim buffer, a write-back sent
to el_ftbl and a delete acknowledge were not reached in the first 27 cycles
by a cover run, and a write-back acknowledge needs a write-back first, so no
depth is claimed for them. They are checked only in simulation, by the
el_fcache unit tests. The check also leaves out the context
store, el_rsm re-injection and the el_disp, el_act and el_pbuf ports, uses
only two of the four sets for flows, and checks 2 ways, 3 miss entries and 2
victim entries only.

The three ownership properties are written in the harness only, as
clocked assertions on the internal state of a reduced instance. They are
not part of a checker in ``dv/checkers`` and do not run as concurrent SVA in
the Verilator unit tests.
