.. ============================================================================
.. fcache.rst : flow-context cache
.. ============================================================================

Flow-context cache (el_fcache)
==============================

1. Design
---------

el_fcache holds the 64-byte context, the canonical key and the DRAM slot of
2,048 flows in 512 sets of 4 ways. The set of a flow is ``fp[8:0]``, as the
flow-context ownership protocol states, so a probe from el_ftbl names one
set. It looks every packet up in arrival order, hands it to el_tcp with its
flow handle ``{set, way}`` and the current context, and lets packets of
other flows pass a miss. It implements the protocol of the flow-context
ownership specification. Section 11 lists where it differs.

The unit is built from the blocks listed in the following table.

=====================  ===================================================
Block                  Function
=====================  ===================================================
``el_fcache_issue``    Operation sources and issue priority
``el_fcache_credit``   Issue credits, replay and retry picks
``el_fcache_pipe``     Three-stage pipeline over tags, keys and wait lists
``el_fcache_tags``     Tag and key RAMs, invalidation, forwarded views and
                       way compares
``el_fcache_keys``     Miss-entry and victim key RAMs and their L2 compares
``el_fcache_search``   L2 search of ways, owners, victims and nodes
``el_fcache_l2``       L2 stage: search, owner targets, write record
                       register
``el_fcache_decide``   L2 decision
``el_fcache_records``  Wait-list records, L3 table requests and commands
``el_fcache_own``      Miss and park entries, victim buffer, list nodes
``el_fcache_ctx``      Context store in 4 banks, fill and victim data,
                       delivery queue toward el_tcp
``el_fcache_sweep``    Resident sweep and timer pseudo-packets
``el_fcache_hold``     Off-chip hold timers, their scan and hold loads
``el_fcache``          Table request and response queues, wiring
=====================  ===================================================

The storage is listed in the following table. Every indexed array above 2
Kbit is an ``el_ram_sp`` or ``el_ram_1r1w``. The owner entries are flops
(section 4.2), as the flop-array list of the architecture gives.

=====================  ===========================  ========================
Array                  Size                         Wrapper
=====================  ===========================  ========================
Tag set words          512 x 360 bits               ``el_ram_1r1w``
Keys, one per way      4 x 512 x 297 bits           ``el_ram_1r1w``
Context banks          4 x 512 x 512 bits           ``el_ram_sp``
Miss-entry keys        32 x 343 bits                ``el_ram_1r1w``
Fill data              32 x 512 bits                ``el_ram_1r1w``
Victim keys and slots  24 x 322 bits                ``el_ram_1r1w``
Victim data            24 x 512 bits                ``el_ram_1r1w``
Wait-list records      128 x 167 bits               ``el_ram_1r1w``
Hold timers            2,048 x 67 bits              ``el_ram_1r1w``
Off-chip timers        8 x 4,096 x 95 bits          ``el_ram_1r1w``
Free off-chip timers   8,192 x 60 bits              ``el_fifo_sram``
Timer index per way    2,048 x 15 bits              ``el_ram_1r1w``
Table request queue    72 x 430 bits                ``el_fifo_sram``
Table response queue   4 x 40 bits                  ``el_fifo`` (flops)
=====================  ===========================  ========================

The off-chip timers add 3,550 Kbit of RAM to the unit, three and a half
times the context banks, because every flow that holds a block of the
reassembly store may be off chip (section 9.2). The timer index, dirty bit
and decision bit of each victim entry are flops (24 x 17 bits).

The sizes and widths are parameters of el_fcache and of every block that
uses them, passed down by name. Their defaults come from ``el_defs.vh`` and
``el_fcache_defs.vh`` and give the unit described here. Only the formal
harness sets other values (Formal Proofs, section 2). The parameters are
listed in the following table.

=============  =======================  ==========================================
Parameter      Default                  Meaning
=============  =======================  ==========================================
``MISSES``     ``EL_FC_MISSES`` (32)    Miss entries
``PARKS``      ``EL_FC_PARKS`` (30)     Park entries
``OWNERS``     ``EL_FC_OWNERS`` (62)    Miss and park entries together
``VICTIMS``    ``EL_FC_VICTIMS`` (24)   Victim entries
``NODES``      ``EL_FC_NODES`` (128)    Wait-list nodes
``DELETES``    ``EL_FC_DELETES`` (16)   Deletes outstanding at most
``WAYS``       ``EL_FC_WAYS`` (4)       Ways per set, at most 4
``SET_W``      ``EL_CACHE_SET_W`` (9)   Set index width, at least 2
``FP_W``       ``EL_FP_W`` (48)         Fingerprint width
``SLOT_W``     ``EL_SLOT_W`` (25)       DRAM slot width
``KEY_W``      ``EL_KEY_W``             Canonical key width
``BUCKET_W``   ``EL_BUCKET_W`` (23)     Bucket width
``OWNER_W``    ``EL_FC_OWNER_W`` (6)    Owner index width
``MISS_W``     ``EL_FC_MISS_W`` (5)     Miss entry index width
``VICTIM_W``   ``EL_FC_VICTIM_W`` (5)   Victim entry index width
``NODE_W``     ``EL_FC_NODE_W`` (7)     Node index width
``COUNT_W``    ``EL_FC_COUNT_W`` (8)    List length width
``WAY_W``      ``EL_FC_WAY_W`` (2)      Way index width
``FLOW_W``     ``SET_W + WAY_W``        Flow handle width
``HOLDS``      ``EL_FC_HOLDS`` (32768)  Off-chip timers
``HOLD_W``     ``EL_FC_HOLD_W`` (15)    Off-chip timer index width, at most 15
=============  =======================  ==========================================

The free-entry, park and delete count widths are derived from the sizes.
The fields of the tag way word, the operation, command, timer, table
request and response records that follow a narrowed field move down by the
width difference, which is zero at the defaults. The context store keeps
four banks selected by the low set bits, so ``SET_W`` must be at least 2, and
the 2-bit recency rank limits ``WAYS`` to 4.

2. Ports
--------

The ports toward the other units are those of the ``u_fcache`` instance of
``el_top`` and are described in the interface notes. The ports toward
el_ftbl follow the port boundary of the flow-context ownership
specification, with the ``fc_ftbl_`` and ``ftbl_fc_`` wire prefixes shortened
to ``ftbl_`` on the el_fcache side. They are listed in the following table.

=================================  ===  ================================================
Port                               Dir  Meaning
=================================  ===  ================================================
``ftbl_req_valid/ready``           out  Request channel (lookup, write-back, delete)
``ftbl_req_kind``, ``_tag``        out  Kind and tag (miss entry, victim entry, handle)
``ftbl_req_key``, ``_bucket1``     out  Lookup key and buckets
``ftbl_req_bucket2``, ``_fp``      out  Second bucket and fingerprint
``ftbl_req_create``                out  First packet is a SYN or UDP
``ftbl_req_slot``, ``_ctx``        out  Slot and context of a write-back or delete
``ftbl_rsp_valid/ready``           in   Response channel
``ftbl_rsp_kind``, ``_tag``        in   Kind and tag of the answered request
``ftbl_rsp_status``                in   HIT, NEW, FULL or ABSENT
``ftbl_rsp_slot``, ``_ctx``        in   Slot and context of a HIT or NEW
``ftbl_probe_valid/ready``         in   Probe of a fingerprint and slot
``ftbl_probe_fp``, ``_slot``       in   Probed flow
``ftbl_probe_rvalid``, ``_hit``    out  Answer, one per probe, in order
``ftbl_age_valid/ready``           in   AGE_LOAD or hold-load pseudo-packet
``ftbl_age_key``, ``_bucket1``     in   Key and bucket of the loaded flow
``ftbl_age_bucket2``, ``_fp``      in   Other bucket and fingerprint
``ftbl_age_hold``                  in   HOLD_TMO of an off-chip timer, not AGE_LOAD
``ftbl_age_dir``, ``_aux``         in   Direction and aux field of the HOLD_TMO
``ftbl_hold_valid/ready``          out  Hold load of a due off-chip timer
``ftbl_hold_slot``                 out  Slot of the flow
``ftbl_hold_dir``, ``_aux``        out  Direction and aux field of its HOLD_TMO
``rsm_hold_waiting``               in   A HOLD or compare waits for engine 0 of el_rsm
``tcp_holds_queued``               in   el_tcp queues a HOLD or compare for el_rsm
=================================  ===  ================================================

3. Lookup pipeline
------------------

3.1 Stages
~~~~~~~~~~

One operation is issued per cycle into L1. L1 reads the tag set word, the
four keys of the set, the key of the miss entry whose fingerprint matches
and the key and slot of the writing victim entry whose fingerprint matches.
L2 decides from these with forwarding and registers every write.
L3 writes the tag and key RAMs, the miss, park and victim entries and the
list nodes, and pushes at most one context command and one table request.
L2 registers only the source and the narrow fields of a table request and
the command without its packet record, and L3 completes both from the
operation, the wait list and the write record.
The L3 write is forwarded to the operation in L1 (registered and applied in
L2) and to the operation in L2, as the protocol requires. Miss, park and
victim entry states and fingerprints are flops and are read in L2 through
the L3 write of the same cycle. The miss-entry and victim keys read in L1
are replaced in L2 by an L3 write of this or the last cycle to the same
entry. Every key and fingerprint that L2 compares is compared in each of
its sources (RAM read, last L3 write, current L3 write) before the
forwarding select, and the set match of L2 against L3 is registered a
cycle early, so the wide selects stay out of the compare paths. The
pipeline takes one packet lookup per cycle at best and never searches a
RAM.

3.2 Operations and priority
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Operations are issued in the priority order of the following table. Ports
other than el_fkey are accepted only in the cycle in which their operation
is issued, so the order of acceptance on the pin and park ports is the
order of the pipeline. ``fkey_ready`` is instead driven from a flop, so
that it does not wait for the credits and the issue pick. A lookup that is
accepted in a cycle in which it cannot be issued waits in a holding
register with the lowest priority, and the port stays closed until it
issues. Every reason to hold it (an operation of higher priority, a full
command queue, no free miss entry or list node) keeps the unit busy, so
``idle`` is low while a lookup is held, as the checker asserts. The holding
register costs no issue cycle. The held lookup issues in the cycle in which
the port is closed, and the next lookup can be accepted and issued in the
cycle after.

==  ===================  ==================================================
#   Source               Operation
==  ===================  ==================================================
1   Table responses      Fill (HIT, NEW), refusal (FULL, ABSENT), write and
                         delete acknowledges
2   Replay               Head of a wait list that may be replayed
3   Retry                Held fill whose set has changed since
4   el_rsm records       Re-injected records on a pinned handle
5   Operation ports      el_tcp, el_disp, el_rsm, el_pbuf, round robin
6   Timers               Pseudo-packets from the resident sweep
7   Probes               el_ftbl probe
8   Sweep step           Next entry of the resident sweep
9   Hold load            HOLD_TMO lookup without insert (section 9.2)
10  AGE_LOAD             Lookup without insert
11  el_fkey              Packet lookup
==  ===================  ==================================================

A lookup is issued only while the free miss entries outnumber the lookups
in L1 to L3 and the free list nodes outnumber the lookups and timers in L1
to L3. An el_fkey lookup is also held back while a HOLD or a compare waits
for engine 0 of el_rsm, in its window or in the command queue of el_tcp
(``rsm_hold_waiting``, ``tcp_holds_queued``, registered). Packets can make
holds faster than engine 0 stores them, and their commands would then fill
both queues and hold back the commands of the timeouts, whose skips the
other engines of el_rsm run. A PARK is issued only while a park entry is
free for it. Any
operation that can push a context command is issued only while the command
queue has room for every operation in L1 to L3 and its output register. A
sweep step needs the same room in the queue of sweep reads (section 6)
instead. A
record from el_rsm is issued only while the queue of el_rsm records has room
for it and for the el_rsm records in L1 to L3 and the output register, and
never waits for the command queue.

4. Ways, miss entries and wait lists
------------------------------------

4.1 Way states
~~~~~~~~~~~~~~

A way holds valid, parked, closing, deleting and attached bits, the index
of its list owner, ``fp[47:9]``, the slot and a 12-bit pin count. The set
word adds a 2-bit recency rank per way. A lookup hits a way when the way is
valid, not deleting, and both the fingerprint and the full key match. A hit
on a parked or attached way joins the owner's wait list, otherwise it pins
the way and the packet is delivered with status HIT. A replacement takes an
invalid way first, else the least recent way that is valid, unpinned, not
parked, closing, deleting or attached, and only while a victim entry is
free.

4.2 Owners
~~~~~~~~~~

The 32 miss entries and 30 park entries own the wait lists. Their states are
listed in the following table.

=========  ===================================================================
State      Meaning
=========  ===================================================================
free       no flow
wait       lookup at the table, packets wait in order
held       fill data in the fill RAM, no way of the set can be replaced
replay     installed, attached to its way, the list drains by replays
parked     attached to a parked way, lookups join the list
noflow     refused (FULL or ABSENT); the head of the list leaves without a
           flow
=========  ===================================================================

A refusal answers the record whose lookup was sent, and that record is
delivered with the refusal. When records wait behind it, the replay that
delivers it returns the entry to wait and sends a new lookup for the next
record, with that record's create flag (kept per list node) and the key and
buckets kept in the miss-entry key RAM. Every record of a refused flow
therefore has its own lookup, as the specification's table-full and
untracked policies require: a SYN behind a refused record inserts the flow.

A FULL answer with 1 (``EL_FTQ_FULL_ERROR``) in its slot field reports a
failed DRAM access instead of a full table. It is handled as a refusal. The
record whose lookup it answers is delivered FULL with the error cause, and
the next record of the list repeats the lookup with its own create flag, so
a SYN-ACK behind a failed SYN can insert the flow. The refused entry keeps
the cause in the low bit of its slot field until that replay.

A miss entry stays attached to its way until its list is empty, and the way
is replaying while it is attached and not parked. A lookup of the flow in
that time joins the list, so a newer packet never passes the waiting ones.
The first record replayed after a NEW fill carries status NEW. PARK
attaches a park entry, or turns the attached miss entry into a parked one.
UNPARK replays a non-empty list and frees an empty one.

4.3 Lists
~~~~~~~~~

Waiting records are kept in a pool of 128 nodes, a record RAM and a
next-pointer array. A push writes the record in L3 and links the old tail.
It writes only the head, tail and count of the owner, and L2 selects these
from the owners of the four ways and the matching miss entry once the key
compares are known, so the other owner fields never wait for them.
A replay reads the head record in L2 and delivers it from L3. An owner has
one replay or retry in flight at a time. Its head therefore stays the same
from issue to L2, and the node after the head is looked up while the
replay is in L1. A link or push of the next cycle is applied in L2, and the
checker asserts that the head is unchanged.

5. Victim buffer
----------------

5.1 Sizing
~~~~~~~~~~

At the line rate a minimum frame arrives every 8 cycles, and in the worst
case each one is a new flow whose install replaces a written way. A victim
entry is held from the install decision until the acknowledge of its
write-back has passed L3. The following table gives an estimate of the
parts of that time for the DRAM latency of the requirements.

===========================================================  ==========
Step                                                         Cycles
===========================================================  ==========
Install decision to the bank read into the victim RAM        5 to 20
Request queue behind the lookups queued ahead, send          2 to 10
el_ftbl bucket locks and write-channel arbitration, 2 beats  10 to 20
DRAM write response                                          60
el_ftbl response, response queue, acknowledge through L3     10 to 20
Total                                                        about 140
===========================================================  ==========

One eviction every 8 cycles therefore keeps about 140 / 8 = 18 entries
busy. Most of that time the write-back is held by el_ftbl, which has 64
operation slots for lookups, write-backs and deletes together (el_ftbl
section 1). A write-back writes the context half and its signature entry
back to back and is acknowledged after one DRAM latency and the write
queueing, so at one eviction every 8 cycles el_ftbl holds about 8 of them
(el_ftbl section 7). The steps outside el_ftbl take about 40 cycles, 5 more
entries at one eviction every 8 cycles. The buffer has 24 entries, and the
line-rate tests over el_ftbl keep 10.6 to 11.3 of them busy on average. When more installs evict at once
after a burst of fills, the fill waits held in its miss entry until an
acknowledge frees a victim entry.

``make test-fcache-line_rate`` (section 12.1) keeps 8.00 cycles per new
flow with 24 entries, and with 20. With 16 entries it needs 9.73 cycles
and fails. Four entries sustain only one eviction every 35 cycles.

5.2 Entries
~~~~~~~~~~~

A replaced way goes to one of 24 victim entries. The entry state, the
lent bit, the data-ready bit and the 48-bit fingerprint are flops (52 bits
per entry), because lookups and probes search them. The key and slot are
written into the victim key RAM in L3, and the context is read from the
bank into the victim RAM before the install overwrites the bank word. A
lookup compares the fingerprints of the writing entries in L1 and reads the
key and slot of the matching entry, and L2 compares the key. The write-back
request is queued in L3, in pipeline order with the lookups and deletes,
and leaves once its context is in the victim RAM.

A dirty flag per way (2,048 flops, one 512-bit array per bank) is set by
every write granted to el_tcp, el_disp or el_act and written by every
install: set for a NEW fill, whose DRAM slot holds no context yet because
the insert writes only the key half, set for a take-back, and clear for a
HIT fill. The evict half of an install reads the flag
with the bank word, and it travels to the request queue with the victim's
data-ready event, which waits for the victim's off-chip timer decision
(section 9.2) and sets the flag as well for a victim given a new timer. A clean write-back request at the head of the queue is not
sent: its acknowledge enters the response queue in place of the table's, in
queue order, and frees the victim entry as a table acknowledge would. A
client writes only while it holds a pin and before its unpin, so the flag is
set before any eviction of the way can be decided. The write-back of a
take-back's victim entry, queued ahead of every later request of the flow,
carries the same context, and the take-back is still installed dirty, so its
next eviction writes the context again. A
lookup whose key matches a writing entry takes the context back: it
allocates a held miss entry, copies the victim data into the fill RAM and
marks the entry drained. An entry is reused after its write acknowledge and
after the copy.

6. Context store
----------------

The context store has 4 single-port banks selected by ``set[1:0]``, each
512 words of 512 bits, with a round-robin arbiter among the el_tcp, el_disp
and el_act ports and the head of the internal command queue. A write is a
read followed by a write of the merged word in the next cycle, and the bank
grants nothing in that cycle. el_act's drop records and el_tcp's writes of
the EPOCH byte and of DROPSEQ are merged by the rules of the el_act unit
document, section 4, and queued deliveries take the bytes as merged. A
drop record, and an el_tcp write that carries DROPSEQ bytes, compares its
sequence numbers with the stored DROPSEQ words in a hold cycle between the
read and the write half, so that the earliest mark of each direction stays,
and its bank grants nothing in either cycle. A port is ready only in the cycle its request
is granted, so a write accepted on any port is in the bank before any read
or delivery that is granted after it. el_disp reads return one cycle after
their grant, in request order. A granted write also sets the way's dirty
flag (section 5).

The internal commands are handled in order: deliveries (a bank read into a
two-entry queue toward el_tcp), installs (fill or copied data written with
the slot field set and the off-chip timer index cleared, after the victim's
context is read when a way is replaced) and take-back copies. Sweep reads
wait in a queue of six entries of their own (``EL_FC_SWEEPQ``), which the
internal requester serves after the el_rsm records and before the command
queue, so that they pass deliveries that wait for el_tcp and the resident
sweep keeps its pace while el_tcp holds packet records back. A sweep read
never passes an install or take-back copy queued ahead of it, because those
change the context and the off-chip timer index of a way: each entry counts
the ones still ahead of it and is read only when none is.
A take-back copy, or an install from a victim entry, waits until the
victim's off-chip timer is decided, at most 8 cycles after its eviction. Every install names its handle
on ``install_valid`` and ``install_flow`` one cycle after its write half is
granted, ahead of any delivery of the new flow, and el_act and el_pbuf clear
the block state they keep for that handle. A refused record is delivered
without a bank access and with a zero context. The flow field of a FULL
record holds its cause (``EL_FCD_CAUSE_LSB`` and ``EL_FCD_CAUSE_W`` in
``el_fcache_defs.vh``), 0 (``EL_FTQ_FULL_REFUSED``) for a refusal by the
table or a fingerprint collision on chip and 1 (``EL_FTQ_FULL_ERROR``) for a
failed DRAM access, and that of an ABSENT record is zero. The pipeline
writes the cause into the delivery command, and the context store passes
it on.

Deliveries of re-injected, refused and compare records from el_rsm leave the
pipeline into a queue of four entries of their own, and after their bank
read into a second two-entry delivery queue with its own port toward el_tcp
(``tcp_rsm_*``). The internal requester serves this queue ahead of the
command queue. el_tcp can then take el_rsm's records while it holds packet
records back, which breaks the wait between el_rsm, el_fcache and el_tcp
(el_tcp section, 5.5). A delivery can therefore wait long in its queue, and
every client write granted to the bank word of a queued tracked delivery is
merged into its copy, so el_tcp takes the context the bank holds at that
time.

7. Pins, park and close
-----------------------

Delivery, re-injection and timer records take a pin when they are decided.
PIN and UNPIN from any port, and every el_pbuf release, change the count by
one. A closing way whose pins have drained, with no list attached and not
parked, issues its delete and becomes deleting. At most 16 deletes are
outstanding; a way that drains while 16 are outstanding is deleted at its
next operation or sweep visit. The delete acknowledge frees the way. AGE
closes the way like CLOSE and also marks it aged, and its delete request
carries the mark in the create bit, so that the table counts FLOW_AGED for
it. REOPEN clears closing and the aged mark.

8. Table requests and responses
-------------------------------

Lookups, write-backs and deletes are queued in L3 and sent in that order.
Each outstanding request holds a miss entry, a victim entry or a delete
count, so at most 32 + 24 + 16 = 72 requests are outstanding. el_ftbl
holds at most 36 of them, two in its request queue, 32 in its operation
slots and two in its response queue, and it holds fewer while the head of
its queue waits for a locked bucket. The request queue therefore has 72
entries, so it takes every request without a credit check in the issue
stage, and the checker asserts that it never overflows.

The response queue has 4 entries. Responses have the first issue
priority, so an answer leaves the queue in the cycle after it arrives
unless it is a lookup answer and the command queue is full. While the
queue is full, el_ftbl keeps its answers in its response queue and its
operation slots, which hold every request it has accepted, so a deeper
queue would only hold answers that el_ftbl can already hold. el_ftbl
answers at most one operation every three cycles (el_ftbl section 7) and
the pipeline takes one every cycle, so the queue fills only while the
command queue is full. The checker asserts that an
answer is refused only while the queue is full or its input is lent, and
that an answer waits in the queue only for room in the command queue.

The send register takes the next request in
the cycle in which its own is accepted, so a lookup or delete leaves every
cycle and a write-back, whose context is read from the victim RAM first,
every second cycle. A new flow that evicts a written way uses the request
channel for 3 cycles. A response is accepted as it arrives, except in
the cycle in which a take-back copy uses the fill RAM write port or a clean
victim's acknowledge enters the response queue, and a fill's context is
written into the fill RAM at that time.

9. Resident sweep
-----------------

9.1 Pace
~~~~~~~~

The sweep visits the 2,048 entries in turn, and its steps take the eighth
issue priority (section 3.2). A step is due every 8 cycles
(``EL_FC_HOLD_PACE`` of 6 wait cycles, plus two, in ``el_fcache_defs.vh``).
A SWEEP_RATE of 1 to 5 shortens this to SWEEP_RATE + 2 cycles, and any other
value, 0 included, leaves it at 8. A credit counts the cycles of the pace
less the steps taken, up to 32 cycles (``EL_FC_SWEEP_CATCHUP``), so steps
that waited to issue are made up by the next ones, offered two cycles
apart, and a pass takes 16,384 cycles as long as the steps wait for no more
than four steps' worth of cycles at a time. A quiesce holds the credit. A step
waits to issue only while operations of higher priority take every cycle or
the queue of sweep reads is full, which it is only while an install or
take-back copy ahead of its reads waits. The deliveries that el_tcp holds
back do not hold the sweep.

9.2 Timers
~~~~~~~~~~

A valid way that is not closing or deleting has its context read, and a
hold timer per entry, kept in a RAM, records the direction and lowest held
sequence with the time it was first seen. While SWEEP_RATE is not 0, an
IDLE_TMO pseudo-packet is emitted when ``now`` minus the last-seen field
reaches IDLE_TIMEOUT. Otherwise a HOLD_TMO pseudo-packet, with the
direction, the lowest held sequence and the held count in its aux field, is
emitted when the same lowest held segment has been seen for HOLD_TIMEOUT
ticks, and the timer restarts with a mark that its timeout was raised. The
pseudo-packet enters the pipeline with the fingerprint of the swept way and
is dropped if the way now holds another flow, joins the wait list of a
parked or replaying way, or is delivered with a pin.

A hold timer starts at the first visit after its segment became the lowest
held one, so a HOLD_TMO is never early. It is emitted at most two passes and
one tick after it falls due, one pass for the start and one for the visit
that finds it due, which is 32,768 cycles and one tick when the steps keep
their pace. A step that finds a timeout due while the two entries of the
timer queue are full emits nothing and leaves the timer as it was, so the
timeout is found again one pass later.

The hold timer of an entry is read with its context, registered, compared,
and written back from a register three cycles after its read, so that the
age compares do not drive the write data of the 16 macro rows. No sweep
read can meet that write, because every step reads the next of the 2,048
entries, and ``el_fcache_chk`` asserts it.

A flow evicted while it holds segments keeps its timer off chip, in a table
of 32,768 entries, one for each block of the largest reassembly store. An
entry holds a valid bit, the flow's DRAM slot, and the direction, lowest
held sequence, held count and start time of the pseudo-packet (95 bits).
Eight entries form a word, and each of the eight lanes of a word is kept in
a RAM of 4,096 entries of its own, so that a scan step reads eight entries
and a decision writes one entry without the others.
A flow has at most one entry. Its index is kept in seven bits above the
slot field, the top five bits of the generation byte, the top two of the
action byte and the top flag bit of the context (``EL_FC_STAMP_*`` in
``el_fcache_defs.vh``), which no client uses:
every write-back and take-back carries the index of the flow's entry, or
zero, and every install clears these bits and keeps the index in a RAM per
way. An index is the flow's own while its entry is valid and names the
flow's slot, so an index that a flow brings from an earlier slot or from a
freed entry is never taken for its own.

When the evict half of an install reads the victim's context, the sweep
pipeline also reads the way's hold timer and checks the context as for a
step, and the timer RAM reads the way's index. A context that is valid, not
closing and holds segments in either direction has its own entry updated in
place, or, without one, is given a free entry, and the write-back of such a
victim is sent even if it is clean, so that the table keeps the new index.
A victim that holds nothing frees its own entry. A sweep step reads the
way's index with its context in the same cycle of the context port, and a
swept way that holds nothing frees its own entry in the same way, so the
entry of a flow that returns to the cache and ends its hold there is freed
within one resident pass. The start written is that
of the hold timer when the hold timer watches the same segment, ``now``
minus HOLD_TIMEOUT when that timer's timeout was already raised (the
pseudo-packet may have met the new flow), and ``now`` otherwise. An entry
updated in place that watches the same segment keeps the earlier of its own
start and that one, because the hold timer restarts when the flow returns to
the cache. No start is later than the resident timer would have reached the
same point, and none is before the segment became the lowest held one. The
decision takes three cycles after the sweep's check, and the victim's
write-back and any take-back wait for it. Freed entries are taken before
unused ones. The free list packs four indices to a RAM word, written when
four freed indices have collected. An index is taken from the word last
read from the RAM, or from those collected while that word is used up, so
every freed index can be taken at once. A holding victim that finds no
entry free keeps no off-chip timer, and its hold timeout applies once it
returns to the cache (Known issues).

The entries are read by a pipeline of three stages: a read of the word
that holds the entry, a register of the word, and a decision that writes
one entry. The two writes issued since a read are forwarded to it, so an
eviction and a scan step of the same entry see each other's effect. A
record, which is an eviction or a sweep step of a way that holds nothing,
enters in the cycle of the sweep's check. A scan step enters in any other
cycle while an entry is valid, ``quiesce`` is low and the queue of hold
loads has room for it and the scan steps in flight. The scan covers the words that hold an entry below the
count of entries ever taken, so at most 4,096. The lowest entry of the word
that is due (``now`` minus its start at least HOLD_TIMEOUT) leaves the
table, and its slot, direction and aux field enter a queue of four hold
loads toward el_ftbl. An entry that an eviction made or updated is not due
until el_ftbl has acknowledged that victim's write-back, because the hold
load reads the held bit that the write-back sets: one that falls due
earlier, or at once after a raised timeout, leaves at a later pass. The
entry of each victim waiting for its acknowledge is kept in a register per
victim entry. While another entry of the word is due, the scan
reads the word again. el_ftbl reads the slot's
signature block and key and, if the entry is still valid and held, sends the
flow back on the AGE_LOAD port with ``ftbl_age_hold`` set (el_ftbl unit
document, section 5). The pseudo-packet is issued at priority 9 (section
3.2) as a lookup with the HOLD_TMO record and no create. The lookup hits the
flow if it is on chip, and otherwise misses and fills from el_ftbl like any
lookup, and the record is delivered to el_tcp as HOLD_TMO. el_tcp ignores
any HOLD_TMO whose segment is no longer the lowest held one.

A hold timeout of a flow evicted while it holds segments is acted on within
one resident pass for its start, one scan pass, and the hold load. A scan
pass reads at most 4,096 words. It is longer by a cycle for each record
met, by a cycle for each cycle the queue of hold loads is full, and by at
most three cycles for each further due entry of a word. An eviction takes
two cycles of the context port and the sweep steps at most one in three, so
records take at most four cycles in six, a scan pass without due entries
takes at most 12,288 cycles, and the timeout comes within 32,768 cycles and
one tick of falling due as long as the hold loads ahead of it leave el_ftbl
in time. el_ftbl runs up to eight hold loads at once, each a block read and
a key read under the lock of the slot's bucket (el_ftbl unit document,
section 5), so the loads keep up with timeouts that fall due much faster
than holds can be stored (section 12.3).

No wait on the table can last, and every way is a candidate for eviction
whatever it holds. The decision of an eviction record waits for nothing, a
due entry leaves the table before its hold load waits, and the hold-load
pseudo-packet waits only for a miss entry and a list node, which fills and
replays return. The flow-context ownership protocol is unchanged, because
the hold load reaches the pipeline as an ordinary lookup without insert,
like an AGE_LOAD.

9.3 Quiesce
~~~~~~~~~~~

While the ``quiesce`` input is high the sweep offers no new step. A step
already offered still issues, and its read, compare and timer record
complete. The cursor and the wait count are kept, and the sweep continues
with the next entry when ``quiesce`` falls, so a timeout that fell due
meanwhile is emitted at the first visit. ``el_top`` drives ``quiesce`` high
while ingress is closed, that is before READY and while CTRL.QUIESCE is set.

10. Counters, idle and reset
----------------------------

``cnt_inc[0]`` (CACHE_HIT) counts lookups that find their way,
``cnt_inc[1]`` (CACHE_MISS) all other lookups, and ``cnt_inc[2]``
(CACHE_EVICT) installs that replace a valid way. ``idle`` is high when no
operation, owner, victim entry, delete, command, table request, sweep step,
timer record, off-chip timer decision or hold load is pending, and the
off-chip scan keeps it low while any off-chip timer is valid and
``quiesce`` is low. After reset the tag set words and the hold
timers are written to invalid in 512 and 2,048 cycles, and no port is
accepted until the tags are done. The off-chip timers need no walk: the
count of entries ever taken is reset, and no entry at or above it is read
as valid.

11. Deviations from the protocol specification
----------------------------------------------

* Return list. el_tcp keeps the packets that it meets on a parked flow in
  its own side lane and sends UNPARK after it has processed them, and the
  top level has no channel to return packets. UNPARK therefore takes effect
  at once. Re-injected records have a port of their own and can pass
  records delivered before PARK. el_tcp diverts such a record while the
  flow is parked or draining, and one that it takes after UNPARK is still
  ahead of the wait list, which is replayed into the queue behind it, so the
  order that rules 6 and 7 protect is kept by el_tcp.
* Dirty bit. The context store sets the dirty flag at each client write
  instead of at the unpin, which comes later, and a take-back installs
  dirty where the protocol specification and its models install it clean
  (section 5). A clean victim still takes a victim entry, so that a lookup can
  take it back, but no table write.
* Fingerprint collisions on chip. A lookup whose fingerprint matches a way,
  a miss entry or a writing victim entry with another key is delivered with
  status FULL, as the table does for a fingerprint collision in a bucket
  pair. At most one writing victim entry therefore holds a fingerprint, and
  the L1 read of one victim key is enough.
* Probe of the victim buffer. A probe hits a victim entry on the
  fingerprint alone, because the slot is kept in the victim key RAM. A flow
  of another slot with the same fingerprint is reported on chip, which can
  only make the kick-out skip it.
* Take-back. The taken-back context is copied into the fill RAM, so the
  victim entry is reused independently of the install.
* Park entries. 30 park entries cover the 28 flows el_tcp parks at once and
  two lists that still replay after their UNPARK.

12. Verification
----------------

The unit testbench in ``dv/unit/fcache`` drives every port with random
valid and ready timing and runs with ``el_fcache_chk`` bound and assertions
on, from random initial state. In every test the table model expects a
write-back exactly for a way written since its install or installed NEW,
compares the context of a way evicted without one with its DRAM copy, and
expects each refused record to follow a refusal of its own lookup. Each
error answer must fail exactly one record of its flow, and a record failed
with the error cause must follow an error answer of its own lookup. Its
table model follows the protocol
specification: it applies requests in arrival order, answers each flow in
order and lets flows pass each other, and fails on a lookup of a flow the
cache owns, or on a write-back or delete of a slot the flow does not own. A
stub el_tcp checks the order of every flow, the handle, and the el_tcp,
el_disp and el_act counter fields of the delivered context against the
writes accepted before the delivery read. Stub el_disp and el_act write
their bytes and el_disp reads them back. The tests are listed in the
following table and run with ``make test-fcache-<name>``.

========================  ============================================================
Test                      Case
========================  ============================================================
``random``                3,000 flows over all sets, 20,000 packets, park, close,
                          refusals, table errors, probes and AGE_LOAD
``hit_under_miss``        Hits of flows of a set while a miss of that set waits
``wait_list``             Bursts of one flow on a slow miss while other flows pass
``victim``                Nine flows of one set with slow write acknowledges, so
                          lookups take contexts back from the victim buffer
``pinned``                Four pinned ways; the fifth flow's fill is held and other
                          flows pass until the pins are released
``park``                  Park with records past the lookup (protocol rules 6, 7)
``close``                 Close, delete and SYN reopen
``fill_lookup``           Fill in L3 with a lookup of its set in L1 and in L2, and
                          lookups joining a replaying way (rules 8, 9, 10)
``miss_entries``          All miss entries busy: lookups stall (rule 11, run with 32
                          entries)
``sweep``                 Hold and idle timeouts of resident flows
``hold_rate0``            Hold timeouts of eight flows with SWEEP_RATE 0, each no
                          earlier than HOLD_TIMEOUT and at most two passes, one tick
                          and 200 cycles later (section 9.2), and no idle timeout
``hold_rate256``          The same with SWEEP_RATE 256
``hold_evict_rate0``      Flows of 64 sets hold a segment and are evicted by 512
                          new flows that hold nothing, with SWEEP_RATE 0: each
                          hold is ended by a timeout no earlier than HOLD_TIMEOUT
                          and within the bound of ``hold_rate0``, and no idle
                          timeout comes
``hold_evict_rate256``    The same with SWEEP_RATE 256
``hold_evict_return``     The same, and half the flows return with the same
                          segment held and are evicted again
``hold_evict_many``       4,400 flows over all sets hold a segment each and are
                          evicted by 2,560 new flows: every hold is ended within
                          the bound, at least 2,352 flows are held off chip at
                          once, and no packet record waits more than 4,000 cycles
                          from its acceptance to its delivery
``hold_evict_stall``      The flows of ``hold_evict_rate256`` while el_tcp takes a
                          packet record only every 150 cycles for 50,000 cycles
                          and resident flows keep the delivery queue full: the
                          sweep takes at least one step every 16 cycles, and
                          every hold is ended within the bound
``hold_evict_end``        Flows of 64 sets hold a segment, are evicted, return and
                          end their holds on chip: no hold load names one of them
                          later than two passes and 200 cycles after its hold ended
``hold_full``             el_fcache_hold alone: 32,768 holding victims take every
                          entry, then records keep coming in four cycles of six;
                          each hold load leaves once, within 16,400 cycles of its
                          timeout falling due plus 6 for each load that left
                          meanwhile
``quiesce``               Sweep quiesced after hold timeouts: the unit stays idle
                          for 20,000 cycles with no step, sweep read or timer
                          record, then resumes at the entry where it stopped and
                          emits the timeouts that fell due
``refuse_list``           Four records of an unknown flow behind one lookup: an
                          untracked record then a SYN, a table-full SYN then an
                          untracked record and a SYN, and two table-full SYNs; each
                          record's status and each lookup's create flag are checked
``clean_evict``           Ten flows of one set, half never written: updated ways are
                          written back and the others are not
``error_outcome``         A table error for a SYN with an untracked record behind it,
                          then a SYN of the same flow, a refusal with a SYN behind
                          it, an error for the lookup repeated after a refusal, an
                          error with a SYN behind it, and two errors in a row; each
                          record's status and cause and each lookup's create flag
                          are checked
``line_rate``             One new flow every 8 cycles over 140-cycle table answers
                          and acknowledges (section 12.1)
``line_table``            Evicted known flows and then new flows, one per 8.06
                          cycles, over el_ftbl and a 60-cycle DRAM (section 12.2)
``hold_table``            Holding flows evicted by the flows between them, over
                          el_ftbl and a 60-cycle DRAM: every hold ended by a
                          HOLD_TMO through a hold load of el_ftbl within the
                          bound (section 12.3)
``reset``                 Two resets in mid-traffic; on-chip updates are lost and the
                          table keeps its slots, and a lookup waits at the port from
                          the first cycle after reset
========================  ============================================================

Each counterexample of the protocol models that names an el_fcache test has
a target of that name. It runs the stimulus of the related test above and
fails unless the case named in the following table is reached.

==============================  ================================================
Test                            Case that must be reached
==============================  ================================================
``unpark_in_flight``            A record past the lookup of a parked flow
``park_return_order``           A lookup joining a parked way's wait list
``fill_lookup_same_cycle``      A fill in L3 with a lookup of its set in L1
``fill_lookup_back_to_back``    A fill in L3 with a lookup of its set in L2
``hit_during_replay``           A lookup joining a replaying way
``miss_entries_exhausted``      A lookup held back without a free miss entry
                                (32 entries, not the model's one)
``evict_after_update``          Evictions of updated ways, checked when the
                                flows return
``unwritten_new``               A table lookup of each of 2,048 flows evicted
                                without a client write
==============================  ================================================

12.1 Line rate
~~~~~~~~~~~~~~

``line_rate`` fills all 2,048 ways with flows of every set, and then offers
one lookup of a flow that is not on chip every 8 cycles: 4,096 new flows
(SYN) and then the first 2,048 flows again. Every lookup misses and every
install replaces a way written by the stub clients, so every eviction is
written back. The table model answers each lookup and acknowledges each
write-back exactly 140 cycles after the request, and the request and
delivery channels are always ready. The returning flows come back with a
HIT fill, and the stub el_tcp checks their counters against every write
accepted before, so a lost update fails the test, as do the table model's
checks. The test measures the cycles from the first offered lookup to the
last accepted one, divided by the number of lookups, and fails above 8.
The figures of ``make test-fcache-line_rate`` are given in the following
table.

==========================================  ============  ============
Figure                                      4 victims     24 victims
==========================================  ============  ============
Cycles per new flow                         39.05         8.00
Cycles a lookup waited at the port          227,437       1,956
Of these, without a free miss entry         175,696       0
==========================================  ============  ============

With 24 victim entries no lookup waits for a miss entry, and lookups waited
8 cycles in all for room in the command queue, which the sweep's reads
share. A lookup that meets an operation of higher priority (a fill, an
acknowledge, a replay, a pin or a sweep step) waits in the holding register,
and the next lookup waits at the port only while one is held. Before the
holding register was added, the same test counted 8,486 cycles of waiting at
the port. The lookups leave at the rate they are offered in both designs. The
4-entry figures were measured with the same test on the design before the
victim buffer was enlarged and before the holding register was added, and
that run fails the check.

The checker ``el_fcache_epoch_chk`` is bound to the context store in the
unit and top-level builds. It asserts that no drop record finds in the bank
the epoch just before its own, which would mean that the record overtook
el_tcp's write of its epoch (el_tcp unit document, section 4.1). The unit
testbench ties the record mode low, so the assertion is exercised only at
the top level.

The tests were run with several seeds each. AXI errors and a probe of every
owner state are not tested. The exclusive ownership of a flow context is
also checked formally on a reduced instance, to a bounded depth that
reaches installs, refusals and held fills in ``make formal`` and the first
eviction outside it (Formal Proofs, sections 2 and 6). The unit passes
Verilator lint with ``-Wall``. Its cells, macros and setup slack before
placement are given in the synthesis section of the documentation (``make
synth-unit UNIT=el_fcache``).

12.2 Line rate over the flow table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``line_rate`` answers every request after a fixed time, however many are
outstanding, so it leaves out the limits of el_ftbl. There a write-back
holds one of the 64 operations for its writes, and a new flow that evicts a
written context brings 6 write beats in 4 bursts. At the top level both
limits apply.

``line_table`` therefore connects el_fcache to el_ftbl (FLOWS_LOG2 16)
and a DRAM model that answers every read and write burst 60 cycles after
its address or last beat and moves one beat per cycle on each data
channel. The context half of a slot that no flow has written reads as
stale data, never as a zero context. A stub el_tcp writes a counter into
every delivered context,
checks the counter of every delivered context against the writes before,
and unpins. 6,144 new flows fill all 2,048 ways, 4 per set, and evict the
first 2,048. Then those 2,048 flows return, each a HIT fill that evicts a
written NEW flow, and 2,048 new flows follow, each evicting a returned
flow. Lookups are offered one every 8.06 cycles, the rate of 64-byte frames
on a 50 Gb/s wire, and the test fails when a phase needs more than 8.06
cycles per lookup from the first offer to the last acceptance, and with
``+stall_check`` also when the lookup port holds a lookup back in more than
16 cycles of a phase. It
prints the mean and peak busy miss entries and el_ftbl operations, the
peak of el_ftbl's lock waits, the mean busy victim entries, the operations
in each phase, the busy share of the write channel and of the kick-out
engine, and the share of cycles in which the head of el_ftbl's request
queue waits on a bucket lock or for an operation (el_ftbl section 7 gives
the figures). With ``+ready=80`` the DRAM's address and write data channels
are ready, and its read bursts and write responses start, in 80% of the
cycles, as in the top-level DRAM model. ``make test-fcache-line_table`` runs
at seeds 36, 1 and 7 over a DRAM that is always ready, and ``make
test-fcache-line_table_ready`` at seeds 1, 2 and 3 with ``+ready=80``. Both
phases pass at each seed. ``make test-fcache-line_table_stall`` runs both
with ``+stall_check`` and is a known failure: the port is stalled for up to
56 cycles in the known-flow phase (known issues).

12.3 Hold timeouts over the flow table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``hold_table`` runs on the bench of ``line_table``, with TICK_DIV 64 and a
HOLD_TIMEOUT of 500 ticks (32,000 cycles). New flows are looked up one every
8 cycles, and every eighth flow (every second with ``+hold_every=2``) holds
one segment from the stub el_tcp's context write after its delivery. The
flows between evict it about 2,048 lookups later, long before its timeout,
so its timer falls due off chip, and 2,560 flows that hold nothing follow
the last holding flow. The stub el_tcp ends a hold at the first HOLD_TMO of
the flow, which must come through a lookup hit with the context that the
flow wrote, and counts any later one as stale. The test fails unless every
hold ends no earlier than HOLD_TIMEOUT ticks after it began and at most
32,768 cycles and one tick later (32,832 cycles), the bound of the
interface specification (section 8.7), and unless every hold ends through a
hold load answered on el_ftbl's age port. ``make test-fcache-hold_table``
runs the three cases of the following table.

=========================================  =============  =============  =============
Figure                                     600 holds,     1,500 holds,   600 holds,
                                           one per 64     one per 16     one per 64
                                           cycles         cycles         cycles, 80%
                                                                         ready
=========================================  =============  =============  =============
Testbench seed                             45             46             47
Hold loads answered                        600            1,500          600
Hold loads in flight, peak                 8              9              7
Mean cycles of a load in its operation     138.1          142.2          139.9
Longest wait at the hold-load port         0              92             0
Latest timeout after falling due           16,759         17,312         16,798
Mean timeout after falling due             8,412          8,772          8,883
=========================================  =============  =============  =============

Times are in cycles. The peak in flight counts a load from its acceptance to
its pseudo-packet on the age port, so it can exceed the eight loads of el_ftbl
by one. Most of
the time after falling due is the resident pass that starts the timer and
the scan pass that finds it due (section 9.2). One hold every 16 cycles is
about the rate that eight loads of 140 cycles serve, so loads wait at the
port there, and every timeout is still applied 15,500 cycles inside the
bound.
