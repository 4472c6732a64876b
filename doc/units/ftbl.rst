.. ============================================================================
.. ftbl.rst : DRAM flow table
.. ============================================================================

el_ftbl: DRAM flow table
========================

1. Design
---------

el_ftbl keeps the two-choice cuckoo table of the interface specification
(section 3.2) in DRAM and serves the lookups, write-backs and deletes of
el_fcache under the ownership protocol of the flow-protocol section. It has
64 operation slots, so up to 64 requests are in flight, and every DRAM access
of an operation carries the slot index as its 6-bit AXI tag. A request is
accepted in arrival order once a slot is free. A request whose buckets are
held by earlier operations waits in its slot until they are released, and
the requests behind it go on. The bucket locks are held in a table of flops
next to the slots. One kick-out engine, one aging sweep and the table clear
share the DRAM port with the operations. At most eight inserts hold the
kick-out engine, inserts that wait for it hold no bucket against other
requests, and a search gives way to the oldest request, so a new flow into
a full table costs one lookup and never holds up other requests.

The unit is split into twelve modules, listed in the following table.

=====================  ========================================================
Module                 Content
=====================  ========================================================
``el_ftbl``            request queue, read data, key compare, connections
``el_ftbl_ops``        operation slots, their phases, write counts and error
                       flags
``el_ftbl_match``      signature block compare (hit, free entry, expired entry)
``el_ftbl_issue``      read and write address issue, table clear
``el_ftbl_sweep``      aging epochs, sweep and hold-load scheduler, pace,
                       probe port
``el_ftbl_respond``    answers, aged-flow loads, events and counters
``el_ftbl_lock``       lock table of the operations and of the kick-out tree,
                       lock waits
``el_ftbl_kick``       kick-out path search and moves
``el_ftbl_refuse``     failed searches remembered by their pair of buckets
``el_ftbl_lost``       lost-slot table of write-backs that left no record
                       in DRAM
``el_ftbl_pick``       round-robin pick among the operations (three copies)
``el_ftbl_wdata``      write-data sequencer and the data the writes need
=====================  ========================================================

The sizes, request and response layouts, phases and the state encodings of
the kick-out engine and the smaller sequencers are in ``el_ftbl_defs.vh``.

Storage above 2 Kbit is in ``el_ram_1r1w`` wrappers: the keys of the
operations (twice, one copy for the key compare and one for the insert data),
the write-back contexts, the signature blocks read by the operations, the
contexts read for responses, the blocks of the kick-out tree (two
copies, one for the search and one for the move writes) and the link
records of the tree (parent, entry and signature word of each node).
Per-slot control fields are separate flop arrays of at most 3 Kbit each
(the fingerprints, 64 x 48 bits).
The flop arrays above 2 Kbit are listed with their reasons in the
architecture document (section 2).

2. Ports
--------

The ports toward el_fcache are defined in the flow-protocol section (section
5) with the ``fc_`` prefix on el_ftbl's side. The other ports are listed in
the following table.

=======================  ===  ============  ===============================================
Port                     Dir  Width         Meaning
=======================  ===  ============  ===============================================
``axi_aw*``, ``axi_w*``  out  lib client    write channels of el_axi_arb client 0
``axi_b*``               in   lib client    write responses, always accepted
``axi_ar*``              out  lib client    read addresses
``axi_r*``               in   lib client    read data, always accepted
``evq_valid``            out  1             TABLE_FULL event valid
``evq_ready``            in   1             event accepted
``evq_event``            out  256           event record, aux holds the first bucket
``cfg_sig_base``         in   40            signature array base
``cfg_slot_base``        in   40            slot array base
``cfg_untracked``        in   2             POLICY.UNTRACKED
``cfg_idle_timeout``     in   32            IDLE_TIMEOUT in ticks
``cfg_sweep_rate``       in   16            cycles between sweep steps, 0 stops the sweep
``quiesce``              in   1             no new sweep step (ingress closed)
``tick``                 in   1             unused, ages come from ``now``
``now``                  in   32            current time in ticks
``init_start``           in   1             pulse: clear the signature array
``init_done``            out  1             pulse: clear finished
``gen_dec_valid``        out  1             pulse: an aged flow left the table
``gen_dec_gen``          out  1             its generation slot
``cnt_inc``              out  5             FLOW_INSERT, FLOW_KICKOUT, TABLE_FULL,
                                            FLOW_DELETE, FLOW_AGED (a delete with the
                                            create bit set counts FLOW_AGED)
``idle``                 out  1             no request, operation or DRAM access pending
=======================  ===  ============  ===============================================

3. Operations
-------------

3.1 Lookup and insert
~~~~~~~~~~~~~~~~~~~~~

A lookup locks both buckets and reads their signature blocks with two
one-beat reads. An entry matches when it is valid and holds the request's
fingerprint; the first bucket is searched before the second and entries in
increasing order. On a match the slot (4 beats) is read, the key half is
compared with the request key, and the answer is HIT with the context half,
or FULL when the key differs. Without a match, a request whose ``create`` bit
is clear under POLICY.UNTRACKED 1 or 2 is answered ABSENT. Otherwise the new
flow takes the lowest free entry of the first bucket, or else of the second:
the key half of the slot is written (2 beats), the block is written with the
new entry (valid, written clear, age of now, generation 0, fingerprint), and
NEW is answered with a zero context after both write responses. The context
half keeps the data of an earlier flow until the first write-back of the new
flow writes it and sets the entry's written bit. el_fcache installs a NEW
flow dirty, so that write-back is sent before the flow leaves the chip
(flow-protocol section, section 4.3).

A matching entry whose written bit is clear, or whose slot is in the
lost-slot table, belongs to a flow whose context was lost after failed
write-backs (section 3.4). Its key is compared as usual, and the answer is
NEW in the entry's slot, whatever the ``create`` bit and POLICY.UNTRACKED,
with a zero context that carries the generation slot in ``EL_CTX_GEN_LSB``,
``EL_CTX_LOST`` set and ``EL_CTX_LOST_LIST`` equal to the held bit. Both
bits come from the lost-slot table when the slot is in it, and from the
entry otherwise. Nothing is written, and
FLOW_INSERT is not counted. el_fcache installs the flow dirty as for any NEW
answer, and el_tcp releases the generation and frees the segment list
(el_tcp unit document, section 3.3). The context half read with the key is never
answered. When both buckets are full
the pair of buckets is checked against the remembered refusals (section
4.1). A remembered pair is answered FULL at once. Otherwise the operation
takes a seat at the kick-out engine and waits for it with its locks held,
or is answered FULL at once when all eight seats
(``EL_FT_KICK_SEATS``) are taken (section 4.2).

Read data passes two register stages. The first routes the beat to the key
compare, the signature copies and the kick-out engine, and compares the
block with the fingerprint. The second updates the operation. A phase
changes only at the last beat of a read, so the first stage reads the
phase from the table, and only the beat count of a beat still in the
second stage is passed forward to the next beat of the same operation.

3.2 Write-back and delete
~~~~~~~~~~~~~~~~~~~~~~~~~

A write-back locks the bucket of its slot and reads nothing. It writes the
context half (2 beats) and then its own signature entry alone, one beat
whose byte strobe covers the entry's 8 bytes: valid, written, the request's
fingerprint, the age taken from the context's last-seen time, the
generation slot from the context, and the held bit set when either
direction counts held segments. A delete reads the block and writes it with
the entry cleared. Both are acknowledged after their write responses.

The entry can be written whole without reading it because el_fcache owns
it while the flow is on chip or in a victim entry: the entry holds the
flow's fingerprint and stays in place, since the kick-out engine never moves
a cached victim and the sweep deletes only after a probe (flow-protocol
section, rules 3 to 5). Every other writer of the block (insert, delete,
sweep step, kick-out move, clear) writes it whole from a copy that it read
under the bucket's lock, and the write-back holds that lock from its
acceptance to its last write response, so no such copy can hold the entry's
old value and be written over it. Only the write-backs of el_ftbl, and no
other writes on the DRAM port, carry partial strobes.

3.3 Locks and order
~~~~~~~~~~~~~~~~~~~

The head of the request queue takes a free slot and locks its buckets in
arrival order. When none of its buckets is held it starts at once. When
operations hold one of them, the head enters one of eight lock waits
(``EL_FT_LOCK_WAITS``) with the set of those operations, and its slot issues
nothing until every one of them has released its locks or entered the
kick-out wait. The next request is taken in the following cycle. A later
request on the same bucket sees the waiting slot's lock and waits for it in
turn, so requests that share a bucket are served in arrival order, apart from
an insert that waits for the kick-out engine, and requests on other buckets
pass a waiting one. A slot index leaves the lock table for at least one
cycle between two operations, and every set drops released slots each
cycle, so a set never names a later operation.

The head stays in the queue instead when all eight waits are taken, or when
it needs a bucket of the kick-out tree, of the insert being searched for or
of the insert claiming its buckets. The locks of an insert that waits for
the kick-out engine are left out of the head's compare, and a search that
has not begun its moves gives way to the head (section 4.2), so the head
waits for the engine at most one block read or probe and an answer. An
insert that claims its buckets waits for every other lock on them, lock
waits included, and no lock wait waits for it, so the two cannot hold each
other. The sweep and the victim check of the kick-out engine respect every
lock, lock waits included. An operation releases its locks in the cycle its
response enters the response queue, which is after its last write response.
An operation that loads a flow on the age port (section 5) releases its lock
earlier, in the cycle its last key beat is taken, because it may then wait
for the port.
The aging sweep and every hold load (section 5) allocate an operation slot of
their own and lock one bucket each.

3.4 Error responses
~~~~~~~~~~~~~~~~~~~

A read or write response other than OKAY marks the operation whose tag it
carries. The error is reported by ``el_axi_arb``, so ERR_STATUS,
ERR_ADDR_CLIENT, AXI_ERRORS and the AXI_ERROR event are raised by el_top and
not here. The operation then ends as listed in the following table, always
with its response and the release of its locks. Only an insert refused after
failed writes counts TABLE_FULL and writes its event, because its frame is
kept (specification section 10.3).

==========================  ==================================================
Failed access               Outcome
==========================  ==================================================
lookup signature read       FULL, the frame is refused and nothing is written
lookup slot read            FULL
kick-out search read        the search ends, FULL, nothing was moved
kick-out move               the move's target entry is cleared again and the
                            insert is answered FULL as a refusal (section 4)
insert slot or block write  both writes are issued again, up to four attempts
                            in all (``EL_FT_INSERT_TRIES``), and the insert
                            is answered NEW once they pass. After the fourth
                            failure the new entry is cleared by a block
                            write, then FULL as a refusal
clearing block write        written again, up to four attempts in all
                            (``EL_FT_CLEAR_TRIES``), then the answer as above
write-back context write    both writes are issued again, up to four attempts
                            in all, and the acknowledge is sent once the
                            context write passes. After the fourth failure
                            the entry is written alone with written clear,
                            up to four attempts (``EL_FT_CLEAR_TRIES``), then
                            the acknowledge is sent, after an age-port load
                            of a flow whose held bit is set
write-back entry write      written again alone with written set, up to four
                            attempts, then the acknowledge is sent. A
                            write-back that recorded neither its context nor
                            its loss enters the lost-slot table first
delete block read or write  the flow stays in the table, the acknowledge is
                            sent, FLOW_DELETE is not counted
sweep block or key read     the entry is left for the next pass
sweep block write           FLOW_AGED is not counted, the next pass retries
==========================  ==================================================

Every FULL answer of a lookup that met a read error carries 1
(``EL_FTQ_FULL_ERROR``) in its slot field, and every other FULL answer
carries 0, so that el_fcache and el_tcp can drop the frame as the
specification requires (section 10.3) instead of applying
POLICY.TABLE_FULL_DROP. A FULL after failed writes alone carries 0, so its
frame follows POLICY.TABLE_FULL_DROP and is never dropped uncounted. The
flow-protocol section (section 5) states what the two units must do with
it. A refused flow is looked up again with its next frame.

An insert is written again only after both of its writes are answered, and
it keeps its locks and its slot meanwhile, so no other operation sees the
entry between attempts. A write-back is written again in the same way. Its
context write is issued before its entry write and write responses of one
tag keep their order, so the first response of an attempt is the context
write's. An entry write that failed while the context write of its attempt
passed is written again alone, up to ``EL_FT_CLEAR_TRIES`` more times.

A write-back whose context write failed four times can leave the context
half with the data of an earlier flow or a partial copy, so its entry is
written with written clear: valid, the fingerprint, age, generation slot and
held bit as the context gives them, under the write-back's byte strobe. The
flow keeps its entry and slot. A flow that el_fcache took back from its
victim entry while the write-back failed therefore still owns the slot, and
its next write-back sets the bit again. A failed write of that entry is
written again up to ``EL_FT_CLEAR_TRIES`` attempts, as the clear of an
insert is. No generation is released here, since the flow may be on chip:
an entry with written clear keeps its generation slot until el_tcp meets the
lost context (section 3.1) or the sweep deletes the entry, which pulses
``gen_dec`` as for any aged entry.

Every attempt writes the same context and the same entry, so the flow is
in DRAM as written once a context write and an entry write with written set
have both passed, in whichever attempts. Without a passed context write,
the loss is in DRAM once a write with written clear has passed, because it
is issued after every other write of the operation has been answered. Any
other end leaves an entry that cannot be trusted: the earlier entry, with
the generation slot and held bit of an earlier write, or written set by an
attempt whose context write failed, over a context half that the flow did
not write. The operation then enters its slot, generation slot and held bit
in the lost-slot table before it answers, and a later lookup of the slot
answers the lost flow from the table (section 3.1). A slot that is already
in the table keeps its place and takes the generation slot and held bit of
the new write-back, so the table always holds the marks of the last
write-back of the slot. The sweep treats an expired entry of a slot in the
table as held, so it loads the flow instead of deleting it, a hold load
takes its held bit from the table (section 5), and the kick-out engine
never takes it as a victim.

A slot leaves the table in the following cases, each applied before the
operation or the kick-out engine releases its locks:

* a write-back of the slot ends with the flow or its loss recorded in DRAM;
* a delete or an aging step writes its entry cleared;
* an insert into the slot passes both of its writes, or a kick-out move
  into the slot passes both of its writes.

The last case matters after a delete whose block write failed but landed.
The entry is then free in DRAM while the slot is still in the table, and
the flow that an insert or a move places in it next must not be answered
as lost. A move and an operation that ends in the same cycle hold different
buckets, so the table takes both updates at once.

The table has eight places (``EL_FT_LOST_SLOTS``). A write-back that needs
a new place while all eight are taken writes its last entry write again,
clear or set as before, until a write passes or a place frees, and holds
its bucket meanwhile. That happens only when eight other slots are in the
table at once, which takes eight write-backs with at least five failed
writes each, none of whose flows has since been written back or deleted.

While such a write-back waits, requests on its bucket take lock waits, and
so do requests that share a bucket with a waiting one. An insert that
claims the bucket for the kick-out engine and the aging sweep wait for the
bucket as well. Under write errors that persist, the eight lock waits fill,
the head of the request queue stays, and every later request waits with it
until a write passes or a place frees (specification section 10.3).

Waiting for the context write's response before every entry write would
also close the case of a passed entry write over a failed context write, at
one more DRAM latency per write-back, but it would not cover a write-back
whose entry writes all fail, where the flow's generation slot and held bit
exist only on chip. A tag written in both halves and compared at the lookup
has the same gap and cannot tell two connections of one 5-tuple apart
without a count that never wraps. The table covers every pattern and adds
no latency.

Once the entry write with written clear has passed with the held bit set,
or a write-back with the held bit set has entered the lost-slot table, the
operation reads the key half of the slot (2 beats, as the sweep does) and
sends the flow on the age port with its acknowledge, so that el_fcache loads
it like an aged flow with held segments and el_tcp frees its segment list
without waiting for a frame. A flow that is on chip when the load arrives
keeps its context, and nothing is freed. A failed key read skips the load,
and the sweep loads the flow once its entry has expired.

What a later lookup of the flow finds after failed writes of a write-back
is listed in the following table.

=========================================  =========================================
Writes that passed                         Next lookup of the flow
=========================================  =========================================
a context write and an entry write with    HIT with the context written
written set, in the same attempt or in
different ones
no context write, and an entry write with  NEW with the lost marks, the generation
written clear                              slot and held bit of the context
any other pattern, or no write at all      NEW with the lost marks, the generation
                                           slot and held bit of the context, from
                                           the lost-slot table
=========================================  =========================================

A context write therefore fails up to three times, and an entry write up to
four times after its attempt's context write passed, without costing the
flow its context.

A lookup therefore never answers a context half that was not written for
its flow, and a lost flow's marks always carry the generation slot and held
bit of its last write-back, so a lost flow releases its own generation and
the blocks of its segment list return to the pool.

The clearing write of a failed insert or move is the only write of its
operation in flight, so an error response while it is outstanding marks the
clear itself, and the write is issued again under the same locks. The slot
write of an insert or move can fail while its block write passes, which
leaves a valid entry whose slot holds no key or a partial copy. Only when
all four attempts of the clear fail does that entry stay, until the sweep
ages it: a stale copy of a moved flow, or an entry that refuses its own flow
as a fingerprint collision.

4. Kick-out engine
------------------

The engine takes the lowest operation that waits for it, once that operation
has claimed its buckets (section 4.2), and searches a breadth-first tree of
at most 32 buckets, rooted at the insert's two buckets and at most eight
moves deep. It reads the two root blocks, then expands the tree's buckets in
the order they were added. For each entry of the expanded bucket, in entry
order, the victim is usable when it is valid, its held bit is clear, its
other bucket (``b ^ d(fp)``) is not yet in the tree and is not locked, and
the tree has room. The buckets of an insert that waits for the engine do not
count as locked, because that insert reads its blocks again when its own
search starts. Those reads also replace the insert's own copies of its two
blocks, from which it writes its new entry, so a flow that another search
moved into one of its buckets meanwhile is kept. The engine then locks the
other bucket and probes el_fcache. A victim on chip is skipped and its lock
dropped. Otherwise the other bucket becomes a node and its block is read. The
search ends at the first node with a free entry, which gives the shortest
path, or fails when every node has been expanded. A failed search that
skipped a victim only for a lock held by another operation is not a refusal.
The insert waits again and is not taken by the engine until some operation
has answered and released its locks, and then searches again, at most three
searches in all (``EL_FT_KICK_SEARCHES``). A failed search that met no such
lock, and a third search that met one or gave way, answer FULL with a
TABLE_FULL event.

The moves run backwards from the free entry along the parent links. Each move
reads the victim's slot, writes it to its new slot and writes the new
bucket's block with the victim's entry, and waits for both write responses
before the next move, so every flow is findable at every step. The entry left
behind is overwritten by the next move, and the new flow takes the first
victim's entry in the root bucket. Every bucket of the path is written once,
from the copy read during the search. A failed move rewrites its target block
from that copy with the target entry cleared, which removes both a
half-written copy of its own victim and the old copy of the flow moved just
before it. A clear that fails is written again, as in section 3.4. The tree
locks are released when the engine finishes. Each completed move counts
FLOW_KICKOUT.

4.1 Remembered refusals
~~~~~~~~~~~~~~~~~~~~~~~

A search that ends without a path and without a skipped lock is remembered
as the pair of its root buckets, in order, in one of 32 entries. A free
entry is taken first, otherwise the entries are replaced in turn. An insert
whose two buckets are full and whose pair is remembered is answered FULL
with a TABLE_FULL event and count, like a search that failed, but reads only
its two signature blocks. The check takes three cycles, one insert at a
time, beside the engine.

An entry is dropped when a signature block of either of its buckets is
written other than by an insert: a write-back, a delete, an aging step,
the clear after a failed insert and every block write of a kick-out move.
Such a write can free an entry, clear a held bit or change a victim of the
root buckets. An entry is also dropped three to four ticks of 2^18 cycles
after it was recorded (1.3 to 1.75 ms at 600 MHz), because a path can open
further away in the tree, and a victim that was on chip can leave the cache
clean without any table write. The clear of ``init_start`` drops every
entry.

The remembered pair makes the cost of a later frame of a refused flow that
of a lookup. The price is that a path opened deeper in the tree, or by a
victim that left the cache clean, is found only after the entry ages out,
and until then frames of the flow are refused although a search would
succeed.

4.2 Seats and giving way
~~~~~~~~~~~~~~~~~~~~~~~~

A search of a full table expands all 32 nodes and takes about 2,500 cycles
at a DRAM latency of 60 cycles, and new flows can arrive every 8 cycles. A
bound on the seats, locks that waiting inserts do not hold and searches that
give way keep such searches from holding up the table.

An insert that passed the refusal check takes a seat at the engine only
when fewer than eight operations are waiting for the engine or being served
by it. The count is registered from the phases and can only overstate the
seats in use. Without a seat the insert is answered FULL at once, so the
operations and locks held for the engine stay bounded and every further new
flow costs a lookup. Eight seats cover the inserts that wait for the engine
at once while a table fills at the rate of ``make test-ftbl-kick-fill``,
where at most six were seen below F flows at seeds 7, 1 and 2.

An insert in the waiting phase holds locks that only the sweep respects:
the head's compare leaves them out, as the engine's victim compare already
does. The insert that the engine takes next moves to a claim phase, whose
locks everybody respects, and stays there until no other operation holds
either of its buckets, which lasts until those operations have answered. Its
search then starts, and the root reads replace its copies of the two blocks.
A flow with its fingerprint found in a root block was stored there while it
waited, so the insert is answered FULL as a collision, without a further
search. Otherwise an entry freed in a root bucket while it waited takes the
new flow without a move, the lowest free entry of the first bucket before
that of the second.

The lock compare of the head request also gives the operations whose locks
it hits and whether it hits the search tree. When the head hits a bucket of
the insert being searched for, or a node of its tree, while the engine is in
a search state, the engine records the request and gives way at the next
state that waits for nothing: after the block read or the probe in flight,
or at once between them. Its tree locks are released, and the insert returns
to the waiting phase like a search that met a lock. A search that has begun
its moves never gives way. In ``make test-ftbl-kick-fill`` a search gave way
at most once before the first refusal.

Refusals without a seat, collisions and third searches count TABLE_FULL and
raise the event like any other, and none is remembered. The
event records wait in a queue of four (``EL_FT_EVENTS``) beside the answer,
so an answer never waits for the event port, and a refusal that finds the
queue full writes no record.

5. Aging sweep
--------------

Ages are 8-bit epochs. The epoch length is chosen from IDLE_TIMEOUT so that
the timeout spans 64 to 127 epochs: with ``m`` the index of its highest set
bit, the shift is ``m - 6`` for ``m >= 7`` and 0 otherwise, the epoch of a
time ``t`` is ``(t >> shift) mod 256``, and an entry is expired when
``(epoch(now) - age) mod 256`` exceeds ``IDLE_TIMEOUT >> shift``. The gap is
exact only while it is below 256, so every bucket must be visited before an
expired entry's gap wraps.

Every SWEEP_RATE cycles the sweep takes its current bucket when it is
unlocked and reads its block under its lock. For the first expired entry at
or after its resume entry it probes el_fcache. An entry on chip is skipped
and the block is read again for the next expired entry. An off-chip entry
with the held bit clear is deleted by a block write (FLOW_AGED, and
``gen_dec`` with its generation slot); one with the held bit set has its key
half read and is sent to el_fcache on the age port as an AGE_LOAD
pseudo-packet, with its bucket and the other bucket of its fingerprint.
After a removal or a load the next step returns to the same bucket from the
following entry, so a visit leaves no expired off-chip entry behind.

A hold load from el_fcache (``fc_hold_valid/ready``) names a slot, with the
direction and aux field of a HOLD_TMO. The sweep keeps up to eight hold loads
(``EL_FT_HOLD_LOADS``) in a table of flops, and ``fc_hold_ready`` is high
while an entry is free. Each load runs as a step of its own in an operation
slot of its own, whatever SWEEP_RATE is, while ``quiesce`` is low, so up to
eight are in flight beside the aging step. The waiting loads and the aging
step take turns at the allocation, round robin, and the pick and its bucket
are registered a cycle ahead of the lock compare. While nothing is picked,
the aging step is offered directly, so without hold loads it steps as soon
as it is due. A candidate whose bucket is locked passes the turn on, so it
holds up neither the other loads nor the aging pace. The step takes the slot's bucket ``slot >> 2`` when it is
unlocked and reads its block under its lock.
Entry ``slot & 3`` is taken if it is valid with the held bit set, whatever
its age, and any other entry is ignored. The held bit comes from the
lost-slot table when the slot is in it (section 3.4). The step skips the
probe, has the key half of the slot read, and sends the flow on the age
port with ``fc_age_hold`` set and the direction and aux of the request, its
bucket as ``bucket1`` and the other bucket of its fingerprint as
``bucket2``. An entry
that is not valid or not held, or a read that fails, ends the step without a
pseudo-packet. The step leaves the bucket and entry of the aging sweep
unchanged. el_fcache issues the pseudo-packet as a lookup without insert,
like an AGE_LOAD, so a flow that is on chip meanwhile is hit, and el_tcp
ignores a HOLD_TMO whose segment is no longer the lowest held one. A flow
with the held bit set is never moved by the kick-out engine, so the slot of
a flow that holds segments stays its own. Two loads of one bucket run one
after the other under its lock, and loads of different flows may reach the
age port in any order.

Every load on the age port, of the aging sweep, of a hold load or of a
write-back (section 3.4), passes one register, and ``fc_age_hold`` is set
for exactly the loads of hold loads. The response builder does not pick an
operation that would load a flow while that register or the builder holds
another load, so no answer waits behind a load that waits for the port.
el_fcache takes the port only with a free miss entry, and the answers of
el_ftbl are the fills that free its miss entries. A load gives its bucket
lock back once its key read has returned and waits for the port without it,
because the lookups that would free a miss entry may wait for that lock:
were it kept, a load in the register waiting for a miss entry, a load
waiting for the register under its lock, and 32 lookups behind that lock
would wait for each other for ever. The pseudo-packet is looked up again
under locks of its own, so nothing depends on the lock meanwhile.

A hold load holds its operation for a block read and a key read, about 140
cycles at a DRAM latency of 60 cycles, so eight loads in flight serve about
one every 18 cycles, far more often than el_rsm can store holds. ``make
test-fcache-hold_table`` measures the loads through el_fcache
(flow-context cache, section 12.3).

A pass over all buckets is paced to finish within 32 epochs whatever
SWEEP_RATE is. The sweep counts the epochs since the pass started, and while
that count exceeds the fraction of the pass already covered (the bucket
index shifted right by ``FLOWS_LOG2 - 6``) it steps without waiting for
SWEEP_RATE. Two visits of a bucket are then at most 64 epochs apart, and an
expired entry is found with a gap of at most 127 + 64 = 191 epochs, before
it wraps. The pace holds as long as the sweep can step that fast: at one
step per 100 cycles, a 1M-flow table needs an epoch of at least 1.6 million
cycles, that is an IDLE_TIMEOUT above about 100 million cycles. A
SWEEP_RATE of 0 stops the sweep, and an entry that was idle for more than
256 epochs while it was stopped can look young and is then aged up to one
timeout late.

While ``quiesce`` is high the sweep allocates no step. The step in flight
completes with its reads, probe, write or AGE_LOAD, and the bucket and
resume entry are kept, so the sweep goes on from there when ``quiesce``
falls. ``el_top`` drives it high while ingress is closed, before READY and
while CTRL.QUIESCE is set, so ``idle`` stays high once the table has
drained. The epochs keep counting meanwhile, and after a long quiesce the
pass steps without waiting for SWEEP_RATE until it has caught up, as after a
SWEEP_RATE of 0.

6. Table clear
--------------

``init_start`` starts the clear: the signature array is written with zeros
in 512-byte bursts of 16 beats, and ``init_done`` pulses after the last write
response. Requests are refused (``fc_req_ready`` low) from reset until the
clear has finished, and the sweep stays off. The clear also empties the
lost-slot table (section 3.4), whether or not a reset came before it.

7. Throughput
-------------

One read address and one write address can be issued per cycle. The read,
write and answer picks are round robin over the 64 operations, each a
prefix OR of doubling shifts, and work on requests registered from the
phases of the previous cycle. An issued address updates its operation
through a one-hot take. The picked source waits one cycle in a pick
register, where the array base is added to its offset by a carry-select
adder of 8-bit blocks, and then enters the address register of the port.
A write address enters that register in the cycle in which the previous
one is taken, while the descriptor queue of the write data has room for
both, so one write address can leave every cycle. The free operation, the
insert for the kick-out engine and the insert for the refusal check are
picked one cycle ahead. The write data sequencer takes the next descriptor,
and reads its data, in the cycle in which it forms the last beat of the
current burst, so bursts leave back to back at one beat per cycle.

The response builder picks the next answer in the cycle in which the
current one leaves, so it answers one operation every two cycles. Write
addresses of write-backs and the last write of every operation are picked
ahead of the slot write of an insert, which frees first the operations
closest to their end while the write channel is full.

A lookup miss needs 6 read beats, an insert 3 write beats (the key half and
the block) and a write-back 3 write beats and no read. A new flow that
evicts a written context therefore brings 6 write beats in 4 bursts, which
keeps the write channel 74% busy at one new flow per 8.06 cycles. A miss
that evicts a written context holds operations for three DRAM latencies,
two for the lookup or insert and one for the write-back, about 200 cycles
at a latency of 60 and about 25 operations at one miss per 8.06 cycles. The
write queueing and the answers add the rest.

``make test-fcache-line_table`` measures this with el_fcache, el_ftbl and a
DRAM of fixed latency that is always ready (flow-context cache, section
12.2) at testbench seeds 36, 1 and 7, whose keys give different bucket
collisions. ``make test-fcache-line_table_ready`` runs the same load at seeds
1, 2 and 3 over a DRAM whose address and write data channels are ready, and
whose read bursts and write responses start, in 80% of the cycles, as in the
top-level DRAM model. The load is 2,048 evicted known flows and then 2,048
new flows, one per 8.06 cycles, each evicting a written context. The results
at a latency of 60 cycles are given in the following table, for each phase
and DRAM the worst figure of the three seeds.

=======================================  ============  ==========  ==========  ==========  ==========
Figure                                   Required      Known       New         Known,      New,
                                                                               80% ready   80% ready
=======================================  ============  ==========  ==========  ==========  ==========
Cycles per frame                         at most 8.06  8.06        8.06        8.06        8.06
Cycles the lookup port was stalled       at most 16    56          20          31          14
Miss entries busy, peak                  not stated    23          23          25          26
Operations busy, mean                    not stated    27.0        27.0        27.6        28.2
Operations busy, peak                    not stated    32          31          33          34
Operations in a lock wait, peak          not stated    2           2           1           1
Operations in a lookup read wait, mean   not stated    16.6        7.9         17.0        8.0
Operations in a write wait, mean         not stated    8.0         16.3        8.2         17.2
Write channel busy                       not stated    36.8%       73.8%       36.8%       73.8%
Head waiting at the queue                not stated    0.0%        0.0%        0.0%        0.0%
Kick-out engine busy                     not stated    0.0%        0.0%        0.0%        0.0%
=======================================  ============  ==========  ==========  ==========  ==========

No request waits for a free operation, and the peak of 34 busy operations
leaves the other 30 for the write-backs and deletes that el_fcache may send
beside 32 lookups. The stalls of the lookup port above 16 cycles appeared
when every eviction of el_fcache began to wait for the decision of the
off-chip hold timers, and were not analysed further (known issues). A request that finds one of its buckets held waits in a
lock wait while the requests behind it are taken, so a held bucket costs
that request the rest of the holder's DRAM latencies and nobody else. At
most two requests waited at once. In the few stalled cycles of the lookup
port the miss entries of el_fcache were not all busy and the head of
el_ftbl's request queue did not wait. At a latency of 5 cycles, 6.5
operations are busy and the lookup port does not stall.

The top-level test ``make test-top-missrate`` runs the same load through
the whole block over the top-level DRAM model, which is ready in 80% of the
cycles. s_axis tready stays high through both phases at testbench seeds 1,
2 and 3 (README).

A later frame of a refused flow costs one lookup of two signature reads, a
three-cycle refusal check and an answer. ``make test-ftbl-refused`` fills
every signature entry of a FLOWS_LOG2 16 table, refuses one flow in each of
24 bucket pairs by a full search, one flow at a time, and then sends 100
further frames of each flow with one lookup in flight per flow, as el_fcache
sends them, at a DRAM latency of 60 to 64 cycles. The results are given in
the following table.

=======================================  ============  ==========================
Figure                                   Required      Measured
=======================================  ============  ==========================
Cycles per later frame of a refused      at most 8     3.56
flow
Cycles per first frame of a flow, with   not stated    2,565
a full search, from request to answer
Searches for the 2,400 later frames      none          none
=======================================  ============  ==========================

A new flow into a full table costs the same lookup when it finds the eight
seats of the kick-out engine taken. ``make test-ftbl-flood`` fills every
signature entry of a FLOWS_LOG2 16 table and stores eight present flows in
entries of their own buckets. The present flows are looked up back to back,
one lookup in flight each, for 40,000 cycles alone, then beside a new flow
every 8 cycles, and again with the event port never ready. The DRAM latency
is 60 to 64 cycles. The results are given in the following table, each the
worst of testbench seeds 7, 1 and 2 over both flood windows.

=======================================  ============  ==========================
Figure                                   Required      Measured
=======================================  ============  ==========================
New flows refused and counted            all 5,000     all 5,000 in each window
Refusals answered inside the window      not stated    4,982 of 5,000 (8.03
                                                       cycles per refused frame),
                                                       the rest in flight at its
                                                       end
Refusal latency without a seat, mean     not stated    84.0 cycles
Refusals above 512 cycles                seated        every one a seated insert
                                         inserts only  (18 to 22 per window)
Present lookups beside the flood, share  at least 90%  98.6% (seed 1, event port
of those made alone                                    stalled)
Longest present lookup beside the flood  at most 512   242 cycles (seed 1),
                                                       182 to 185 alone
Longest wait at the request port         not stated    57 cycles (seed 1),
                                                       8 alone
=======================================  ============  ==========================

A seated insert searches up to three times, behind up to seven others, so
its answer took up to about 55,000 cycles. It holds one operation and one
miss entry of el_fcache meanwhile. The longest waits at the request port
come from a head that meets a search and waits for the block read in flight
and the answer, or for a claim.

8. Verification
---------------

The testbench (``dv/unit/ftbl/tb_el_ftbl.sv``) holds a DRAM model that
reorders read data and write responses across tags, keeps the order within a
tag and applies random backpressure on every channel, a model of el_fcache
that follows the flow protocol and answers probes from its own state, and a
reference table updated in request order. Every context half starts with
random data, which an insert leaves in place, so the reference follows what
DRAM holds and never assumes a zero context. ``el_axi_chk`` watches the DRAM
port and ``el_ftbl_chk`` is bound into el_ftbl: no two operations or path
entries hold one bucket, apart from inserts that wait for the engine or
claim their buckets and operations in a lock wait, an operation in a lock
wait issues no access and stays in its first phase, locks are held exactly
while an operation is active until a load gives its lock back at the last
beat of its key read and then only answers, at most eight inserts hold the
engine, the
engine serves only an insert that has claimed its buckets, a search that
gave way has moved nothing, clearing writes stay within four attempts, the
lost-slot table holds a slot once, is updated only by the operation whose
last write response arrives and never without a place, never answers HIT
for a slot that it holds, never holds the slot of an insert answered NEW
and never gives the kick-out engine such a victim,
a partial write strobe covers exactly one signature entry of a one-beat
write, write responses and read data belong to a waiting operation, every
hold-load operation belongs to one active hold load and sends no probe,
nothing is accepted before the clear ends, one probe at a time, and the
handshakes of the response, probe, age, hold-load and event ports. The tests
are listed in the following table and run with ``make test-ftbl-<name>``.

==========================  ======================================================
Test                        Coverage
==========================  ======================================================
``random``                  4,000 random steps over 48 flows in 8 buckets: hits,
                            inserts, full table, ABSENT under both policies,
                            write-backs and deletes followed at once by a lookup
                            of the same flow, relocated inserts checked against
                            the previous table, DRAM contents at the end
``delete-then-lookup``      a lookup right behind a delete of its flow is served
                            after it and creates a new flow
``writeback-delete-order``  a lookup behind a write-back returns the written
                            context, and a delete behind a write-back removes
                            the flow
``writeback-strobe``        eight write-backs into one bucket at a read
                            latency of 60: no read, done within one read
                            latency, one beat with the strobe of its own
                            entry, the entry as the context gives it and the
                            other three entries unchanged
``sweep``                   idle flow aged out, cached flow and a flow whose
                            answer is held back kept, flow with held segments
                            loaded through the age port, generation count
``kick-cached-victim``      seven cached victims are never moved and the one off
                            chip makes room
``kick-all-cached``         an insert whose victims are all cached is refused
``kick-free-victims``       an insert into two full buckets relocates one flow
``kick-freed-root``         an insert waits while another searches a full table,
                            a delete in the waiting insert's bucket passes it,
                            and the waiting insert takes the freed entry without
                            a move
``reset``                   reset in mid-traffic with the DRAM model dropping
                            its transactions, a request waiting from the first
                            cycle after reset and refused until the clear ends,
                            then random traffic and a DRAM check
``axi-errors``              SLVERR on the signature and slot reads of lookups
                            and inserts, on the slot and block writes of an
                            insert, on the context write of a write-back
                            (written again) and on its entry write, on the
                            block read and write of a
                            delete, on a kick-out search read and on the block
                            and slot writes of a kick-out move: answers, the
                            error mark of the four FULL answers after reads,
                            the inserts answered NEW after one failed write,
                            the failed moves counted as refusals, DRAM
                            contents, counters and events checked, then the
                            flows are served again
``kick-fill``               new flows into an empty table of FLOWS_LOG2 16 until
                            the first refusal: no TABLE_FULL up to F flows,
                            every stored flow once in one of its buckets with
                            its key, fill at the first refusal printed
``refused``                 first frames searched one at a time, later frames of
                            refused flows answered FULL without a search, at
                            most 8 cycles per frame on average (section 7), a
                            search again after a write-back into a root bucket,
                            an insert after a delete in a root bucket, and a
                            search again after the lifetime of a remembered pair
``flood``                   a new flow every 8 cycles into a full table beside
                            back-to-back lookups of eight present flows, with
                            and without a stalled event port: every new flow
                            refused and counted, present lookups at 90% or more
                            of their rate alone and none above 512 cycles, only
                            seated inserts above 512 cycles, searches run,
                            event records against a queue of four with some
                            refusals writing none (section 7)
``lock-wait``               a write-back holds a bucket while nine inserts on
                            it and eight on other buckets arrive back to back
                            at a DRAM latency of 200 cycles: eight inserts take
                            the lock waits, the ninth stays at the head, the
                            inserts on other buckets are answered before the
                            last waiting one, and every answer keeps the order
                            of its bucket
``clear-retry``             slot write of a kick-out move failing once and of
                            an insert failing four times while its block write
                            passes, with the clearing write failing 1, 3 and 4
                            times: the entry is gone after 1 and 3, the stale
                            entry of section 3.4 stays after 4, answers are
                            refusals counted with TABLE_FULL and its event,
                            and the flows are served again
``insert-retry``            slot or block write of an insert failing 1, 2 and 3
                            times: the flow is answered NEW, no FULL, and DRAM
                            holds the flow after its write-back
``writeback-retry``         context write of a new flow's first write-back
                            failing 1, 2, 3 and 4 times over a context half
                            that holds an earlier flow's data: the context
                            arrives after 1 to 3, the entry has written clear
                            after 4, no generation is released, and the next
                            lookup answers HIT with the written context or
                            NEW in the same slot with the lost marks
``writeback-lost``          first write-back whose context and entry writes
                            all fail (12 errors): NEW with the lost marks and
                            the generation slot of its context; first
                            write-back of a flow with held segments whose
                            context writes fail: key read and age-port load,
                            then NEW with both marks; written flow whose every
                            write fails: NEW with the lost marks, never the
                            context that it wrote before; each flow found with
                            its context after a write-back that passes; no
                            generation released
``writeback-patterns``      one write-back per pattern: context writes failing
                            four times under one passed entry write with
                            written set and seven failed ones, for a first
                            and a later write-back; every write of a first
                            and of a later write-back of a held flow failing;
                            a passed context write under five failed entry
                            writes; context and entry passing in different
                            attempts; a clear passing at its third attempt;
                            a slot in the lost-slot table whose next
                            write-back records the loss with a clear, and
                            one whose next write-back fails every write:
                            the answer, the generation slot and held bit of
                            a lost flow, the age-port loads and DRAM contents,
                            then a passed write-back that takes the slot out
                            of the lost-slot table
``lost-table``              a lost slot off chip among cached victims: the
                            insert is refused and nothing moves; eight lost
                            slots, then a write-back that finds the table full
                            and writes its entry until the fourth extra write
                            passes, while an insert on another bucket is
                            answered before it; a write-back of a slot already
                            in the full table takes the new marks without a
                            further write; a delete and a passed write-back
                            free a place each; the sweep loads the expired
                            lost slots and ages the others
``lost-reuse``              a delete of a lost slot whose failed write landed,
                            then a kick-out move into its entry: the moved
                            flow is found with its own context; the same
                            delete, then an insert into the entry and a delete
                            of the new flow that fails: the sweep ages the new
                            flow and loads nothing; eight lost slots, a clear
                            by ``init_start`` without a reset, and a lost
                            write-back that takes a place without a further
                            write
``lost-hold``               hold loads of lost slots: held in the table over an
                            entry that holds nothing, after a failed key read
                            of the write-back, gives one HOLD_TMO pseudo-packet;
                            holding nothing in the table over a held entry
                            gives none
``writeback-takeback``      flow on chip again after its write-back failed
                            four times: an insert into its bucket takes
                            another entry, both flows write back and are found
                            with their own contexts
``sweep-alias``             SWEEP_RATE of 65,535 cycles, which alone would leave
                            a bucket unvisited for far longer than 256 epochs:
                            the idle flow is aged 101 to 165 epochs after its
                            write-back and its bucket is never unvisited for
                            more than 65 epochs
``quiesce``                 sweep quiesced before the bucket of an idle flow:
                            the step in flight finishes, then for 20,000
                            cycles no step, no DRAM read and ``idle`` high
                            while the flow expires, and after the quiesce the
                            sweep resumes at its bucket and entry and ages the
                            flow
``hold-load``               hold loads of a held flow in both directions, of the
                            same flow while it is cached and at SWEEP_RATE 0, of
                            a flow that holds nothing, of an empty slot and of
                            the held flow after a write-back without held
                            segments: one HOLD_TMO pseudo-packet with the key,
                            the slot's bucket first and the request's direction
                            and aux for each held flow, nothing for the others,
                            no probe and no AGE_LOAD
``load-lock``               the flow-cache model takes the age port only while
                            fewer than 32 lookups are open; a hold load takes
                            the age register, a second one on bucket 2 ends
                            its reads under the lock, and 32 lookups on bucket
                            2 take the eight lock waits, the queue head and
                            every miss entry at a DRAM latency of 200: every
                            lookup is answered and both loads arrive with
                            their fields
==========================  ======================================================

The kick-out engine was measured with ``make test-ftbl-kick-fill`` at
FLOWS_LOG2 16 (F = 65,536 flows in 131,072 slots) with the probe reporting
every flow off chip, and at seeds 1 and 2 as well. The results are given in
the following table, with the lowest of the three seeds.

=====================================  ============  ==========================
Figure                                 Required      Measured
=====================================  ============  ==========================
TABLE_FULL refusals up to F flows      none          none at seeds 7, 1 and 2
Slots used at the first refusal        not stated    67,202 of 131,072 (51.3%,
                                                     seed 2)
Inserts holding the engine at once     not stated    6 (seed 7)
below F flows
=====================================  ============  ==========================

The test keeps 24 inserts in flight at a DRAM latency of 4 to 12 cycles,
several times the minimum-frame rate, and at each seed the first refusal
came when all eight seats were taken. Before the seats were bounded the
first refusal came at 81.9% with 6,107 moves, and with a tree of 16 buckets
at 77.0%, so the tree size, not the eight-move depth, bounds the search.

``make lint-flows`` lints the whole design with Verilator at FLOWS_LOG2 16, 20
and 24. Not run: formal proofs, random traffic with error responses, and
simulation at the default size or above (the tests use FLOWS_LOG2 16).
