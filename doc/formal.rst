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
``test-evq-axi-err``), so every property also runs as concurrent SVA in
Verilator. Each checker holds a reference model written from the block's
documented behaviour, a queue for the FIFOs and the AXI arbiter, a wait count
for the round-robin arbiter and the ring rules of the event queue.

Every proof is unbounded. The engines are ABC ``pdr`` and k-induction with
``smtbmc`` and Boolector. A run that ends in UNKNOWN, a time-out or an error
fails like a counterexample. Each run writes ``<block>_<task>.pass`` under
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
================ ======================================= ==============================

One data bit is enough for the RAM FIFO because the data is chosen freely in
every cycle. A word lost, repeated or moved shows as a mismatch once the
solver gives that word a value different from its neighbours.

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
=================== ==========================================================

3. Assumptions
--------------

The harnesses constrain only what the surrounding design guarantees. The
assumptions are listed in the following table.

============== ===============================================================
Harness        Assumption
============== ===============================================================
every one      ``rst_n`` is low in the first cycle
``el_axi_arb`` Write responses and read beats carry the ID of an existing
               client port
``el_evq``     RING_BASE holds its value, RING_TAIL is zero during and just
               after reset and moves only forward within the records written,
               and a write response arrives only for a write whose address
               and data have both been sent
============== ===============================================================

The ``el_evq`` harness also asserts that the checker's ring model equals the
issue index, head, outstanding count, discard count and record stage of the
design. These assertions are proof invariants. They make the ring properties
inductive and are proved with them.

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
================ ============================================ =====================

5. Run time
-----------

``make formal`` runs the twelve proofs four at a time (``FORMAL_JOBS``). The
whole target took 48 seconds of wall time on the shared 8-core machine, with
a load average near 28 from other work. The longest single proof is the RAM
FIFO at 44 seconds. The proofs and their times are listed in the following
table.

======================== ============= ======================== =============
Run                      Seconds       Run                      Seconds
======================== ============= ======================== =============
``el_fifo_flop2``        1             ``el_rr_arb_n1``         1
``el_fifo_flop3``        2             ``el_rr_arb_n3``         1
``el_fifo_flop4``        4             ``el_rr_arb_n4``         2
``el_fifo_flop5``        9             ``el_rr_arb_n5``         2
``el_fifo_sram8``        44            ``el_axi_arb_clients3``  6
``el_evq_ring``          11            ``el_axi_arb_clients4``  6
======================== ============= ======================== =============

The ABC ``pdr`` run time of the RAM FIFO varies from run to run. With three
data bits it took between 31 seconds and ten minutes on the loaded machine,
and a 12-entry RAM FIFO did not finish in ten minutes, so these sizes are not
part of the target. Every run has a limit of 900 seconds (``timeout`` in the
``.sby`` files), and a run that reaches it fails.

6. Not proved
-------------

The per-flow release order and the cell free list of ``el_pbuf`` and the
exclusive ownership of ``el_fcache_own`` have no proof yet. Their invariants
are covered by simulation only (``doc/known_issues.rst``).
