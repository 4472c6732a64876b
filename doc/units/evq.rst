.. ============================================================================
.. evq.rst : event ring writer
.. ============================================================================

el_evq: event ring
==================

1. Design
---------

el_evq takes event records from el_act, el_tcp, el_ftbl, el_rsm and el_csr
round-robin, one per cycle. It stamps the record's time field with the tick
count and writes it as a one-beat burst to ``RING_BASE + 32 * index``. Up to
four writes are outstanding (``EL_EVQ_OUTSTANDING``, with the other sizes of
the unit in ``el_defs.vh``). All writes use one AXI tag, so their responses
return in order and RING_HEAD advances by one per OKAY response.

An error response keeps RING_HEAD on the failed record and moves the issue
index back to it. The records taken up to that cycle are lost, and the
responses of those still outstanding are discarded by a count taken at the
error. The stale writes of the discarded records land at or behind indices
that are written again later, in the same order on the same tag, so software
never reads them. el_axi_arb reports the error itself. EVENTS_LOST takes up
to two increments per cycle, one for a record dropped on a full ring and one
for a lost or discarded record.

The ring is full when the next index to issue equals RING_TAIL. A record
taken while the ring is full is dropped and counted in EVENTS_LOST.

2. Interrupt moderation
-----------------------

The pending count is ``RING_HEAD - RING_TAIL`` modulo the ring size. The
interrupt condition ``irq_set`` is true while the pending count is at least
IRQ_THRESHOLD (when the threshold is not zero), and for one cycle when the
holdoff timer expires. The timer is loaded with IRQ_HOLDOFF in the first
cycle in which records are pending below the threshold and the timer is
stopped, and a tick in that cycle is not counted. It does not look at what
put the records there, so a record written before CTRL.ENABLE, the first
record into an empty ring and records left by a RING_TAIL write all start it.

The timer counts down one per tick and expires at the IRQ_HOLDOFF-th tick
(the first tick when IRQ_HOLDOFF is 0). ``irq_set`` is high for one cycle,
in the cycle after the expiring tick. The timer is loaded with IRQ_HOLDOFF
again at that tick and keeps running, so the tick of the next cycle already
counts. Records left unread therefore raise ``irq_set`` every IRQ_HOLDOFF
ticks at every TICK_DIV, and in every cycle when IRQ_HOLDOFF is 0 or 1 and
every cycle is a tick. The timer stops when the ring empties or the
threshold is reached.

3. Verification
---------------

The tests are listed in the following table. The ``test-evq-irq`` runs are
named by their testbench seed.

=====================  ======================================================
Test                   Case
=====================  ======================================================
``test-evq-ring``      Records from all sources, full ring, back-pressure
``test-evq-axi-err``   The same with one write response in 12 answered SLVERR
``test-evq-irq-21``    IRQ_THRESHOLD 5, IRQ_HOLDOFF 4, TICK_DIV 3
``test-evq-irq-22``    IRQ_THRESHOLD 0, IRQ_HOLDOFF 2, TICK_DIV 1
``test-evq-irq-23``    IRQ_THRESHOLD 12, IRQ_HOLDOFF 0, TICK_DIV 5
``test-evq-irq-24``    IRQ_THRESHOLD 3, IRQ_HOLDOFF 7, TICK_DIV 2, with SLVERR
``test-evq-irq-25``    IRQ_THRESHOLD 9, IRQ_HOLDOFF 1, TICK_DIV 1
``test-evq-irq-26``    IRQ_THRESHOLD 0, IRQ_HOLDOFF 2, TICK_DIV 2
=====================  ======================================================

``make test-evq-ring`` sends 600 random records from all five sources into
a 16-record ring read slowly by a software model, with random AXI
back-pressure and response delays. It checks every record read against the
records taken, and the drop count against the ring occupancy. With
``+errors`` the DRAM model leaves the position of a failed write unchanged,
and its model of the ring loses the failed record and every record taken up
to its response, so a head that moves past a failed record shows as a record
that differs.

Every run also checks ``irq_set`` in every cycle against a model of the
interrupt rule of the interface specification (section 10.2), written from
that section and fed with RING_HEAD, RING_TAIL and the tick. ``irq_set``
must be high once the pending count has held at IRQ_THRESHOLD or above for
two cycles. Below the threshold, a holdoff expiry is accepted from the
IRQ_HOLDOFF-th tick counted from the start cycle up to one cycle after the
IRQ_HOLDOFF-th tick counted from two cycles after it, because the
specification leaves open whether a tick in the start cycle counts and
``irq_set`` may follow the count by one cycle. Any other ``irq_set`` below
the threshold fails, as does a holdoff that passes without one.

The ``test-evq-irq`` runs send 1,500 records, tick every TICK_DIV cycles and
stop the sources now and then, so the ring empties. Their software model
answers EVENT after 0 to 40 cycles, clears it and then reads none, some or
all of the pending records, and now and then moves RING_TAIL over several
records without an interrupt. Two expiries of one run of the timer must
then lie exactly IRQ_HOLDOFF ticks apart, which checks the restart after a
clear with records left unread. A run fails if the timer never started
again, EVENT was never cleared with records left, or the timer never
started from an empty ring or (IRQ_THRESHOLD above 1) by a RING_TAIL write
below the threshold. el_evq has no enable input, so a record written
before CTRL.ENABLE is the first record into an empty ring here.
``make test-top-irq-enable`` covers the enable and ``make
test-top-irq-rearm`` the restart at the top level (Verification, section 4).
