.. ============================================================================
.. flow_protocol.rst : flow-context ownership protocol and its models
.. ============================================================================

Flow-context ownership protocol
===============================

1. Design
---------

A flow context has one owner at a time: its DRAM slot, a miss entry of
el_fcache, a cache way, or the victim buffer. Ownership moves only by the
messages and operations of this section, and every packet of a flow reaches
el_tcp in arrival order with the context of the last update before it.

el_fcache owns the on-chip copies. Every change of its tags, miss entries,
wait lists and victim buffer is made by one operation of its lookup pipeline
(section 4). el_ftbl owns the DRAM table. It takes the requests of el_fcache
in arrival order and serves each under the locks of the buckets it touches,
those that share a bucket one after the other. It runs the kick-out engine
and the aging sweep under the same locks (section 3). Both halves were model-checked in Murphi before their RTL
was written (section 6).

The context owner is given for each state in the following table.

=====================================  =========================================
State                                  Owner of the context
=====================================  =========================================
Flow not on chip                       DRAM slot
Miss entry waiting for the table       DRAM slot (the entry holds packets only)
Miss entry refused                     nobody (the entry holds packets only)
Miss entry holding fill data           miss entry
Way valid, replaying, parked, closing  way
Way deleting                           nobody (the flow ends at the delete)
Victim buffer writing                  victim buffer
Victim buffer drained                  the way or miss entry that took it back
=====================================  =========================================

2. States
---------

2.1 Cache way
~~~~~~~~~~~~~

A way is free, valid, replaying, parked, closing or deleting. A way other than
free holds the flow's fingerprint, slot, pin count, dirty bit and wait list.
The states are listed in the following table.

===========  =================================================================
State        Meaning
===========  =================================================================
free         no flow
valid        a lookup hit pins the way and sends the packet to el_tcp
replaying    the wait list is not empty; a lookup hit joins the wait list
parked       held segments are being released; lookups join the wait list
             and el_tcp returns every packet of the flow it meets
closing      lookups hit; the way is pinned until its pins drain
deleting     the delete is in flight; a lookup allocates a new miss entry
===========  =================================================================

A way can be chosen as a victim only when it is valid, unpinned and its wait
list is empty. A closing way with no pins issues the delete and becomes
deleting, and the delete acknowledge frees it. A SYN that el_tcp processes on
a closing way reopens it in place (REOPEN), which returns it to valid. A
packet that arrives while the way is deleting starts a new miss, and its
lookup reaches the table after the delete, so it creates a new flow or meets
the untracked policy.

2.2 Miss entry
~~~~~~~~~~~~~~

A miss entry is free, waiting (its lookup is at the table), holding (it owns
fill data and waits for a way) or refused (the table answered FULL or
ABSENT). Its wait list holds every later packet of the flow in arrival
order, each with its create flag (SYN or UDP). A fill installs into a free
way or replaces a victim. When no way of the set can be replaced, the entry
keeps the fill and is retried by the pipeline, without blocking other flows.

A refusal answers only the record whose lookup was sent. That record leaves
without a flow, and when more records wait behind it the entry returns to
waiting and sends a new lookup for the next record with that record's own
create flag. A SYN behind a refused record therefore inserts the flow, and a
lookup of the flow meanwhile joins the list.

2.3 Victim buffer
~~~~~~~~~~~~~~~~~

Every replaced way moves to a victim-buffer entry (writing) with its dirty
flag. The write-back of a dirty victim is sent to el_ftbl. The write-back
request of a clean victim is not sent: when it reaches the head of the
request queue, its acknowledge enters the response queue in place of the
table's. The entry stays until the acknowledge. A lookup that finds its flow
in a writing entry takes the context back into a miss entry that holds it,
and the buffer entry becomes drained. The write-back of its entry, queued
ahead of every later request of the flow, carries the same context, but it
can fail (section 3.5), so the taken-back context installs dirty and its
next eviction writes it again. A drained entry holds no data and only
waits for the acknowledge. A lookup of a flow whose entry is drained goes to
the table and is served after the write-back.

3. Table operations
-------------------

3.1 Requests and locks
~~~~~~~~~~~~~~~~~~~~~~

el_fcache sends lookups, write-backs and deletes on one request channel, and
el_ftbl takes them in arrival order and locks every bucket that a request
needs in one step. A request whose buckets are held by earlier operations
waits, with its locks, until those operations have released them, and reads
or writes nothing meanwhile. The requests behind it go on, and a later
request that needs one of its buckets waits for it in turn, so requests that
share a bucket are served in arrival order. The locks of an insert that waits
for the kick-out engine do not count, as section 3.2 describes.
A lookup locks both buckets of the flow. A write-back or a delete locks the
bucket of its slot. Locks are released only after the last write response of
the operation has returned, and the response to el_fcache is sent before the
release. One response channel carries lookup results and write and delete
acknowledges in completion order.

The operations are listed in the following table. A beat is 32 bytes.

===========  ===============================================================
Operation    DRAM accesses under the locks
===========  ===============================================================
lookup       read both signature blocks (two 1-beat reads in parallel); on
             a fingerprint match read the slot (4 beats) and compare the key
             in full; answer HIT with the context, or FULL when the key
             differs
insert       a lookup without a match that may create the flow: write the
             key half of the slot (2 beats) and the signature block (1
             beat) with the entry's written bit clear, and answer NEW with
             a zero context after both write responses. The context half
             keeps an earlier flow's data
write-back   write the context half (2 beats) and the slot's own signature
             entry (valid, written, fingerprint, age, generation and held
             bit) under a byte strobe, without reading the block
delete       read the slot's signature block and write it with the entry
             invalid
===========  ===============================================================

A lookup that may not create the flow (a TCP packet without SYN under
POLICY.UNTRACKED 1 or 2) answers ABSENT. An insert finding both buckets full
waits for the kick-out engine while keeping its locks. When the engine finds
no path, the answer is FULL and the event TABLE_FULL is written. The insert
is also answered FULL without a search when eight inserts already hold the
engine. While it waits, its locks are left out of the head's compare, and a
search that has not begun to move flows gives way when the request at the
head needs one of its buckets. The head therefore never waits behind a
search of a full table. The rules are those of the specification (section
8.3), and el_fcache treats every such FULL answer as a refusal.

3.2 Kick-out engine
~~~~~~~~~~~~~~~~~~~

One engine serves one insert at a time. It walks a path of at most eight
moves from the insert's buckets. At each step it picks a victim in the
current bucket, locks the victim's other bucket, reads that bucket's
signature block and then probes el_fcache for the victim. A victim whose
other bucket is locked, whose held bit is set or that the probe reports on
chip is skipped. The engine never waits for a lock, so it cannot deadlock
with the operations that wait for it, and the operations never wait for it
longer than one block read or probe, because a search gives way to the head
request. An insert waiting for the engine holds its buckets only against the
sweep. Before its search it claims them, waits until the operations on them
have answered, and reads their blocks again, so a flow stored, updated or
deleted there meanwhile is kept. Once a bucket with a free slot is found the
flows are moved backwards from the free slot: each move reads the victim's
slot, writes it to its new slot and writes the new bucket's signature block,
and the entry left behind is overwritten by the next move or by the new flow.
Every flow can be found at every step. The locks of the path are released
when the insert completes.

3.3 Aging sweep
~~~~~~~~~~~~~~~

The sweep reads the signature array one block per SWEEP_RATE cycles. For an
entry whose age is older than IDLE_TIMEOUT it locks the bucket, reads the
block again under the lock and probes el_fcache. An entry that is still
expired and off chip is deleted by a signature write if its held bit is
clear; if it is set, the flow is loaded through el_fcache by an AGE_LOAD
pseudo-packet so that el_tcp frees the held segments and closes the flow. An
on-chip flow is left to the cache's resident sweep.

A hold load from el_fcache names the slot of a flow whose off-chip hold timer
fell due. Up to eight hold loads run at once, each in an operation of its
own. A load locks the slot's bucket, reads its block and, if the
slot's entry is valid with its held bit set, reads the key and sends the
flow on the same port as a HOLD_TMO pseudo-packet with the direction and aux
field of the request. Every load, an AGE_LOAD included, gives its lock back
when its key read returns, so no lookup waits behind a load that waits for
the port. It sends no probe: el_fcache issues the pseudo-packet
as an ordinary lookup without insert, like an AGE_LOAD, which hits the flow
if it is on chip. A flow with its held bit set is never moved, so its slot
stays its own while it holds segments.

3.4 Failed write-backs
~~~~~~~~~~~~~~~~~~~~~~

A write-back whose context write fails in all four attempts writes the
flow's entry with the written bit clear, and the flow keeps its entry and
slot. Its owner does not change: it stays with the DRAM slot, or with the
way or miss entry that took the context back, whose next write-back sets
the bit again. A lookup never answers the context half of an entry with the
bit clear. It answers NEW in the entry's slot with a zero context that
carries the lost marks (el_ftbl unit document, section 3.1), so the flow is
installed dirty like a new one and its next write-back writes the context.
A flow whose entry also says that it holds segments is sent on the age port
as soon as the entry is written, and the lookup of that AGE_LOAD installs
it, so that el_tcp frees its segment list and closes it. A flow that is on
chip when the load arrives keeps its context, and the load only meets it.

When the failed writes leave an entry that cannot say so (its written bit
set over a context half that the flow did not write, or the generation slot
and held bit of an earlier write), el_ftbl keeps the slot, its generation
slot and held bit in its lost-slot table (el_ftbl unit document, section
3.4). The table stands for an entry with the written bit clear until a
write-back of the flow passes or the flow is deleted, so the owners and
messages are those above, and the models' written bit covers both.

3.5 Probe
~~~~~~~~~

A probe asks whether a fingerprint and slot are on chip. el_fcache answers
hit when a way or victim-buffer entry holds the slot or a miss entry of any
state holds the fingerprint. The probe passes through the lookup pipeline
like any operation. A flow that comes on chip after a probe has missed needs
a lookup, and that lookup waits for the bucket lock held by the engine or the
sweep, so it reads the table after the move or delete.

4. el_fcache lookup pipeline
----------------------------

4.1 Stages
~~~~~~~~~~

Every operation on tags, miss entries, wait lists and the victim buffer
passes through three stages: L1 reads the tag set (a one-read one-write RAM
that returns the old word when written in the same cycle), the miss entries
and the victim buffer; L2 compares and decides; L3 writes. Operations are
packet lookups, fills, fill retries, replays, unpins, park, unpark, close,
reopen, write and delete acknowledges, probes and the resident sweep. The
set of a flow is given by its fingerprint (``fp[8:0]``), so a probe reads one
set.

4.2 Forwarding and stalls
~~~~~~~~~~~~~~~~~~~~~~~~~

The L3 write is forwarded to the operations in L1 and L2 when they address
the same set. Forwarding into L2 alone is not enough: an operation read in L1
in the cycle of an L3 write has missed it, and the writer has left the
pipeline when the reader reaches L2. Miss entries and victim-buffer entries
are allocated in L2 from the forwarded state. A packet lookup enters L1 only
while the free miss entries outnumber the lookups in L1 to L3, so an L2
decision never finds the miss entries exhausted. There is no other stall or
bypass.

4.3 Replay and unpin
~~~~~~~~~~~~~~~~~~~~

An installed fill takes over the miss entry's wait list and the way becomes
replaying. Each replay operation sends the head of the list to el_tcp and
pins the way, and the one that empties the list makes the way valid. A lookup
hit on a replaying way joins the list. Replay operations are issued ahead of
new lookups.

Each way has a dirty flag in the context store. Every context write granted
to el_tcp, el_disp or el_act sets it. A client writes only while it holds a
pin and before its unpin, so the flag is set before an eviction of the way
can be decided. An install writes the flag: set for a NEW fill, and clear
for a HIT fill or a take-back. The eviction reads the flag with the
victim's context (section 2.3).

The insert writes only the key half of a new flow's slot, so until the
flow's first write-back the context half holds the data of an earlier flow,
and the entry's written bit is clear. The dirty flag of a NEW fill makes
that write-back leave before the flow leaves the chip, even when no client
writes the context, so the flow keeps its state. The written bit makes the
table answer a lookup of an entry that was never written as a lost flow
(section 3.4), so the flow is never found with that data, also after failed
write-backs. The acknowledge is the same whether the write-back passed or
failed.

4.4 Park and unpark
~~~~~~~~~~~~~~~~~~~

PARK makes the way parked. A packet of the flow that el_tcp meets afterwards
is returned to el_fcache and goes to the way's return list, in order. A
lookup of a parked flow joins the wait list. UNPARK takes effect only when
the way's packet pins have drained, so every packet already past the lookup
has reached el_tcp or the return list. The return list is then replayed
before the wait list.

5. Port boundary
----------------

The signals between el_fcache and el_ftbl are listed in the following table.
Widths use the shared names. Every channel is valid/ready except the probe
answer, which el_ftbl always accepts. A lookup is identified by its miss tag
(the miss entry), a write-back by its victim-buffer entry and a delete by its
way, all carried in ``tag``.

===========================  ===  ===============  =========================================
Signal                       Dir  Width            Meaning
===========================  ===  ===============  =========================================
``fc_ftbl_req_valid``        c>t  1                request valid
``fc_ftbl_req_ready``        t>c  1                request accepted
``fc_ftbl_req_kind``         c>t  2                LOOKUP 0, WRITE 1, DELETE 2
``fc_ftbl_req_tag``          c>t  11               miss entry, victim entry or way
``fc_ftbl_req_key``          c>t  ``EL_KEY_W``     canonical key (lookup)
``fc_ftbl_req_bucket1``      c>t  ``EL_BUCKET_W``  first bucket (lookup)
``fc_ftbl_req_bucket2``      c>t  ``EL_BUCKET_W``  second bucket (lookup)
``fc_ftbl_req_fp``           c>t  ``EL_FP_W``      fingerprint (all kinds)
``fc_ftbl_req_create``       c>t  1                SYN or UDP: the lookup may insert
``fc_ftbl_req_slot``         c>t  ``EL_SLOT_W``    slot (write-back, delete)
``fc_ftbl_req_ctx``          c>t  ``EL_CTX_W``     context (write-back)
``ftbl_fc_rsp_valid``        t>c  1                response valid
``ftbl_fc_rsp_ready``        c>t  1                response accepted
``ftbl_fc_rsp_kind``         t>c  2                kind of the answered request
``ftbl_fc_rsp_tag``          t>c  11               tag of the answered request
``ftbl_fc_rsp_status``       t>c  ``EL_LKS_W``     HIT, NEW, FULL or ABSENT (lookup)
``ftbl_fc_rsp_slot``         t>c  ``EL_SLOT_W``    slot (HIT, NEW); for FULL, 1 when a DRAM
                                                   access of the lookup failed and 0 for a
                                                   refusal
``ftbl_fc_rsp_ctx``          t>c  ``EL_CTX_W``     context (HIT), zero for NEW, lost marks for
                                                   a flow whose context was not written
``ftbl_fc_probe_valid``      t>c  1                probe valid
``ftbl_fc_probe_ready``      c>t  1                probe accepted
``ftbl_fc_probe_fp``         t>c  ``EL_FP_W``      fingerprint of the victim
``ftbl_fc_probe_slot``       t>c  ``EL_SLOT_W``    slot of the victim
``fc_ftbl_probe_rvalid``     c>t  1                answer, one per probe, in order
``fc_ftbl_probe_hit``        c>t  1                flow is on chip
``ftbl_fc_age_valid``        t>c  1                AGE_LOAD or HOLD_TMO pseudo-packet valid
                                                   (aged flow, lost flow with held segments,
                                                   or hold load)
``ftbl_fc_age_ready``        c>t  1                pseudo-packet accepted
``ftbl_fc_age_key``          t>c  ``EL_KEY_W``     key read from the slot
``ftbl_fc_age_bucket1``      t>c  ``EL_BUCKET_W``  bucket of the slot
``ftbl_fc_age_bucket2``      t>c  ``EL_BUCKET_W``  other bucket of the flow
``ftbl_fc_age_fp``           t>c  ``EL_FP_W``      fingerprint
``ftbl_fc_age_hold``         t>c  1                HOLD_TMO of a hold load, not AGE_LOAD
``ftbl_fc_age_dir``          t>c  1                direction of the HOLD_TMO
``ftbl_fc_age_aux``          t>c  ``EL_AUX_W``     aux field of the HOLD_TMO
``fc_ftbl_hold_valid``       c>t  1                hold load of a due off-chip timer
``fc_ftbl_hold_ready``       t>c  1                hold load accepted
``fc_ftbl_hold_slot``        c>t  ``EL_SLOT_W``    slot of the flow
``fc_ftbl_hold_dir``         c>t  1                direction of its HOLD_TMO
``fc_ftbl_hold_aux``         c>t  ``EL_AUX_W``     aux field of its HOLD_TMO
===========================  ===  ===============  =========================================

el_fcache accepts every response without waiting for another request, and
answers a probe within a bounded time whatever el_ftbl does.

A FULL answer whose slot field is 1 (``EL_FTQ_FULL_ERROR``) is a lookup
whose signature or slot read or kick-out search read returned an error. An
insert whose writes failed is written again, and one refused after its
last attempt is answered with 0 like any other refusal. Its frame is affected data in the sense of the specification
(section 10.3) and must be dropped without a drop counter, whatever
POLICY.TABLE_FULL_DROP says, and it counts no TABLE_FULL and writes no
TABLE_FULL event. The request kinds, the tag width and the table engine
sizes are in ``el_ftbl_defs.vh``.

el_fcache passes the cause on to el_tcp. A delivery with status FULL carries
it in its flow field (``EL_FCD_CAUSE_LSB``, ``EL_FCD_CAUSE_W`` in
``el_fcache_defs.vh``), 0 (``EL_FTQ_FULL_REFUSED``) for a refusal and 1
(``EL_FTQ_FULL_ERROR``) for a DRAM error, and the rest of the field is zero.
An error, like a refusal, fails only the record whose lookup was sent, as
section 2.2 gives. That record is delivered FULL with the error cause, and
the next record that waits in the entry repeats the lookup with its own
create flag, as the specification requires in section 10.3. A FULL that
el_fcache makes itself for a fingerprint collision on chip is a refusal.
el_tcp drops an error record without a drop counter.

6. Models
---------

6.1 Message model
~~~~~~~~~~~~~~~~~

``model/flow_message.m`` holds el_fcache at the level of messages (a lookup,
a fill or an eviction is one step), el_ftbl with its operations, locks,
kick-out engine and sweep, DRAM that serves the pending accesses of all
operations in any order, and el_tcp and el_rsm as environment. The table
accepts a request of the channel when no earlier request in the channel
needs one of its buckets and none of them is locked, which stands in for
the lock waits of section 3.1. A response or acknowledge that its receiver
does not expect is an error, as is a write-back or delete of a slot that
does not hold the flow. An insert leaves the context of its slot undefined
and its written bit clear, so a read of the context before the first
write-back is an error. One write-back of flow 1 may fail, from the empty
start state only: every attempt of its context write fails, the entry keeps
the flow with the written bit clear, the context becomes undefined and the
acknowledge is the usual one. A lookup that meets the bit clear answers NEW
in place with a zero context, and it is an error unless a write-back of the
flow failed. A kick-out move copies the entry and the slot whole, the
written bit with them. The size is given in the following table.

===========================  ==================================================
Item                         Size
===========================  ==================================================
flows with traffic           2, sharing one bucket
packets                      3 for flow 0, 2 for flow 1
records                      every record SYN or UDP, so that a refusal is
                             FULL
context writes               each packet written by el_tcp, el_disp, el_act
                             or by none; at most one packet of flow 0 is
                             not written
table                        3 buckets of one slot; a third flow fixed in the
                             last bucket fills the pair of flow 1
cache                        1 set of 2 ways, 2 miss entries, 1 victim entry
table operations in flight   2, channels of depth 4
park, close, sweep           one park of flow 0, one close per flow, one
                             sweep step
failed write-backs           one, of flow 1, from the empty start state
start states                 empty table; flow 0 stored in the shared bucket
                             so that inserting flow 1 needs a kick-out
===========================  ==================================================

el_tcp may park, close or reopen a flow at any packet, and el_rsm releases a
parked flow at any time. The resident sweep may evict any idle way at any
time, which stands in for replacement pressure. A write sets the way's dirty
flag, an install writes it as section 4.3 gives (a take-back installs dirty,
section 2.3), and an eviction takes the victim entry with the flag. A clean write-back request is acknowledged on
chip when it reaches the head of the request channel and is never accepted
by the table. The table refuses an insert without a kick-out path (FULL),
and the refused miss entry delivers its head and repeats the lookup for the
next record as section 2.2 gives.

6.2 Pipeline model
~~~~~~~~~~~~~~~~~~

``model/flow_pipeline.m`` is the lookup pipeline of section 4 cycle by cycle:
one set of 2 ways, 2 miss entries with wait lists, 1 victim-buffer entry, the
context store, and operations for lookup, fill, refusal, retry, replay,
delivery of a refused record, unpin, write acknowledge and resident sweep. Each operation carries the state it read in
L1 and writes in L3 the fields it decided in L2. The operation issued in each
cycle is chosen freely among those whose source has work, which covers every
arbiter. Flow 0 sends 3 packets and flow 1 sends 2. The table serves requests
in order and is modelled only as far as the pipeline sees it: it answers HIT,
NEW for a lookup with the create flag of an absent flow, after which the
flow's DRAM context is undefined until its first write-back, and ABSENT
otherwise. One write-back of flow 1 may fail, after which the flow's entry
has the written bit clear and its DRAM context is undefined, and a lookup of
it answers NEW with a zero context. A refusal makes the miss entry refused,
and a deliver operation
sends its head to el_tcp without a flow and repeats the lookup for the next
record. The dirty flag of each way is kept beside the context store. A
write by el_tcp, el_disp or el_act sets it, an install in L3 writes it, and
the eviction in L3 reads it with the victim's context. A clean write-back
request is acknowledged on chip at the head of the request queue. At most one
record, of flow 1, has no create flag, and at most one packet of either flow
is not written.

6.3 Properties and results
~~~~~~~~~~~~~~~~~~~~~~~~~~

Both models check the following properties.

* Ownership: at most one live copy of a context (ways, holding miss entries,
  a writing victim entry, fills in flight); no miss entry for a flow that a
  way holds; in the message model every on-chip owner's slot holds the flow
  in DRAM and a flow has one slot except during a move.
* Data: each written packet increments a counter in the context, and el_tcp
  checks it against the number of updates made so far, so a lost or stale
  update is found at the next packet. The DRAM copy holds the current count
  whenever the flow is off chip, that is, when no way, miss entry, victim
  entry or write-back in flight holds it (the pipeline model also counts its
  requests, responses and fills), unless a write-back of the flow failed
  and its entry has the written bit clear. A dirty flag left clear after a
  write breaks this property at once. A lookup that answers the lost state
  of a flow whose write-backs never failed is an error, and the count of a
  flow found lost starts again from zero.
* Order: el_tcp receives each flow's packets in arrival order, and the flow
  handle of every packet holds the flow.
* Deadlock: every reachable state can reach the drained state (a rumur
  liveness property) and no state is stuck.

The results of ``make model`` are given in the following table (rumur
2025.02.02, gcc -O2 -mcx16, 2 threads on a shared machine at a load average
of 5 to 10 beside simulator builds and tests, so the run times vary with its
load). Both models found no error.

=================  ==========  ============  =========
Model              States      Rules fired   Run time
=================  ==========  ============  =========
``flow_message``   5,047,242   21,470,124    139 s
``flow_pipeline``  5,509,865   24,389,963    239 s
=================  ==========  ============  =========

``make model`` runs both and fails on any error. ``make model-rules`` builds
one variant per rule of section 7 with that rule removed and fails unless
each variant finds a counterexample. Only the variant of rule 2 was run
after the lock waits were added, and only those of rules 13 to 15 after the
written bit was added, and each found the counterexample of section 7. The
others were not run again after the dirty flag, the repeated lookup and the
lock waits were added, and the pipeline model, which does not model the
table's acceptance, was not run again after the lock waits. Neither target
is part of CI.

As a check that the models can fail on the dirty flag, a copy of each model
in which a write by el_act leaves the flag clear was run by hand. Both
copies fail. The message model breaks the invariant that the DRAM copy is
current after 10 steps: flow 0 is installed from a HIT, el_act writes the
context of its packet, the clean way is evicted, and the on-chip acknowledge
frees the victim entry while DRAM holds the old count (14,660 states). The
pipeline model ends drained with the DRAM copy one update behind: a way
written by el_act is evicted by the resident sweep and its write-back is
acknowledged on chip (342,039 states).

6.4 What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The message model has one slot per bucket and one kick-out move, so paths of
several moves and the skip of locked path buckets are argued in section 3.2
and not checked. Held segments, AGE_LOAD and hold-load pseudo-packets and
fingerprint collisions are not modelled; both pseudo-packets are lookups
without insert, which the models have. The load of a lost flow with held
segments and the freeing of its segment list are therefore checked only by
the unit tests (el_ftbl, el_tcp and el_rsm). A failed write-back is one
step: its four attempts, the failing entry writes that leave the slot in
the lost-slot table and the double faults of el_ftbl (section 3.4) are not
modelled. The pipeline model has one set, so forwarding is
checked only between operations of one set, and park, close, probes and the
table's hazards are left to the message model. Neither model has more than
three packets per flow, AXI error responses other than the failed
write-back, or reset.

Both models were cut to keep their runs near five minutes. The failed
write-back is one only, of the first write-back of flow 1: in the message
model from the empty start state, in runs in which every packet is written
and flow 1 is never closed, and in the pipeline model in runs without the
record that lacks the create flag and without the unwritten packet. In the
message model every record has the create flag, so that its refusals are FULL, flow 1 is
never parked, and at most one packet of flow 0 is not written. A refused
record followed by a SYN is therefore checked in the pipeline model only,
and the table's ABSENT answer under its locks is not checked. A run of the
message model in which one record of flow 1 may lack the create flag found
no error in 7,433,390 states but took 552 s, over the limit. The message
model has one victim entry, so two write-backs of one flow are never
outstanding at once. The case in which a clean victim's on-chip acknowledge
passes the table's acknowledge of an earlier write-back of the same flow (a
take-back evicted again clean into a second victim entry) rests on the
argument of section 2.3: a lookup of the flow still meets the drained entry
and is served after that write-back. The pipeline model refuses only with
ABSENT, which is the same event for the pipeline as FULL.

7. Decisions and counterexamples
--------------------------------

The decisions below were made while writing the models. Each row gives the
counterexample that rumur found with the rule removed, and the directed test
that repeats it, a make target of the el_ftbl testbench (``test-ftbl-*``) or
of the el_fcache testbench (``test-fcache-*``).

==  ==========================================  ==========================================  ========================================
#   Rule                                        Counterexample without it                   Directed test
==  ==========================================  ==========================================  ========================================
1   Locks are held until the last write         A closed flow's delete releases its lock    ``test-ftbl-delete-then-lookup``
    response                                    early; a SYN's lookup reads the slot
                                                before the delete lands and finds the dead
                                                flow
2   Requests that share a bucket are served in  A lookup of a closed flow passes the        ``test-ftbl-writeback-delete-order``
    arrival order                               earlier requests of the flow in the
                                                channel and reads the slot before its
                                                context is written (19 steps, read of the
                                                undefined DRAM context)
3   The probe counts miss entries of any state  The sweep deletes a flow whose NEW answer   ``test-ftbl-sweep``
                                                is on its way to the cache
4   The sweep probes before it deletes          The sweep deletes a cached flow; its later  ``test-ftbl-sweep``
                                                write-back lands in a free slot
5   The kick-out engine probes each victim      The engine moves a flow whose fill is held  ``test-ftbl-kick-cached-victim``
                                                in a miss entry; the cache owns a slot
                                                that now belongs to the new flow
6   UNPARK waits until the packet pins drain    A packet still on its way to el_tcp is      ``test-fcache-unpark_in_flight``
                                                overtaken by the replayed wait list
7   Returned packets go to a return list        A returned packet is queued behind a        ``test-fcache-park_return_order``
    replayed first                              newer packet that looked the flow up while
                                                it was parked
8   L3 writes are forwarded to L1               A lookup read in the cycle of a fill's      ``test-fcache-fill_lookup_same_cycle``
                                                write misses the installed way and
                                                allocates a second miss entry
9   L3 writes are forwarded to L2               A lookup or fill right behind a fill        ``test-fcache-fill_lookup_back_to_back``
                                                decides on the state before it and finds
                                                a miss entry that has moved on
10  The way stays replaying until the wait      A lookup hit overtakes the packets still    ``test-fcache-hit_during_replay``
    list is empty                               in the wait list
11  Lookups enter L1 only with a free miss      Two lookups in flight find one free miss    ``test-fcache-miss_entries_exhausted``
    entry credit                                entry (run with one miss entry)
12  A granted write of any client sets the      Found while the model was written: an       ``test-fcache-evict_after_update``,
    dirty flag                                  update by el_tcp left the way clean, and    ``test-fcache-clean_evict``
                                                its eviction dropped the update. With a
                                                write of el_act not setting the flag, the
                                                way is evicted clean, its write-back is
                                                acknowledged on chip and DRAM keeps the
                                                old context
13  A NEW fill installs dirty                   A new flow that no client writes is         ``test-fcache-unwritten_new``
                                                evicted clean and acknowledged on chip,
                                                and its entry says that its context was
                                                never written although no write failed,
                                                so its state would be lost (message model,
                                                12 steps; pipeline model, 34 steps)
14  A lookup never answers the context half of  A new flow's first write-back fails, and    ``test-ftbl-writeback-retry``,
    an entry whose written bit is clear         the next lookup of the flow reads the       ``test-ftbl-writeback-lost``
                                                context half that the insert left to an
                                                earlier flow (message model, 17 steps;
                                                pipeline model, 44 steps)
15  A failed write-back keeps the flow's entry  A write-back fails and clears the entry     ``test-ftbl-writeback-takeback``
    with the written bit clear                  while its victim entry still owns the
                                                context, which a lookup can take back
                                                into a way whose slot the table has freed
                                                (message model, 12 steps)
==  ==========================================  ==========================================  ========================================

Two choices turned out not to be needed for correctness. Taking a context
back from the victim buffer saves a DRAM round trip but is safe to omit,
because a lookup behind the write-back is served after it. Answering NEW
before the insert's writes complete would also be safe under the locks, but
NEW is sent after them so that every on-chip owner's slot holds the flow.
