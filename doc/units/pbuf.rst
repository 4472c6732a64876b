.. ============================================================================
.. pbuf.rst : packet buffer
.. ============================================================================

el_pbuf: packet buffer
======================

1. Design
---------

el_pbuf stores every frame in 64-byte cells until its verdict is known and
every earlier frame of its flow has left. The 128 KiB data store is 2,048
cells in 16 one-port banks of 256 words of 256 bits. Cell ``c`` lives in
bank ``c[3:0]`` at rows ``{c[10:4], 0}`` and ``{c[10:4], 1}``, so the
cells of a frame spread over the banks as the free list hands them out. The
link table holds the next cell of every cell in one one-port SRAM of 2,048
entries of 11 bits (``fakeram7_2048x39``).

Each bank grants one request per cycle, and so does the link table. The
egress streamer has fixed priority at both. A read that has waited 8 cycles
at the head of its port (``EL_PBUF_READ_AGE``) is aged and comes next, the
payload port ahead of the block-copy port. After them the two writers and
the two read ports share a round-robin arbiter per bank. At the link table
the ingress writer comes after an aged read, and the re-injection writer,
the read ports and the drop walker share a round-robin arbiter, so that
ingress and egress both keep the line rate while the read ports take the
remaining link cycles. A request that needs a data word and a link access
is granted only when it wins both in the same cycle, so the link entry is
read or written beside the word and returns with it one cycle later. A
request that loses keeps its place and retries in the next cycle, and the
link arbiter moves its turn only when its winner is granted.

The link table is used once per cell by every user. A writer writes the
link of a cell with the cell's second word. The egress streamer reads it
with word 0 of every cell that has a successor, and the drop walker reads
it alone. Each read port remembers the cell of its last link read and its
next cell, so the second word of a cell needs no link access. A link write
to the remembered cell clears the copy, because the cell has been freed and
taken by a new frame.

The tables below the data store are listed in the following table.

================== ============= ======================================================
Table              Size          Use
================== ============= ======================================================
data banks         16 x 256x256  frame bytes, one SRAM macro per bank
link table         2048 x 11     next cell of each cell, one-port SRAM
free list          2048 x 11     returned cells, circular queue in one-port SRAM
frame information  2048 x 17     length, port and written by el_rsm, by packet id,
                                 one-port SRAM
flow queues        2048 x 13     busy, blocked and tail packet by flow handle, 1R1W
kept blocks        2048 flops    block kept past an empty queue, by flow handle, reset
next packet        2048 x 11     next packet of the flow queue by packet id, one-port
packet state       2048 x 17     flow, verdict, verdict known, tracked, head, flow end, 1R1W
retransmissions    2048 x 7      retransmission or drop code, direction, scanned, flow end,
                                 conflict by packet id, 1R1W
drop bits          2048 x 2      scanned frame dropped, per direction by flow handle, 1R1W
held frames        2048 x 3      place or answer of a held frame that came first, with the
                                 place's blocked bit or the answer's refusal flag and kept
                                 bit, by packet id, 1R1W
================== ============= ======================================================

2. Writing frames
-----------------

Ingress beats are paired into words. Re-injected words from el_rsm arrive
whole, and every word but the last must carry 32 bytes. Ingress beats wait
in a queue of eight in front of the pairing, because egress and aged reads
come first at a bank and at the link port and can hold the ingress writer
for several cycles (section 5). With a queue of two, such conflicts held ``s_axis_tready`` low for
29 cycles of target 1's window. Each writer takes
cells from its own spare register, which the free list refills. The first
word of a frame takes the head cell, and the second word of a cell that is
not the frame's last word takes the next cell and writes it into the link
entry of the current cell. After reset the free list hands out cells 0 to
2,047 in order from a counter and stores only returned cells in its RAM.

A writer starts a frame only when enough unreserved cells remain, and it
reserves 32 cells, the largest frame, at that moment. At the frame's end the
unused part of the reservation returns. Ingress needs 96 unreserved cells and
re-injection needs 32, so a frame in progress never waits for a cell, both
writers can start in the same cycle, and ingress never takes the last cells
that re-injection needs to drain parked flows. When the cells run out,
``prs_ready`` stays low at the next frame boundary.

Bytes after the first 2,048 of an oversized frame are accepted and
discarded, and the frame is stored with length 2,048. el_prs drops such
frames by verdict. Once the last word is written, the length and port go
into the frame information table and the head cell is returned as the
packet id on ``prs_id`` or ``rsm_id``, one cycle later. The table also
records whether el_rsm wrote the frame (section 3.4).

3. Release
----------

Verdicts and enqueues enter one release pipeline of four stages that accepts
one operation per cycle. Stage 1 reads and writes the flow queue entry and
the next-packet table, stage 3 reads the packet state and stage 4 decides
and writes it back. The last write of each table is forwarded to the read of
the following cycle. A packet that becomes the head of its flow with its
verdict known, or gets its verdict while it is the head, re-enters the
pipeline as a head release, so every release decision takes a fixed number
of cycles and no table is searched.

A head release drops the packet when the flow's blocked bit is set and
counts DROP_BLOCKED when its own verdict was forward. A block verdict sets
the bit and drops the packet. The bit clears after the head release of the
packet that ends its flow's connection (``tcp_end``, sent by el_tcp with the
frame whose RST or FIN closes the flow and with the SYN that starts a new
connection). That packet is still dropped by the block, and the frames queued
behind it (the last ACK, or the frames of the new connection) are released
by their own verdicts.

A queue that empties while its flow is blocked keeps the block in the
flow's kept bit, and a packet that enters an empty queue takes its blocked
bit from it. The kept bit is cleared by the head release of a ``tcp_end``
packet and when el_fcache fills the handle with a flow (``fill_valid`` and
``fill_flow``). The reasons are given in section 3.1.
Every tracked packet that leaves, sent or dropped, sends one unpin of its
flow, except the place of a held frame (section 3.4). Untracked packets
leave as soon as their verdict is known.

The verdict channels follow the rules below, which the bound checker
asserts.

#. el_tcp names a stored packet that no channel has named yet, except the
   refusal that answers a held frame's place (section 3.4).
#. el_act sends exactly one verdict for a packet that el_tcp enqueued
   without a verdict, after el_tcp's transfer of that packet.
#. el_prs names stored packets that el_tcp never names. el_rsm frees a held
   frame once, to answer its place, and a re-injected frame that it wrote
   and could not release, which no other channel names.

el_tcp has priority over el_act at the pipeline input, so an enqueue and a
verdict accepted in the same cycle are applied in that order. el_tcp must
therefore complete its transfer to el_pbuf no later than it hands the
packet's first range to el_disp. A forward verdict from el_act or el_prs
sends the frame, and drop, block and free return its cells. Block on an
untracked packet acts as drop.

3.1 Frames that arrive after the block frame has left
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

el_tcp classifies a frame with the context it was delivered, and a frame
classified before the block record reached the context can reach el_pbuf
long after. Records wait in el_tcp's input, classify and dispatch stages and
side lane, and the dispatch stage waits for room in its scan range queue
while el_disp's intake waits for an engine, which can take thousands of
cycles. The block frame's own scan, verdict and head release do not wait for
that queue, so such a frame can enter its flow's queue after the block frame
has left it empty. Were the blocked bit cleared with the empty queue, the
frame would be sent on a forward verdict, which the specification forbids
(section 7.2). The kept bit closes the case for every such frame: a frame
without new bytes carries el_tcp's forward verdict and is dropped here with
a DROP_BLOCKED count, and a scanned frame gets a drop verdict from el_act's
block entry, which counts it. Frames that el_tcp classifies after the block
reached the context get el_tcp's drop verdict.

The kept bit must not outlive the flow. A flow end and a new connection lift
it with ``tcp_end``. A blocked flow that is evicted keeps the blocked bit in
its context, and another flow can then take its handle. A handle is filled
only after the pins of its old flow have drained, and every tracked frame
holds a pin from its lookup to its release here, so at the fill no frame of
the old flow is queued or on its way, and the fill clears the bit before the
new flow's first enqueue, whose delivery follows the fill in el_fcache's
command queue. ``el_pbuf_rel_chk`` asserts that a fill never names a flow
with a tracked packet queued or enqueued in the same cycle.
``make test-pbuf-late`` drives the case (section 7), and with the kept bit
ignored it fails at the first frame sent behind a block.

``make synth-unit UNIT=el_pbuf`` at commit ``c1d0246`` gives 77,386 cells,
52 macros and 252.9 ps of setup slack at the slow corner after synthesis,
on the existing path from the packet table's bank select to the follow-up
queue. The kept bits with their decoder and read select account for most of
the 16,299 cells added since the run listed in the synthesis document. No placed run
has been made.

3.2 Retransmissions behind a drop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

el_tcp drops a retransmission of dropped bytes once the drop mark of its
direction is in the context. A drop mark arrives with el_act's drop record,
just before the frame's verdict, so a retransmission that el_tcp classifies
earlier is forwarded by it (a full retransmission) or scanned for its new
bytes (a partial one). el_tcp marks such a frame on ``tcp_retx`` (full or
partial) when the context shows no drop in its direction, and sends every
frame's direction on ``tcp_dir``. Frames of a flow reach the release dispatch
in flow order, so the verdict of every frame ahead of a retransmission is
known there.

The dispatch stage keeps two drop bits per flow handle, one per direction,
in a 1R1W RAM that it reads beside the frame information table. The
retransmission table holds the mark, the direction, whether the frame was
enqueued without a verdict (its verdict comes from el_act) and ``tcp_end``,
by packet id, written at the enqueue. At each tracked release the rules below
apply in order.

#. A forwarded frame with a retransmission mark whose direction's drop bit
   is set is dropped. A partial one is counted RETRANS here only when it is
   dropped.
#. A frame with a drop code of el_tcp is dropped and counted as the code
   says, and a forwarded full retransmission is counted RETRANS (section 3.3).
#. ``tcp_end`` clears both bits, since the connection ends or a new one
   starts.
#. A frame with a verdict from el_act that is not forward sets the bit of
   its direction. This includes a SYN dropped behind a pending block, whose
   payload belongs to the new connection.

The last write is forwarded to the read of the next cycle. A handle fill
clears both bits. Fills wait in a queue of three, and releases pause while
one waits, so it is written in the next cycle without a release write. A
fill comes only after every frame of the handle's old flow has left, and by
then the old flow's drop records have reached its context, where a
retransmission finds the mark. el_tcp lets a range leave only after the
context writes queued ahead of it (el_tcp unit document, section 4.1), so
the record of a new connection never reaches the bank before its epoch. The
drop bits are
cleared during the 2,048 cycles after reset, as the flow queue table is.
This state is outside ``el_pbuf_rel``, so the release order proof is
unchanged. At the default sizes each of the two tables maps to 16
register-file macros, a cost listed in the known issues.

``make test-top-retxdrop`` sends, on four flows, a rule drop in each
direction with a full retransmission right behind it. Before this change
all eight retransmissions were forwarded.

3.3 Drops of flow tracking behind a block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

el_tcp and el_rsm decide some drops before the block verdict of a frame
ahead can be known. Such a frame must count DROP_BLOCKED when a block went
ahead of it, and its own drop counter otherwise. el_tcp therefore enqueues
it with a forward verdict and a code on ``tcp_retx``, and the release
decides. Behind a block the head release drops the frame and counts
DROP_BLOCKED as for any forward verdict. Otherwise the dispatch stage
applies the code, as listed in the following table.

================  =====  =========================================  ========================
Code              Value  Frame                                      Outcome
================  =====  =========================================  ========================
EL_RETX_FULL      1      full retransmission, no drop mark in view  forwarded or dropped by
                                                                    the drop bit, RETRANS
EL_RETX_OOW       3      out of window, RST beyond ``N + W``,       dropped, OUT_OF_WINDOW
                         stray SYN-ACK with payload
EL_RETX_COUNT     4      full retransmission before the drop mark   forwarded, RETRANS
EL_RETX_DROP      5      retransmission of dropped bytes            dropped, RETRANS
EL_RETX_CONFLICT  6      conflict with held bytes that is dropped   dropped, EVASION by
                                                                    ``tcp_evasion``
================  =====  =========================================  ========================

``tcp_evasion`` marks every frame that conflicts with held bytes, whether it
is dropped with EL_RETX_CONFLICT or scanned under EVASION_FWD and given its
verdict by el_act. The dispatch stage counts EVASION for it unless the flow
queue was blocked when the frame reached its head. That condition comes from
the release record's BEHIND bit and not from the verdict, because el_act
gives a drop verdict to a frame behind a block that it knew of. The bit is
stored in the retransmission entry. Refused holds are settled as in section
3.4.

RETRANS is bit 2 of ``cnt_inc``, OUT_OF_WINDOW bit 3, EVASION bit 4 and
HOLD_REFUSED bit 5. el_tcp counts none of them for tracked frames, and el_rsm
never counts HOLD_REFUSED.

3.4 Held frames
~~~~~~~~~~~~~~~

A frame that el_tcp sends to el_rsm keeps its place in flow order, so that
it is counted in the order in which it arrived (interface specification,
sections 11 and 12). When el_tcp sends the HOLD, it enqueues the frame as
a tracked packet with the free verdict, which is its place. The place leaves
its queue as soon as it reaches the head, like a packet with its verdict, and
the frames behind it never wait for el_rsm. Its release record carries the
PLACE bit and the queue's blocked bit, and it unpins nothing, because the
frame's pin has passed to el_rsm.

The hold is answered once. el_rsm frees the frame when it has stored it, on
``rsm_vd``, with ``rsm_vd_kept`` set when the frame is a conflicting segment
that it kept under POLICY.EVASION_FWD. The kept bit travels in the end field
of the free's operation, which a direct operation does not use otherwise,
and leaves as the KEPT bit of the release record. When el_rsm refuses the
hold, el_tcp sends the refusal as an untracked free verdict with the
refusal's code (EL_RETX_REFUSED, EL_RETX_CONFLICT, or none for a DRAM error)
and ``tcp_evasion``. Both answers leave el_pbuf_rel at once with the ANSWER
bit. A free of a frame that el_rsm wrote itself answers no place.

The answer can reach the dispatch stage before or after the place, because
the place may wait behind frames of its flow that have no verdict yet, and
el_tcp's queue toward el_pbuf may hold the place while el_rsm answers. The
first of the two writes the held frame table at its packet id, with the
place's blocked bit, or the answer's refusal flag and kept bit, and starts
no job. The second clears the entry and settles the frame. A stored frame's
cells are freed, and a refused frame is dropped and unpins its flow. Each
is counted by the blocked bit of its place, as listed in the following
table. A kept conflict is counted here because its segment can leave the
reassembly store without a release, by a flow end, a new connection, aging
or POLICY.HOLD_DROP. Its release, when it comes, is a re-injected frame that
counts nothing for the conflict. The last write of the table is forwarded to
the read of the next cycle, and the table is cleared during the 2,048 cycles
after reset. Like the drop bits, it maps to 16 register-file macros at the
default sizes.

==============================  ==============================  ==================
Answer                          Place not blocked               Place blocked
==============================  ==============================  ==================
el_rsm's free                   nothing                         nothing
el_rsm's free, ``rsm_vd_kept``  EVASION                         nothing
EL_RETX_REFUSED                 HOLD_REFUSED, EVASION when      DROP_BLOCKED
                                ``tcp_evasion``
EL_RETX_CONFLICT                EVASION                         DROP_BLOCKED
none (DRAM error)               nothing                         nothing
==============================  ==============================  ==================

4. Egress and drops
-------------------

The egress streamer reads a frame word by word into a four-word buffer and
sends two beats per word with ``m_axis_tuser = {0, port}``. The next cell
comes from the link read beside word 0, so word 0 of the next cell can be
read two cycles later and a frame leaves without gaps while
``m_axis_tready`` is high. Its priority at the link table costs the others
at most every other cycle, because it reads one link per two words, and
the ingress writer likewise. Each cell returns to the free list once its last
word is read. The drop walker follows the chain of a dropped frame with one
link read per cell and returns the cells.

5. Latencies
------------

The latencies below are counted in cycles from the accepting edge and
follow from the pipeline registers. They hold without bank or link
conflicts.

======================================== ===========
Path                                     No conflict
======================================== ===========
read request to response pulse           3
last ingress beat to packet id           5
verdict of an untracked frame to tvalid  12
verdict of a flow's head frame to tvalid 17
queued frame after the one before it     5
verdict of a flow's head frame to unpin  13
======================================== ===========

A read that needs a link access waits for the link table as well as for its
bank, and its worst case follows from the arbitration of section 1. For its
first 8 cycles at the head of its port a read takes turns with the others.
From then on it is aged, and only egress and, at the block-copy port, an
aged payload read can refuse it.

Egress issues a word only while fewer than four words are in its buffer or
on their way to it. A word issued in cycle t enters the buffer in cycle
t + 2 and, unless it ends its frame, is sent as two beats, so it leaves no
earlier than the end of cycle t + 3. A new frame starts in a cycle without
a read. Egress therefore reads in at most five consecutive cycles, and the
cycle after such a run is free of egress.

An aged payload read is granted in the first cycle that egress leaves free.
The next request at the head of the payload port becomes aged only 8 cycles
later, so an aged payload read comes ahead of an aged block-copy read at
most once. The longest refusals are listed in the following table.

====================  ===============  ======  =================  =====
Port                  Turns, not aged  Egress  Aged payload read  Total
====================  ===============  ======  =================  =====
payload (el_dfa)      8                5       0                  13
block copy (el_rsm)   8                10      1                  19
====================  ===============  ======  =================  =====

A request reaches the head one cycle after it is accepted, or one cycle
after the request ahead of it in the queue of two is granted, and its
response pulse follows the grant by two cycles. With W the longest refusal,
a read is answered at most 2W + 3 cycles after it is accepted, 29 cycles at
the payload port and 41 at the block-copy port.

The bound checker asserts the run of five egress reads, both refusal bounds
and both latencies, in the unit tests and in the top-level tests. The
longest latency seen by the unit tests is 12 cycles (``make
test-pbuf-fast``), and aged reads are granted in ``make test-pbuf-random``,
``make test-pbuf-fast`` and ``make test-pbuf-reuse``.

6. Budget
---------

At target 1 the buffer carries about 133 word writes, 133 egress reads and
121 payload reads per 408-cycle period, 0.95 accesses per cycle in total or
0.06 per bank. The 12 frames of the period take 67 cells. The link table
sees 55 writes and 55 egress reads (cells that have a successor) and at most
one read per payload word, 231 accesses or 0.57 per cycle when no payload
read finds its cell remembered. Scanning is bounded by the engines at 12
bytes per cycle, so payload reads stay below 0.45 per cycle with any number
of DFAs, and the table stays below 0.8 per cycle. A dropped frame replaces
its egress reads by the same number of walker reads. The free list RAM sees one
push and one pop per cell (about 0.33 per cycle), and the release pipeline
about three operations per frame against one per cycle. A held frame adds
its place, the place's head release and the answer. A burst of minimum
frames every 4 cycles needs 0.75 operations per cycle.

7. Verification
---------------

``dv/unit/pbuf/tb_el_pbuf.sv`` drives frames from an ingress side and a
re-injection side, enqueues and verdicts in random order across and within
flows, payload and block-copy reads that walk the chains, and random
back-pressure on every output. Held ingress frames take a place and are
answered by a free after their block-copy read or by a refusal, in either
order with the place for a free, and a re-injected frame is sometimes freed
by el_rsm without a place. The reference passes a place when it reaches the
head of its flow's queue and settles the frame once it is answered. The
test learns from the unpin queue of el_pbuf_dispatch which unpin belongs to
a refusal, and checks every unpin's packet id against the reference. Its reference keeps each flow's queue and
blocked bit, updated at each unpin, lifted by a flow end and kept when the
queue empties. When a blocked queue empties the test fills the handle half
of the time, which lifts the block. It checks that every forwarded frame
leaves intact on its port and in its flow's order, that no other frame
leaves, that every read returns the right bytes and next cells, that each
tracked packet is unpinned once, the counters, and that all 2,048 cells are
free and the unit idle at the end. A block verdict pauses new enqueues of
its flow until the queue drains, so that the blocked outcome is exact. One
tracked enqueue in 20 ends its flow (one in 10 in ``test-pbuf-block``).
Half the drops that el_tcp enqueues with their verdict carry the
out-of-window or conflict code instead, and the reference counts each as
DROP_BLOCKED or by its code, by its flow's blocked bit at the unpin. The
conflict code also carries ``tcp_evasion``, as do 15% of the frames that
wait for el_act, and the reference counts EVASION for each of them whose
flow was not blocked at the unpin. A refusal is counted by the blocked bit
that its place saw. 30% of the held frames that el_rsm stores are kept
conflicts, whose free carries the kept bit, and the reference counts EVASION
for each whose place was not blocked. At every EVASION count at a settle the
test takes the packet id from the dispatch stage and checks that the frame's
place and answer have both been sent, that the frame owes the count and that
it was not counted before. At the end it checks that every held frame that
owes EVASION was counted exactly when its place was not blocked.
``test-pbuf-block`` and ``test-pbuf-late`` fail unless a drop of each code
and a conflict meet a block, and ``test-pbuf-block`` and
``test-pbuf-order`` unless a refusal and a kept conflict do as well.
``test-pbuf-random``, ``test-pbuf-block`` and ``test-pbuf-order`` fail
unless a refusal arrives before its place leaves and a free before its
place is enqueued. The bound checker keeps a copy of the
link table and checks that the next cell remembered by each read port
always equals it. It also checks that el_rsm marks only the free of a
stored hold, that the mark reaches the answer's release record, and that
the settle of a stored hold counts EVASION in the next cycle exactly when
the hold is a kept conflict whose place was not blocked. The tests are
listed in the following table.

====================== ==========================================================
Target                 Run
====================== ==========================================================
test-pbuf-random       1,500 frames, 8 flows, 80% valid and 85% ready
test-pbuf-full         700 large forwarded frames, egress stalled for 30,000
                       cycles, ingress must be held back by the full buffer
test-pbuf-block        3,000 frames on 2 flows with 25% block verdicts, forward
                       verdicts behind a block must be dropped, and a flow
                       end must lift a block ahead of queued frames, a frame
                       must enter an empty queue behind a block, and a handle
                       fill must lift a block
test-pbuf-reset        reset after 3,000 cycles of traffic, then 600 frames
test-pbuf-fast         1,500 frames without idle cycles on any channel
test-pbuf-reuse        6,000 frames with rare block-copy reads, so that the
                       cell remembered by that read port is freed and taken
                       again, which must happen at least once
test-pbuf-late         1,500 frames on one flow in rounds of five: a block, a
                       frame with el_tcp's forward verdict and one with a
                       forward verdict from el_act, both held back from the
                       block verdict until the block frame has left the
                       queue, a frame that ends the flow in every other
                       round and a coded drop of el_tcp in the others, and
                       one after it. The frame with el_act's verdict is a
                       conflict in every third round
test-pbuf-order        1,600 frames on one flow in rounds of eight, offered
                       in this order: a frame that waits for el_act, a held
                       frame refused only after the next frame, a block
                       frame, a held frame refused behind it, a kept
                       conflict behind it, a frame that ends the flow, a
                       kept conflict after the end and a held frame that
                       el_rsm stores. Neither kept conflict is released.
                       In even rounds the first is answered before its
                       place is sent and the second after it, and in odd
                       rounds the other way round. The test fails unless a
                       refusal ahead of the block frame arrives while the
                       block verdict is pending, and unless kept conflicts
                       reach the dispatch stage answer first and place
                       first, each clear of a block and behind one
test-pbuf-asap7        1,000 frames over the ASAP7 macro models
====================== ==========================================================

The flow queue table is cleared during the 2,048 cycles after reset. The
verdict channels hold their ready low until then, while ingress is open.
