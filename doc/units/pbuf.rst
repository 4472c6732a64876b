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
cells of a frame spread over the banks as the free list hands them out. Each
data bank has a link bank beside it (128 entries of 11 bits) that holds the
next cell of every cell of the bank. Both are accessed under the same grant,
so every word read also returns the next cell.

Each bank grants one request per cycle. The egress streamer has fixed
priority, and the two writers, the two read ports and the drop walker share
a round-robin arbiter per bank. A request that loses keeps its place and
retries in the next cycle.

The tables below the data store are listed in the following table.

================== ============= ======================================================
Table              Size          Use
================== ============= ======================================================
data banks         16 x 256x256  frame bytes, one SRAM macro per bank
link banks         16 x 128x11   next cell, flops behind the RAM wrapper (1,408 bits each)
free list          2048 x 11     returned cells, circular queue in one-port SRAM
frame information  2048 x 16     length and port by packet id, one-port SRAM
flow queues        2048 x 13     busy, blocked and tail packet by flow handle, 1R1W
next packet        2048 x 11     next packet of the flow queue by packet id, one-port
packet state       2048 x 16     flow, verdict, verdict known, tracked, head, 1R1W
================== ============= ======================================================

2. Writing frames
-----------------

Ingress beats are paired into words. Re-injected words from el_rsm arrive
whole, and every word but the last must carry 32 bytes. Each writer takes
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
packet id on ``prs_id`` or ``rsm_id``, one cycle later.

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
the bit and drops the packet. The bit clears when the queue becomes empty.
Every tracked packet that leaves, sent or dropped, sends one unpin of its
flow. Untracked packets leave as soon as their verdict is known.

The verdict channels follow the rules below, which the bound checker
asserts.

#. el_tcp names a stored packet that no channel has named yet.
#. el_act sends exactly one verdict for a packet that el_tcp enqueued
   without a verdict, after el_tcp's transfer of that packet.
#. el_prs and el_rsm name stored packets that el_tcp never names, and
   el_rsm always frees.

el_tcp has priority over el_act at the pipeline input, so an enqueue and a
verdict accepted in the same cycle are applied in that order. el_tcp must
therefore complete its transfer to el_pbuf no later than it hands the
packet's first range to el_disp. A forward verdict from el_act or el_prs
sends the frame, and drop, block and free return its cells. Block on an
untracked packet acts as drop.

4. Egress and drops
-------------------

The egress streamer reads a frame word by word into a four-word buffer and
sends two beats per word with ``m_axis_tuser = {0, port}``. The next cell
comes from the link read beside word 0, so word 0 of the next cell can be
read two cycles later and a frame leaves without gaps while
``m_axis_tready`` is high. Each cell returns to the free list once its last
word is read. The drop walker follows the chain of a dropped frame with one
link read per cell and returns the cells.

5. Latencies
------------

The latencies below are counted in cycles from the accepting edge and
follow from the pipeline registers. The first column holds without bank
conflicts. The worst-case read latency adds at most 16 cycles
of bank waiting, because the egress streamer can take at most 4 plus half
of the waiting cycles and each other requester is granted at most once
ahead.

======================================== =========== ==========
Path                                     No conflict Worst case
======================================== =========== ==========
read request to response pulse           3           19
last ingress beat to packet id           5           22
verdict of an untracked frame to tvalid  12          --
verdict of a flow's head frame to tvalid 17          --
queued frame after the one before it     5           5
verdict of a flow's head frame to unpin  13          --
======================================== =========== ==========

6. Budget
---------

At target 1 the buffer carries about 133 word writes, 133 egress reads and
121 payload reads per 408-cycle period, 0.95 accesses per cycle in total or
0.06 per bank. Drops add one link read per cell. The free list RAM sees one
push and one pop per cell (about 0.33 per cycle), and the release pipeline
about three operations per frame against one per cycle. A burst of minimum
frames every 4 cycles needs 0.75 operations per cycle.

7. Verification
---------------

``dv/unit/pbuf/tb_el_pbuf.sv`` drives frames from an ingress side and a
re-injection side, enqueues and verdicts in random order across and within
flows, payload and block-copy reads that walk the chains, and random
back-pressure on every output. Its reference keeps each flow's queue and
blocked bit, updated at each unpin, and checks that every forwarded frame
leaves intact on its port and in its flow's order, that no other frame
leaves, that every read returns the right bytes and next cells, that each
tracked packet is unpinned once, the counters, and that all 2,048 cells are
free and the unit idle at the end. A block verdict pauses new enqueues of
its flow until the queue drains, so that the blocked outcome is exact. The
tests are listed in the following table.

====================== ==========================================================
Target                 Run
====================== ==========================================================
test-pbuf-random       1,500 frames, 8 flows, 80% valid and 85% ready
test-pbuf-full         700 large forwarded frames, egress stalled for 30,000
                       cycles, ingress must be held back by the full buffer
test-pbuf-block        1,200 frames on 2 flows with 25% block verdicts, forward
                       verdicts behind a block must be dropped
test-pbuf-reset        reset after 3,000 cycles of traffic, then 600 frames
test-pbuf-fast         1,500 frames without idle cycles on any channel
test-pbuf-asap7        1,000 frames over the ASAP7 macro models
====================== ==========================================================

The flow queue table is cleared during the 2,048 cycles after reset. The
verdict channels hold their ready low until then, while ingress is open.
