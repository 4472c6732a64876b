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
stopped. It does not look at what put the records there, so a record written
before CTRL.ENABLE, the first record into an empty ring and records left by a
RING_TAIL write all start it. It counts down one per tick, raises ``irq_set``
at its last tick, and is loaded again in the next cycle while records remain.
It stops when the ring empties or the threshold is reached.

3. Verification
---------------

The tests are listed in the following table.

=====================  ======================================================
Test                   Case
=====================  ======================================================
``test-evq-ring``      Records from all sources, full ring, back-pressure
``test-evq-axi-err``   The same with one write response in 12 answered SLVERR
=====================  ======================================================

``make test-evq-ring`` sends 600 random records from all five sources into
a 16-record ring read slowly by a software model, with random AXI
back-pressure and response delays. It checks every record read against the
records taken, the drop count against the ring occupancy, and that the
threshold condition raises the interrupt. With ``+errors`` the DRAM model
leaves the position of a failed write unchanged, and its model of the ring
loses the failed record and every record taken up to its response, so a head
that moves past a failed record shows as a record that differs. The unit
tests do not check the holdoff timer. ``make test-top-irq`` and ``make
test-top-irq-enable`` check it at the top level (Verification, section 4).
No test clears EVENT while records stay unread, so the restart of the timer
after it expires is not exercised.
