.. ============================================================================
.. disp.rst : scan-job dispatcher
.. ============================================================================

el_disp: scan-job dispatcher
============================

1. Design
---------

el_disp takes scan ranges from el_tcp in order and makes one job per DFA of
the range's generation. A flow is bound to one engine while it holds any job
in flight or any stream resident in that engine's stream-state table, so
that table is the only live copy of its states. A flow that holds nothing
goes to the engine with the fewest jobs bound to it. A range whose restart
bit is clear first reads the flow context for the saved states of its
direction. Jobs wait in one output register per engine, so a busy engine
never blocks jobs for the others.

A binding table counts the holds of every flow and keeps its engine and the
low six bits of the epoch of its newest range, 16 flows to a row of a
128-word register file. A range at the head of the
pending queue adds its job count and takes the stored engine, or the
least-loaded one when the count was zero. The track drops one hold for each
job end of a resident stream and for each leave; a job end that makes its
stream resident turns its job's hold into the stream's. The table passes one
read-modify-write a cycle, drops first, and a read in the cycle of a write
to the same row takes the written row. A job end names its engine through
the engine recorded for its packet slot, and a LEAVE record carries its
engine in the tag field. The load of an engine is the number of jobs bound
to it and not yet ended, and ties go to the first engine after a start that
advances every cycle.

A packet holds one of 256 slots from its first range until its done record.
The slot counts the packet's jobs in flight. When the last range is in and
the count is zero, the packet's done record goes to el_act. A slot is free
while its used bit is clear, and the next free slot is found from the used
bits by a find-first tree in two registered stages (section 2). The done fields
(packet id, flow, direction, generation, slot, first sequence number and
the connection epoch of the first range) wait in a 256 x 89 slot table. A frame that
overlapped held bytes sends its tail range only after the ranges of the
re-injected segments and of other flows, so a packet whose range came
without ``last`` keeps its slot in a table of open packets, looked up by
packet id. The table has 28 entries, one per el_tcp park entry, since
only a parked frame leaves a range open. The bound checker ``el_disp_chk``,
bound in the unit and top-level tests, asserts that a range opening a packet
always finds a free entry and that no packet is open twice. Its assertions
on drains and unpins are listed in sections 4 and 5.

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

A saved state is used only when the direction's tag byte in the context
(valid, generation slot, epoch bits 5:0) matches the job and the load count
in the state's top two bits equals the current load count of its generation
slot. When a stream leaves an engine, el_disp writes its state bytes, with
the slot's load count at the time the leave is taken, and the tag byte with
one masked write and then unpins the flow.

The tag byte serves the four streams of a direction. A leave whose epoch
differs from the epoch of its flow's newest range in the binding table is
stale, and its flow is unpinned without a write. Its connection has ended,
and its tag byte would otherwise hide the states that streams of the newer
connection have already written. The first range of each direction of a new
connection carries the restart bit (el_tcp), so every stream of that
direction runs a job of the new epoch before any state of it is read, and a
state word left from the older connection under the newer tag byte is never
used.

The rules below keep every job's start state current:

* No context read is issued while a taken leave has not reached the context
  port, including a write that waits for room in the unpin queue, so a read
  sees every leave taken before it.
* A leave is taken only while no context read is in flight. A leave taken
  while a range waits with its read data overrides that stream's state in
  the stored read data.
* A leave patches the job of its stream waiting in the engine's output
  register.

A leave is taken when it enters the two-entry report queue in front of the
residency mirror, and the patches above are made in that cycle. The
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
reports the slots that have jobs in flight or streams resident in an
engine. Each mirror entry holds the generation it was counted under, and a
job end that moves a resident stream to the other generation moves its
count.

el_disp takes the drain from a register, so that its context port does not
wait on el_csr's generation logic in the same cycle. A range of a slot can
then still pass the intake in the first cycle of the slot's drain, which is
also the first cycle in which el_csr may find the slot free. ``gen_busy``
therefore also reports a slot while a range of it waits at the head of the
intake and its drain has not been registered, and while ranges of it wait
between the intake and the end of their build. ``el_disp_chk`` asserts that
no range is taken and no job built for a draining slot after ``gen_busy``
has shown it free, and that the slot stays free until its drain ends.

A replace load overwrites a slot whose flows are still live. el_csr drains
the slot and waits until it is not busy, so every stream of the old image has
left its engine and its state is written back under the old load count.
el_disp advances the slot's two-bit load count one cycle after the
registered drain ends, before the first range released by the end of the
drain is built. A later
range of such a flow finds a saved state of an older count, builds its jobs
without a saved state, and the engines start them from the start state. The
drain lasts until the slot's idle streams have aged out of the engines,
about 768 cycles after their last job, and ranges of the slot wait at the
head of the intake meanwhile.

6. Verification
---------------

``make test-disp-balance`` sends half the ranges on six heavy flows whose
handles a hash would put on one engine and half on 120 light flows. Every
engine must hold a job in at least half of the cycles after the first 500
jobs; it measures 52 percent for the least busy engine, where a binding by
handle hash leaves 15 engines between 15 and 24 percent. The offered rate of
the testbench, one range at a time, bounds the figure. Every test checks that
a job goes to the engine on which its flow holds a job or a resident stream,
and that no flow's hold count drops below zero or passes 48.

``make test-disp-replace`` runs the same traffic and drains slot 0 twice
while jobs run and streams are resident. The engine models let idle streams
of a draining slot leave. It checks that the slot stays busy until no job
runs, no stream is resident and no record waits, and that after each load no
job starts from a state saved before it.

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
queue before their state write is taken, it fails ``make test-disp-affinity``,
``make test-disp-replace`` and ``make test-disp-epochs``.

``make test-disp-drain-first`` drains slot 0 from the cycle after the first
range is taken, while no job of the slot runs and no stream is resident.
With seed 1 the range passes the intake in the drain's first cycle. Without
the ranges at the intake and in the pending queue in ``gen_busy``, the slot
reads free in that cycle and ``el_disp_chk`` fails the test.

``make test-disp-epochs`` and ``make test-disp-epochs-read`` start a new
connection on one packet in four. Without the stale-leave rule of section 3,
seed 11 starts a job from the start state after a leave of the older
connection rewrote the tag byte, and without the wait for writes queued
behind an unpin, seed 5 starts a job from a state read before its leave was
written.
