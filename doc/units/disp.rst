.. ============================================================================
.. disp.rst : scan-job dispatcher
.. ============================================================================

el_disp: scan-job dispatcher
============================

1. Design
---------

el_disp takes scan ranges from el_tcp in order, binds each one to an
engine at the head of its intake and pushes it onto a list of that
engine. A flow is bound to one engine while it holds any job in flight or
any stream resident in that engine's stream-state table, so that table is
the only live copy of its states. A flow that holds nothing goes to the
engine with the fewest bytes bound and not yet scanned.

The queued ranges of all engines share one linked store of 284 entries,
one for each of the 256 packet slots and one for each of the 28 open
packets, with a list per engine. The first range of a packet is kept in the
entry of its slot and the tail range of a split packet in the entry of its
open packet, so a push always finds its entry free and never waits for its
engine. When a staging register is empty, the head of its engine's list is
read into it, one list a cycle in turn, and the head's next pointer returns
in the following cycle. A range whose restart bit is clear
then reads the flow context for the saved states of its direction, and the
staging register presents one job per DFA of the range's generation, in DFA
order, on its engine's job port.

A binding table counts the holds of every flow and keeps its engine, the
low six bits of the epoch of its newest range and its newest packet slot,
16 flows to a row of a 128-word register file. A range at the head adds its
job count and takes the stored engine, or the least-loaded one when the
count was zero. The track drops one hold for each job end of a resident
stream and for each leave; a job end that makes its stream resident turns
its job's hold into the stream's. The table passes one read-modify-write a
cycle, drops first, and a read in the cycle of a write to the same row
takes the written row, so a range takes three cycles from its request to
its push. A job end names its engine through the engine recorded for its
packet slot, and a LEAVE record carries its engine in the tag field.

Every push of a range writes its engine into its packet slot, the tail
range of a split packet included. The tail can be bound to another engine
than the head: a packet that waits for its tail is no hold, so once the
head's jobs have ended and the flow's streams have left, the flow holds
nothing and its tail goes to the least-loaded engine. No job of the slot is
in flight at that push, because a job holds its flow from the binding of
its range until its end, and a job end that makes its stream resident
hands the hold to the stream. The rewrite therefore never renames a job
that is running, and the job ends of each range name the engine that took
that range's jobs.

The load of an engine is the number of bytes bound to it and not yet
scanned. A pushed range adds its length once per DFA, and every job end
subtracts the length of its packet's first range, which a 256-entry table
keeps per packet slot. The tail range of a split packet adds the first
range's length once per DFA to the engine it is bound to, and each of its
own job ends subtracts that length from the same engine, so the count never
drifts, whichever engine the head went to. A range of a generation without
DFAs adds nothing and has no job end. Ties go to the first engine after a
start that advances every cycle.

A packet holds one of 256 slots from its first range until its done record.
The slot counts the packet's jobs in flight. When the last range is in, the
count is zero and the flow's previous packet has sent its done record, the
packet's done record goes to el_act. A slot is free
while its used bit is clear, and the next free slot is found from the used
bits by a find-first tree in two registered stages (section 2). The done fields
(packet id, flow, direction, generation, slot, first sequence number and
the connection epoch of the first range) wait in a 256 x 90 slot table. A frame that
overlapped held bytes sends its tail range only after the ranges of the
re-injected segments and of other flows, so a packet whose range came
without ``last`` keeps its slot in a table of open packets, looked up by
packet id. The table has 28 entries, one per el_tcp park entry, since
only a parked frame leaves a range open. The bound checker ``el_disp_chk``,
bound in the unit and top-level tests, asserts that a range opening a packet
always finds an entry with no packet open and that no packet is open twice.
An entry is handed out again only once the tail range of its previous
packet has left the store. Its assertions
on drains and unpins are listed in sections 4 and 5.

1.1 Done order
~~~~~~~~~~~~~~

Done records of one flow leave el_disp in the order in which the flow's
packets reached the head of the intake, which is the order in which el_tcp
accepted their frames. A packet is the newest of its flow from its binding
on. When it is bound, it takes the slot the binding table names as its
flow's newest as its predecessor, provided that slot is still held, and its
done record waits until the predecessor has been released. Each slot keeps
the low seven bits of its flow handle, and the predecessor counts only while
its bits match those of the packet's flow. A slot that has passed to
another flow since is therefore skipped, except on a match of the seven
bits, which only makes the packet wait for an older packet of another flow,
so waits never form a loop. Without the check, a light flow whose newest
slot had passed to a packet of a heavy flow waited behind the heavy flow's
engine, and its later packets held slots until none was left. Done records of
different flows leave in any order. A packet that waits for its tail range
holds the done records of its flow's later packets.

1.2 Reset
~~~~~~~~~

A row of the binding table is read before it is written, and a stale row
would keep a reused flow handle bound with a hold count that never returns
to zero. After reset the table is therefore cleared one row a cycle, 128
cycles in all, and the intake requests no binding until the last row has
been written (``bind_init_done``). The engine loads, list heads, tails
and counts, open-entry bits, slot flow bits,
packet predecessors, job counts, staging states and image numbers with
their used bits are flops under reset.
The other register files (range store, next pointers, slot table, slot lengths and
mirror keys) are read only at entries written since reset.

2. Free slots
-------------

Two free slots wait in a prefetched pair, so a packet that needs a slot finds
one in the cycle it reaches the builder. The search runs every cycle. Its
first stage masks the slots of the pair out of the clear used bits and
registers the lowest free slot of each group of 16. Its second stage takes
the lowest group with a free slot and pushes that slot into the pair when
the pair has room.

A taken slot keeps its used bit clear until the next cycle, which is why the
pair is masked. The slot pushed in the previous cycle is not yet masked in
the first stage's registers, so its group is skipped for one cycle and the
next group's slot is pushed instead. The pair is therefore refilled every
cycle while two groups hold free slots outside the pair, which is the case
whenever 18 or more slots are free. Slots are not handed out in the order
of release. A released slot can be handed out again three cycles after its
release, when its done fields have been read from the slot table. Done
records and match records name a packet by its packet id and never by its
el_disp slot, so the order of reuse is not seen outside el_disp.

The bound checker ``el_disp_free_chk`` asserts that a taken slot is ready
and free, that the ready slot holds until it is taken, that a pushed slot
is neither held by a packet nor already in the pair, that the two entries
of the pair differ, that an empty pair is refilled within two cycles
while a slot is free, and that the pair runs empty only while fewer than
18 slots are free. It is bound in the unit and top-level tests.

3. Saved states
---------------

A saved state is the 14-bit entry address, zero-extended to 16 bits. The
tag byte of each direction holds a valid bit, the generation slot and the
slot's image number (section 5.1), laid out as in the following table.

===== ========================================================
Bits  Field
===== ========================================================
0     valid
1     generation slot
7:2   image number of the slot when the states were written
===== ========================================================

The states of a direction are used only when its tag byte is valid and
holds the range's generation slot and the slot's current image number.
When a stream leaves an engine, el_disp writes its state bytes and the tag
byte, with the image number in force when the leave is taken, in one masked
write and then unpins the flow.

One tag byte serves the four streams of a direction, because every range
runs one job on each DFA of its generation. Once a leave has written the
current image number, every other stream of the generation's DFAs has run a
job under that image too. It has then either written its state under the
same number, or it is still held by the engine, which starts the next job
from its stream-state table and not from the saved state. A state word of a
DFA that the current image does not have is never read.

A leave whose epoch differs from the epoch of its flow's newest range in
the binding table is stale, and its flow is unpinned without a write. Its
connection has ended, and its write would replace a state that a stream of
the newer connection may have written already. The first range of each
direction of a new connection carries the restart bit (el_tcp), so every
stream of that direction runs a job of the new epoch before any state of it
is read, and a state word left from the older connection is never used. The
tag byte therefore holds no epoch.

The rules below keep every job's start state current:

* No context read is issued while a taken leave has not reached the context
  port, including a write that waits for room in the unpin queue, so a read
  sees every leave taken before it.
* A leave is taken only while no context read is in flight. A leave taken
  while a staging register holds a range of its flow and direction with its
  read data patches that stream's state there, stale or not.
* The first range of a new connection of a flow is bound only when no range
  of the flow's older connection is queued or waits for its read, that is
  when the list of the flow's engine is empty and its staged range has
  its states. Until then the binding is retried with the row written back
  unchanged. From the binding on, leaves of the older connection are stale,
  and a range of that connection that read the context afterwards would start
  from a state older than the stale leave's.

A leave is taken when it enters the two-entry report queue in front of the
residency mirror, and the patch above is made in that cycle. The
dispatcher relies on el_dfa counting a stream as resident until its leave
record has been taken, so a job that reaches the engine before the leave
finds the stream in the table.

4. Residency and pins
---------------------

el_disp mirrors each engine's stream-state table with 16 entries per engine.
The stream keys (3,584 bits) sit in a register file with one 224-bit row per
engine, and their valid and generation bits sit in flops. Engine reports
enter a two-entry queue, which also holds the engine of each record (looked
up by packet slot for a job end). The row of the engine named by the record
at the head of the queue is read every cycle, and the record is taken once
the row read in the previous cycle is its own and was not written in that
cycle. A record on another engine than
the one before it, or a record after an add on the same engine, therefore
waits one cycle. A job end of a stream that is not in the mirror adds it and
pins the flow in el_fcache. A leave removes it, and the unpin follows the
state write. The packet's own pin keeps the flow cached until the first job
end has pinned it. The mirror must be at least as large as the engine's
table.

The unpin of a leave enters a two-entry unpin queue in the cycle its state
write is taken by the context port, or at once for a stale leave, and a
write is offered only while that queue has room. Unpins from that queue and
pins of job ends enter a two-entry queue in front of the pin port, unpins
first, so the port's valid, operation and flow come from flops and never
depend on the context port's ready. The port still passes one pin or
unpin a cycle. A done record waits at its output until the pin port has
passed the operations that were queued when its slot was released, so a
stream's pin reaches el_fcache before the done record of the packet whose
job end made the stream resident. ``el_disp_chk`` keeps the leaves in
order and asserts that every unpin belongs to the oldest leave not yet
unpinned and comes in a cycle after that leave's state write was taken.

5. Generations
--------------

The DFA count of each generation slot comes from el_csr. A range of a slot
that el_csr is draining waits at the head of the intake. ``gen_busy``
reports the slots that have a range in the intake, jobs in flight or
streams resident in an engine. The intake keeps a count of its ranges per
slot, which rises in the cycle in which el_tcp_out's own count of the range
falls, so el_csr never sees a slot idle while a range of it moves between
the two. The jobs of a range count from its push, so ranges in the queues
and staging registers keep their slot busy. Each mirror entry holds the generation it was counted under, and a
job end that moves a resident stream to the other generation moves its
count.

el_disp takes the drain from a register, so that its context port does not
wait on el_csr's generation logic in the same cycle. The binding of a range
of a slot can then still start in the first cycle of the slot's drain,
which is also the first cycle in which el_csr may find the slot free, and a
range whose binding has started is pushed under the drain. ``gen_busy``
therefore also reports a slot while a range of it waits at the head of the
intake and its drain has not been registered, and while a range of it is
being bound. ``el_disp_chk`` asserts that no range is pushed for a draining
slot after ``gen_busy`` has shown it free, and that the slot stays free
until its drain ends.

A replace load overwrites a slot whose flows are still live. el_csr drains
the slot and waits until it is not busy, so every stream of the old image has
left its engine and its state is written back under the old image number.
el_disp gives the slot its next image number one cycle after the registered
drain ends, before the first range released by the end of the drain is
bound. A later range of such a flow finds a tag byte of an older number,
presents its jobs without a saved state, and the engines start them from
the start state. The drain lasts until the slot's idle streams have aged out
of the engines, about 768 cycles after their last job, and ranges of the
slot wait at the head of the intake meanwhile.

5.1 Image numbers
~~~~~~~~~~~~~~~~~

Each slot has 64 image numbers and a used bit per number. The number in
force is marked used in every cycle in which the slot is busy, so every
number under which a state can have been written is marked. All used bits
of a slot are cleared while el_csr reports that the slot holds no live flow
and no queued range (``gen_live``) and the intake holds no range of the
slot. A range of an ended flow can still read its saved states until it has
been pushed, and no drain can end while a pushed range of the slot is in
the queues, so the number it reads is never given to a new image before it
is scanned. The states left in the contexts of ended flows are never read
after that, because a flow that is created again starts each direction
with the restart bit.

A search register holds the next number. While it holds a used number or
the number in force, it steps to the following number, one a cycle. The
slot reads busy in ``gen_busy`` while the search holds no free number, so
el_csr cannot overwrite the slot before one is ready, and the end of the
drain takes the number that the search holds. The slot also reads busy for
a few cycles after each change of number, while the search steps past the
new one. When every number is used, the slot stays busy and a replace load
waits until the slot holds no live flow (interface specification, section
6.2). A number is therefore never given again while a context of a live
flow can hold it, however long the flow has been idle.

The ports that carry the generation state are listed in the following
table.

============= ===== =====================================================
Port          Dir   Meaning
============= ===== =====================================================
``gen_ndfa``  in    DFA count of each slot, three bits a slot
``gen_drain`` in    the slot is drained for a replace load
``gen_live``  in    the slot holds a live flow or a range in el_tcp_out
``gen_busy``  out   the slot has work in el_disp or no free image number
============= ===== =====================================================

6. Verification
---------------

``make test-disp-balance`` sends half the ranges on six heavy flows whose
handles a hash would put on one engine and half on 120 light flows. After
the first 500 jobs every engine must hold a job in at least half of the
cycles, and the least busy engine in at least three quarters of the mean
share of the 16 engines, which the offered load sets. Seeds 1 to 24 give
73 to 83 percent for the least busy engine, against a mean of about 86
percent, where a binding by handle hash leaves 15 engines between 15 and 24
percent. Every test checks that a job goes to the engine on which its flow
holds a job or a resident stream, that no flow's hold count drops below
zero or passes 1,166, and that the done records of every flow come in the
order of its packets. At the end of every test, with no job in flight,
each flow's hold count must equal the number of its streams resident in
the engine models.

``make test-disp-burst`` sends ranges of 300 bytes on fifteen light flows,
one every 160 cycles in turn, and after the first 16 of them 45 ranges of
1,460 bytes back to back on one heavy flow, all in four DFAs. The engine
models scan one byte a cycle, one job after another, and let a stream leave
after 768 idle cycles. The light ranges offered in the 100,000 cycles from
the burst on must be scanned within that window, less two ranges per light
flow that can still be in the engines when it closes. At seed 12, 624 light
ranges are offered (748,800 engine bytes against a floor of 712,800),
750,000 bytes are scanned, and the intake refuses a range in 44 cycles of
the window. The heavy flow's engine scans its 262,800 bytes meanwhile. The
same test run against the eight-range regions scanned 6,000 bytes, with the
intake refusing ranges in 99,937 cycles, and with the store but without the
slot flow bits of section 1.1 it scanned 561,000 bytes, with the intake
refusing ranges in 26,591 cycles because packet slots ran out.

``el_disp_chk`` follows every list in a shadow copy. It asserts that an
entry is pushed only while it is in no list, that a pop takes the oldest
entry of its list into an empty staging register and returns the range
written at its push, that no list is popped before its head has returned,
and that each engine's head, tail and count agree with the copy in every
cycle. With no range in the unit every list is then empty, so no entry is
lost. A copy in which a push that meets the pop of a single entry does not
become the head fails ``make test-disp-affinity`` on the head check.

``make test-disp-replace`` runs the same traffic and drains slot 0 twice
while jobs run and streams are resident. The engine models let idle streams
of a draining slot leave. It checks that the slot stays busy until no job
runs, no stream is resident and no record waits, and that after each load no
job starts from a state saved before it.

``make test-disp-replace-idle`` sends on one flow in both directions, lets
its streams leave under the first image and then drains slot 0 eight times
while the flow stays idle and six other flows run under every image. The
flow's next eight jobs, one per DFA and direction, must start without a
saved state. With the two-bit load count that the image number replaced,
the saved states of the first image came back after the eighth drain and
the test failed on them.

``make test-disp-replace-full`` runs traffic under all 64 image numbers of
slot 0 while ``gen_live`` stays high. The 64th drain must keep the slot busy
for 500 cycles after every stream has left, and one cycle of ``gen_live``
low must free it. The flows then start new connections, and four more
drains follow. With the two-bit load count the slot read free at once.

``el_disp_chk`` collects the image numbers from the tag bytes of the state
writes and asserts that a slot never takes a number again that a state was
written under since the slot last held no live flow and had no write
pending. A copy whose number wraps after four values, as the load count
did, fails this assertion in ``make test-disp-replace-idle``.

``make test-top-reload`` loads set C nine times over the slot of set A in
replace mode, each time after a replace of the other slot. One flow sends
under the first of them, ending on the heads of two patterns, and stays
idle through the other eight. Its last frames must match nothing across the
loads. Another flow splits a pattern across a pause of 3,000 cycles before
every load, so its state is read back from the context under each image and
must match. Egress, events and counters are compared with the reference
model. With the two-bit load count, the idle flow resumed the states of
the first image after the eighth load and reported two matches (rules 30
and 32) that the model does not make.

``make test-disp-affinity`` runs the unit against engine models with
three-entry stream tables that evict a random stream without a job taken,
run the jobs of one stream in order, and a cache model that applies masked
writes and returns reads late. A new connection of a flow sets the restart
bit on the first range of each direction, as el_tcp does. The test checks
that every job runs on the engine its flow is bound to, that a job for a
stream neither resident nor queued behind a job of its stream starts from
the stream's latest end state of its epoch, that each packet gets one job
per DFA and range and one done record after its last job, and that pins
match the resident streams at the end. ``make test-disp-affinity-8``,
``-12`` and ``-14`` run the same traffic on other seeds.

Every unit test also fails if a packet waits for a slot, after the first
slot has been offered, while 18 or more slots are free. ``el_disp_chk`` is
bound in every unit test. Applied to a copy in which unpins enter their
queue before their state write is taken, it failed ``make test-disp-affinity``,
``make test-disp-replace`` and ``make test-disp-epochs`` on the design
before the range queues. That run has not been repeated since.

``make test-disp-split-idle`` sends 24 packets in two ranges each. After
the head range, light packets of other flows run while the packet's flow
has its jobs end and its streams age out of the engine models, and the
tail range is sent only once the flow's hold count in the binding table
reads zero. The test requires at least one tail to be bound to another
engine than its head (23 of 24 at seed 7). ``el_disp_chk`` asserts that
every job end names an engine that has taken a job of its packet slot and
not yet reported it, that no job end subtracts more than its engine's load,
and that every engine's load is zero while the unit is idle. A copy that
writes the slot's engine only at the first range passes
``make test-disp-affinity`` and fails ``make test-disp-split-idle`` on the
job-end assertion.

``make test-disp-reset`` resets the unit and the models after 300 jobs,
while jobs run and 23 of the 24 flows hold an engine, and then sends the
traffic again on the same flow handles. A copy that skips the clear of
section 1.2 fails it on the hold-count checks, with the register files
initialized to zero so that only the rows left by the reset differ.

``make test-disp-drain-first`` drains slot 0 from the cycle after the first
range is taken, while no job of the slot runs and no stream is resident.
Before the range queues, seed 1 passed the range through the intake in the
drain's first cycle, and without the range at the intake in ``gen_busy``
the slot read free in that cycle and ``el_disp_chk`` failed the test.

``make test-disp-epochs`` and ``make test-disp-epochs-read`` start a new
connection on one packet in four. Before the range queues, seed 11 started a
job from the start state without the stale-leave rule of section 3, after a
leave of the older connection rewrote the tag byte, and seed 5 started a job
from a state read before its leave was written without the wait for writes
queued behind an unpin. With the queues, ``make test-disp-affinity`` starts
a job from an older state without the retry of a new connection's binding
(section 3), and a copy whose done records ignore the predecessor fails it
on the order of a flow's done records.
