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
four writes are outstanding. All writes use one AXI tag, so their responses
return in order and RING_HEAD advances by one per response. An error
response advances the head as well, and el_axi_arb reports the error.

The ring is full when the next index to issue equals RING_TAIL. A record
taken while the ring is full is dropped and counted in EVENTS_LOST.

2. Interrupt moderation
-----------------------

The pending count is ``RING_HEAD - RING_TAIL`` modulo the ring size. The
interrupt condition ``irq_set`` is true while the pending count is at least
IRQ_THRESHOLD (when the threshold is not zero), and for one cycle when the
holdoff timer expires. The timer starts at the first record written while
the count is below the threshold, counts IRQ_HOLDOFF ticks, and stops when
the ring empties or the threshold is reached.

3. Verification
---------------

``make test-evq-ring`` sends 600 random records from all five sources into
a 16-record ring read slowly by a software model, with random AXI
back-pressure and response delays. It checks every record read against the
records taken, the drop count against the ring occupancy, and that the
threshold condition raises the interrupt.
