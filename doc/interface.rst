.. ============================================================================
.. interface.rst : ports, registers, memory structures and behaviour
.. ============================================================================

Elster-DPI interface specification
==================================

1. Design
---------

Elster-DPI inspects one 50GbE port inline. Frames enter on a 128-bit AXI4-Stream
slave, are stored on chip, classified to a bidirectional TCP or UDP flow and
checked against the flow's TCP sequence state. New in-order stream bytes are
scanned by delta-DFA engines against up to four DFAs of the active rule
generation. Each frame then leaves on a 128-bit AXI4-Stream master in the
sequence order of its flow, or is dropped. Flow contexts, held out-of-order
segments, the event ring and rule images live in DRAM behind one 256-bit AXI4
master. Software configures the block through APB4 and is told of events
through one interrupt.

The block has one clock (600 MHz in the reference flow) and one active-low
asynchronous reset. The APB port runs on the same clock.

2. Ports
--------

2.1 Signal list
~~~~~~~~~~~~~~~

The block has the ports listed in the following table. Directions are seen
from the block.

==================== ====== ======= =================================================
Signal               Dir    Width   Description
==================== ====== ======= =================================================
clk                  in     1       clock
rst_n                in     1       asynchronous reset, active low
s_axis_tvalid        in     1       ingress beat valid
s_axis_tready        out    1       ingress beat accepted
s_axis_tdata         in     128     ingress data, byte 0 of the beat in bits 7:0
s_axis_tkeep         in     16      byte enables (contiguous from bit 0)
s_axis_tlast         in     1       last beat of a frame
s_axis_tuser         in     5       bits 3:0 port number, bit 4 MAC error (valid with tlast)
m_axis_tvalid        out    1       egress beat valid
m_axis_tready        in     1       egress beat accepted
m_axis_tdata         out    128     egress data
m_axis_tkeep         out    16      byte enables
m_axis_tlast         out    1       last beat of a frame
m_axis_tuser         out    5       bits 3:0 port number of the ingress frame, bit 4 zero
m_axi_aw*            out    --      write address: awid 8, awaddr 40, awlen 8, awsize 3, awburst 2
m_axi_w*             out    --      write data: wdata 256, wstrb 32, wlast
m_axi_b*             in     --      write response: bid 8, bresp 2
m_axi_ar*            out    --      read address: arid 8, araddr 40, arlen 8, arsize 3, arburst 2
m_axi_r*             in     --      read data: rid 8, rdata 256, rresp 2, rlast
apb_psel .. pprot    in     --      APB4: paddr 12, pwdata 32, pstrb 4, pprot 3
apb_pready           out    1       transfer complete
apb_prdata           out    32      read data
apb_pslverr          out    1       error response
irq                  out    1       interrupt, level, active high
==================== ====== ======= =================================================

2.2 Stream ports
~~~~~~~~~~~~~~~~

A frame is carried without its FCS. Every beat but the last has all 16 bytes
valid, and the last beat has 1 to 16 valid bytes from byte 0. The MAC error
bit is sampled with tlast. Frames of 14 to 2,048 bytes are processed. Longer
frames are malformed (section 7.2). Egress frames are byte-for-byte the
ingress frames. Frames of different flows may leave in any order, and frames
of one flow leave in the order given in section 7.4.

2.3 DRAM port
~~~~~~~~~~~~~

Every burst is INCR with 32-byte beats (awsize and arsize 5), and no burst
crosses a 4 KiB boundary. Every write beat has full strobes except the
signature-entry write of a flow-table write-back (client 0). That write is
one beat whose strobe covers exactly one 8-byte entry, bytes 8i to 8i+7 of
the bucket's signature block, and the memory must keep the other bytes. The ID names the client in
bits 7:6, as shown below, and the client's own tag in bits 5:0, of which the
clients other than the flow table use bits 4:0 and keep bit 5 low. Read data of
different IDs may return in any order. Read data and write responses of one
ID return in request order.

====== ====================== ================================================
Client Unit                   Traffic
====== ====================== ================================================
0      flow table             signature blocks, slots, table clear
1      reassembly store       held frames, segment lists, free-block stack
2      event ring             event records (writes only)
3      rule-image DMA         generation images (reads only)
====== ====================== ================================================

No client reads an address to which it has a write whose response has not
returned. A response other than OKAY is an error (section 10.3).

AXI4 cannot abandon a write burst, so the block's reset must also reset the
block's port of the memory interconnect. While rst_n is low the interconnect
drops every transaction of the block, and after reset the block expects no
response to a request it made before.

2.4 Register port
~~~~~~~~~~~~~~~~~

APB4 transfers complete with one wait state or more. Accesses must be 32-bit
aligned words; pstrb is ignored for reads. A write with pstrb other than 4'hF
writes the enabled bytes only. An access to an unused offset reads zero, is
ignored when written, and answers with pslverr. pprot is ignored.

3. Memory structures
--------------------

3.1 Sizes
~~~~~~~~~

The flow capacity ``F`` is ``2^FLOWS_LOG2`` (a top-level parameter from 16 to
24, default 20). The DRAM structures and their sizes are given in the
following table. Each base register must be aligned to 4 KiB, and the
structures must not overlap.

================== =================== ========================================
Structure          Base register       Size
================== =================== ========================================
signature array    SIG_BASE            ``F/2`` buckets of 32 bytes
slot array         SLOT_BASE           ``2F`` slots of 128 bytes
segment lists      LIST_BASE           ``2F`` records of 64 bytes
block pool         BLOCK_BASE          BLOCKS blocks of 2,048 bytes
free-block stack   STACK_BASE          BLOCKS entries of 4 bytes
event ring         RING_BASE           ``2^RING_SIZE_LOG2`` records of 32 bytes
generation image   RULE_SRC            section 9.4
================== =================== ========================================

3.2 Flow table
~~~~~~~~~~~~~~

The flow table is a two-choice cuckoo table of ``F/2`` buckets with four slots
each, so it has twice as many slots as flows. Bucket ``b`` owns slots ``4b``
to ``4b+3`` and the signature block at ``SIG_BASE + 32b``. Its entry ``i``
(bytes ``8i`` to ``8i+7``) describes slot ``4b+i`` as listed in the following
table.

=========== ======== ====================================================
Field       Bits     Meaning
=========== ======== ====================================================
fingerprint 47:0     48-bit fingerprint of the flow's key
age         55:48    aging epoch of the last write-back
gen         56       rule generation slot of the flow
written     57       bytes 64 to 127 of the slot hold a context written
                     for this flow
held        62       the flow has held segments
valid       63       the slot holds a flow
=========== ======== ====================================================

Slot ``s`` is at ``SLOT_BASE + 128s``. Bytes 0 to 63 hold the canonical key
(section 8.1) from bit 0, zero-padded, and bytes 64 to 127 hold the flow
context (section 8.6). An insert writes bytes 0 to 63 only and an entry
with written clear, so bytes 64 to 127 of a new flow's slot hold the data of
an earlier flow until the flow is first written back from the cache. A
write-back writes the context and then its entry with written set. A lookup
never returns bytes 64 to 127 of an entry whose written bit is clear
(section 10.3). A flow is stored in bucket ``b1`` or ``b2`` of its key
(section 8.2). Fingerprints are unique within the two buckets of a flow.

3.3 Reassembly store
~~~~~~~~~~~~~~~~~~~~

A held segment is stored in one block: word 0 (bytes 0 to 31) is a segment
header and bytes 32 onward hold the whole frame. A frame above 2,016 bytes is
never held. The segment header is laid out as in the following table.

=============== ========= ==============================================
Field           Bits      Meaning
=============== ========= ==============================================
seq             31:0      sequence number of the first payload byte
frame length    43:32     frame length in bytes
payload offset  54:44     offset of the first payload byte in the frame
payload length  66:55     payload bytes
flags           74:67     TCP flags
dir             75        direction bit of the frame
port            79:76     ingress port
ack             111:80    acknowledgment number of the frame
kept            112       conflicting segment held under POLICY.EVASION_FWD
=============== ========= ==============================================

The segment list of the flow in slot ``s`` is the 64-byte record at
``LIST_BASE + 64s``. It holds eight 64-bit entries, each as below. Valid
entries of one direction are sorted by sequence number (modulo ``2^32``
relative to the direction's next expected number).

======== ========= =================================================
Field    Bits      Meaning
======== ========= =================================================
block    14:0      block index
dir      15        direction
length   27:16     payload length
valid    28        entry in use
fin      29        segment carries a FIN after its payload
seq      63:32     sequence number of the first payload byte
======== ========= =================================================

The free-block stack holds 32-bit block indices at ``STACK_BASE + 4k``.
Initialization writes index ``k`` at position ``k`` for every block. Its top
and an on-chip cache are not visible to software.

3.4 Event ring
~~~~~~~~~~~~~~

The event ring holds ``2^RING_SIZE_LOG2`` records of 32 bytes at
``RING_BASE + 32i``. The hardware writes record RING_HEAD and then advances
RING_HEAD, only after the write response. Software reads records from
RING_TAIL and advances RING_TAIL. The ring is full when ``RING_HEAD + 1``
equals RING_TAIL modulo the size, so one record is never used. Section 10
gives the record.

4. Registers
------------

The register map and the event record types are generated, with the C
header ``sw/el_regs.h``, from ``sw/el_regs.csv`` and ``sw/el_events.csv`` by
``sw/gen_regs.py`` (``make regs``). Access types are RO (read only), RW (read
and write), W1C (write one to clear) and W1S (write one to set, reads zero).
Every register resets to the value listed. Bits that no field covers read as
zero and are ignored when written. VERSION reads 1.0 (MAJOR 1, MINOR 0) for
the register map given here. A POLICY change applies to frames whose flow
lookup completes after the write. The table below is the generated register
list.

.. include:: registers.inc.rst

The counters are 64 bits wide at offsets ``0x100 + 8n``. Reading the low word
captures the high word, and the next read of the high word returns the
captured value. Counters wrap and are not cleared by reads. Section 11 gives
the rules that tie the drop counters together.

5. Initialization and reset
---------------------------

5.1 Reset
~~~~~~~~~

While rst_n is low, s_axis_tready and m_axis_tvalid are low, no AXI request
is issued, and the APB port holds pready low, so a transfer started in reset
completes after reset ends. No RAM content is relied on after reset.

rst_n must be asserted synchronously to clk while the MAC, the host or the
APB master is active, because s_axis_tready, m_axis_tvalid and the AXI valid
outputs fall with it at once. It may be released at any time.

The MAC and the host are not reset with the block. Their view is as follows:

* A frame whose beats had started entering when rst_n fell is lost. After
  reset the block accepts beats and discards them up to and including the
  first beat with tlast, and counts one RESET_DISCARD. These beats are
  accepted even while initialization runs.
* A frame that was partly sent on m_axis when rst_n fell is never completed.
  The host sees its first beats without tlast, followed by the first beat of
  the next frame the block sends. The host (or the integration, by resetting
  the host's receive path with the block) must discard such a frame.
* The DRAM view is given in section 2.3.

5.2 Initialization
~~~~~~~~~~~~~~~~~~

After reset, STATUS.READY is 0 and s_axis_tready is low except for the
discard of section 5.1. Software programs the base addresses, sizes and
policies and then sets CTRL.ENABLE. The hardware clears every signature entry
(valid 0) and writes the free-block stack, with STATUS.INIT_BUSY set. Then it
sets STATUS.READY and accepts frames. Registers that describe DRAM structures
must not change while CTRL.ENABLE is 1. Clearing CTRL.ENABLE has no effect
other than on the next initialization, which needs a block reset.

5.3 Quiesce
~~~~~~~~~~~

Setting CTRL.QUIESCE stops ingress at the next frame boundary. Frames already
accepted are processed and sent or dropped, and every DRAM transaction
completes. STATUS.IDLE is then 1. While CTRL.QUIESCE is set, the aging sweep
and the hold timers start no new work, so STATUS.IDLE stays 1 once it is set,
and held segments stay held. Clearing CTRL.QUIESCE opens ingress again, and
the sweep and the timers resume where they stopped, so a hold timeout that
fell due meanwhile is applied then.

6. Rule generations
-------------------

6.1 Loading
~~~~~~~~~~~

A rule set is loaded as a generation image (section 9.4) by the rule-image
DMA. Software writes RULE_SRC and sets RULE_CTRL.START. The block has two
generation slots. The DMA picks the slot that holds no loaded generation, or
the slot that is loaded but no longer in use (section 6.2). When neither is
free, the load waits (RULE_STATUS.BUSY stays 1) until the older generation
is freed, unless RULE_CTRL.REPLACE is set. A load may be started as soon as
GEN_FLOWS of the older slot reads zero, because the wait covers the scan of
the ended flows' last bytes. The image's rule words must not overlap the rule
words of the generation still in use, or the load ends with
RULE_STATUS.ERROR. A bad magic number or version also ends with ERROR. At the
end of a good load the slot becomes RULE_STATUS.CURRENT, RULE_STATUS.DONE is
set, and a RULE_LOADED event is written. RULE_CTRL.START while BUSY is 1 is
ignored.

6.2 Use
~~~~~~~

A flow takes the current generation when it is created or restarted by a
SYN. Existing flows keep their generation until they end. GEN_FLOWS of a
slot counts its live flows. A flow leaves the count when flow tracking
ends it or the aging sweep removes it, and the scan of its last frames can
still be pending at that point. A generation is free when no live
flow holds it and no scan range of it is left anywhere in the block, either
queued ahead of the dispatcher, waiting in it, or in an engine. Every byte
of a flow is therefore scanned with its own generation's DFAs, even when
GEN_FLOWS has read zero long before its last range reaches an engine.

In replace mode the DMA waits until no job of the generation in use is in
flight, then overwrites it. Every flow of the replaced generation moves to
the new one at its next job, with its DFA states restarted from the start
state.

The restart holds however many replace loads of its slot a flow has been
idle through. Each slot has 64 image numbers, and a replace load gives the
slot a new one. DFA states saved in a flow context are resumed only under
the image number they were saved with. A number under which a job of the
slot ran is not given again until the slot has held no live flow
(GEN_FLOWS of the slot reads zero) and no range of it has waited ahead of
the engines, so no state of an earlier image is ever resumed. When all 64 numbers have been used in this way, a replace load
into the slot waits (RULE_STATUS.BUSY stays 1), as a normal load does,
until the slot holds no live flow. This can first happen at the 64th
replace load of a slot, when jobs of the slot ran under every earlier image
and at least one flow of the slot stayed live throughout.

While the DMA waits in replace mode, the scan of both generation slots
pauses once a frame of the replaced generation reaches the dispatcher.
Frames of flows of the other slot wait behind it until the image has been
loaded, up to about 126,000 cycles (210 microseconds) with four DFAs and
2,048-byte frames. Frames are still taken into the packet buffer meanwhile,
and s_axis is held back once it is full.

7. Frame processing
-------------------

7.1 Classes
~~~~~~~~~~~

The parser reads Ethernet, up to two VLAN tags (TPID 0x8100 or 0x88A8), IPv4
with options, and IPv6 with up to four hop-by-hop, routing and
destination-options headers. A fifth extension header makes the frame
malformed. Every frame falls in one of the classes below.

=================== =============================================================
Class               Frames
=================== =============================================================
tracked TCP         IPv4 or IPv6, unfragmented, protocol 6, headers and checksums good
tracked UDP         IPv4 or IPv6, unfragmented, protocol 17, headers and checksums good
uninspected         non-IP, other protocols, IPv4 fragments, IPv6 fragment header
error               MAC error, bad IPv4 header checksum, bad TCP or UDP checksum,
                    truncated or inconsistent headers, frame above 2,048 bytes
=================== =============================================================

Uninspected frames are forwarded and counted (UNINSPECTED). Error frames are
dropped and counted by reason, unless POLICY.PARSE_ERR_FWD is set, in which
case they are forwarded uninspected (and counted by reason and as
UNINSPECTED). A frame above 2,048 bytes is always dropped (DROP_MALFORMED),
because the packet buffer keeps at most 2,048 bytes of a frame. A UDP
checksum of zero over IPv4 means no checksum. A checksum is good when the
one's complement sum over the covered bytes, the checksum field included, is
0xFFFF. Over IPv6 with a routing header that has segments left, the
destination address of the key and of the transport pseudo-header is the
final destination (RFC 8200, section 8.1). It is the first address of the
last routing header with segments left above 0 (segment list [0] of type 4,
the home address of type 2). A frame whose routing header of another type, or
shorter than 24 bytes, has segments left above 0 is malformed. The payload of a tracked frame is
given by the IP length fields, and for UDP by the UDP length, so Ethernet
padding is not payload.

7.2 Verdicts
~~~~~~~~~~~~

A tracked frame gets one verdict: forward, drop, or block. Block drops the
frame and every later frame of the flow, in both directions, until the flow
ends. The verdict comes from the first rule of the list below that applies.

#. The flow is blocked: drop (DROP_BLOCKED).
#. The flow table refused the flow (section 8.3): forward uninspected, or drop
   when POLICY.TABLE_FULL_DROP is 1 (DROP_TABLE_FULL).
#. The frame is held (section 8.5): no verdict until it is released.
#. The frame carries no new in-order byte (pure ACK, full retransmission,
   empty UDP datagram): forward. A full retransmission is counted RETRANS,
   and one of dropped bytes is dropped (section 8.4).
#. The frame conflicts with held bytes (section 8.5): drop, unless
   POLICY.EVASION_FWD is 1.
#. Otherwise the frame's new bytes are scanned, and the most severe action of
   the rules that matched in them applies: block, then drop, then forward.
   Report-only rules and no match forward the frame.

A block takes effect for every frame of the flow that follows the block frame
in flow order, whether that frame arrived before or after the block verdict,
and such a frame has no match reports. A SYN that starts a new connection
(section 8.4) on a flow whose old connection is blocked, or whose block verdict
is still pending ahead of it, is dropped and counted DROP_BLOCKED like every
frame behind the block, and it has no match reports. It still starts the new
connection in flow tracking, so the new connection is not blocked and a
retransmission of that SYN without payload is forwarded.

Payload carried by that SYN belongs to the new connection's stream and is
marked dropped there (section 8.4). ``N`` passes it, and a later segment that
carries any of its bytes again, the retransmitted SYN included, is dropped and
counted RETRANS. The outcome is the same whether or not the block verdict was
known when the SYN arrived. Flow tracking cannot see a pending verdict, so it
cannot leave the payload for a retransmission to scan, and a retransmission
forwarded unscanned would carry bytes that never had a verdict of their own.
When the verdict was pending, the payload may have been scanned before the
SYN was dropped, and SCAN_BYTES then counts it.

7.3 Match reports
~~~~~~~~~~~~~~~~~

Every match of a rule in a frame's scanned bytes is counted (MATCHES). The
first four matches of a frame, in order of stream offset, each write a MATCH
event, and the fourth carries the overflow flag when the frame had more.
Matches of several DFAs at the same offset are ordered by DFA index, then
rule id.

7.4 Output order
~~~~~~~~~~~~~~~~

Frames of one flow leave in the order in which the flow tracking accepted
them, which is sequence order for each direction: a held frame leaves after
the frames that fill the gap before it. Frames of both directions of a flow
share this order. Uninspected, error-forwarded and refused frames have no
flow order and leave as soon as they are stored. No frame is duplicated, and
a frame is lost only by a counted drop or as a held frame freed without a
count (section 11).

8. Flow tracking
----------------

8.1 Canonical key
~~~~~~~~~~~~~~~~~

A flow is named by its canonical key. Its two ends are (source address,
source port) and (destination address, destination port). IPv4 addresses are
zero-extended to 128 bits. Over IPv6 with a routing header that has segments
left, the destination address is the final destination (section 7.1). The end
that is lower, comparing the address and
then the port as unsigned numbers, is the lo end. The key is laid out as in
the following table. A frame whose source is the hi end has direction 1,
otherwise 0.

=========== ========== ============================
Field       Bits       Contents
=========== ========== ============================
port hi     15:0       port of the hi end
port lo     31:16      port of the lo end
address hi  159:32     address of the hi end
address lo  287:160    address of the lo end
protocol    295:288    6 or 17
ipv6        296        1 for IPv6
=========== ========== ============================

8.2 Hashes
~~~~~~~~~~

The bucket hash, the 48-bit fingerprint and the second bucket are defined in
the flow key unit document (el_fkey), section 4, with
HASH_SEED_LO seeding the bucket hash and HASH_SEED_HI the fingerprint.

8.3 Flow creation and refusal
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A TCP SYN (SYN set, ACK clear or set) or any UDP datagram of an unknown flow
creates the flow. A TCP frame without SYN of an unknown flow follows
POLICY.UNTRACKED: 0 creates the flow from this frame (its sequence number is
taken as the next expected), 1 forwards it uninspected, 2 drops it; both
count UNTRACKED. A new flow is inserted into a free slot of ``b1`` or ``b2``.
When both buckets are full, the kick-out engine searches a breadth-first
tree of at most 32 buckets rooted at the flow's two buckets and moves flows
along the shortest path it finds. A flow held in the flow cache or with held
segments is never moved. When the search finds no free entry, or when a
stored flow in either
bucket has the same fingerprint and a different key, the flow is refused
(TABLE_FULL, event TABLE_FULL) and its frames follow POLICY.TABLE_FULL_DROP.
A refused flow is looked up again with each later frame.

A search that finds no path is remembered by the pair of buckets of its
flow, for the 32 latest such pairs. A new flow whose two buckets are a
remembered pair, both still full, is refused without a search, so later
frames of a refused flow cost one lookup each. A pair is forgotten when a
signature block of either bucket is written other than by an insert (a
write-back, a delete, aging or a kick-out move), and between 3 x 2^18 and
4 x 2^18 cycles after its search. A path that opens elsewhere in the table
is therefore used at the latest after that time.

The work of a refusal is bounded by the following rules, so that new flows
arriving at the minimum-frame rate into a full table cost one lookup each
and never hold up other requests.

* At most eight new flows hold the kick-out engine at a time, the one being
  searched for included. A new flow whose two buckets are full and whose
  pair is not remembered is refused without a search when all eight are
  taken.
* Requests are taken in arrival order. A request whose buckets are held by
  earlier ones waits for them without holding up later requests on other
  buckets, so requests that share a bucket are served in arrival order. A
  new flow that waits for the engine does not hold its buckets against later
  requests. Its search reads them again when it starts,
  refuses the flow when a flow with the same fingerprint was stored there
  meanwhile, and stores it without a move in an entry freed there meanwhile
  (the first bucket's lowest free entry before the second's). When the oldest request waiting needs a bucket of a search that
  has not begun to move flows (the new flow's buckets and the buckets the
  search has reached), the search gives way: it ends after its current block
  read or probe.
* A search that gave way, or that skipped a victim only because another
  request held its bucket, runs again once a request has been answered. A
  flow is searched for at most three times, and a third search that ends
  either way refuses it.

These refusals count TABLE_FULL, write the TABLE_FULL event and follow
POLICY.TABLE_FULL_DROP like a refusal without a path, and they are not
remembered. Up to four TABLE_FULL records wait for the event ring without
delaying any answer. A refusal made while four wait writes no record, and
TABLE_FULL still counts it.

8.4 Sequence tracking
~~~~~~~~~~~~~~~~~~~~~

Each direction of a TCP flow has a next expected sequence number ``N``. The
first SYN of a direction sets ``N`` to its sequence number plus one and the
direction's stream base to the same value. Stream offsets of a direction are
``seq - base`` modulo ``2^32``. Comparisons are modulo ``2^32`` (serial
arithmetic). A data segment ``[s, e)`` of a direction, with ``W`` the hold
window (HOLD_WINDOW), is classed as follows.

======================== ===================================================
Condition                Handling
======================== ===================================================
``s == N``               in order: bytes scanned, ``N = e``
``e <= N``               full retransmission: forwarded unscanned (RETRANS)
``s < N < e``            partial: bytes ``[N, e)`` scanned, ``N = e``
``N < s <= N + W``       future: held (section 8.5)
``s > N + W``            out of window: dropped (OUT_OF_WINDOW)
======================== ===================================================

A SYN takes the sequence number before the segment's payload and a FIN the
one after it. A
segment without payload, SYN or FIN (a pure ACK) is forwarded and is never
counted as a retransmission. A SYN whose sequence number equals the one that
set the direction's base (minus one) is a retransmitted SYN and changes
nothing. The first SYN seen in the reverse direction (usually the SYN-ACK)
sets that direction's ``N`` and base. A direction that has seen no SYN takes
``N`` and its base from its first data segment.

A SYN with any other sequence number on a flow that is established or
closing starts a new connection: the held segments are freed, the context is
reset, the connection epoch advances and the flow takes the current
generation. The exception is a SYN that carries ACK on a flow that is not
closing and whose other direction has been seen (a SYN-ACK with a new ISN).
It starts nothing and moves no sequence number. Without payload or FIN it is
forwarded like a pure ACK, and otherwise it is dropped and counted
OUT_OF_WINDOW. A block belongs to its connection, so a forged SYN-ACK must not
be able to start a new one and clear the block. A RST with a sequence number
inside ``[N, N + W]`` of its direction, or a FIN seen from both directions,
ends the flow. The flow's frames still queued leave in order, its held
segments are freed, it is deleted from the table, and a FLOW_END event is
written. Bytes carried by a FIN or RST segment are tracked like any data.
A RST outside ``[N, N + W]`` changes nothing in the flow. One beyond
``N + W`` is dropped and counted OUT_OF_WINDOW even without payload, so that
a blind reset far ahead never reaches the host, and one before ``N`` is
forwarded like a pure ACK.

A retransmission of bytes at or after a byte that the block dropped (by a
rule, a block, an overlap conflict, a hold timeout with the drop policy or a
SYN dropped behind a block) is dropped, not forwarded unscanned, and counted
RETRANS once. This holds also when the retransmission arrives before the
verdict of the frame that dropped those bytes. A partial retransmission
then waits, with the later frames of its flow only, until every frame
accepted before it has its verdict, and is classified against the drops
those verdicts made. A partial retransmission dropped by this rule leaves
``N`` unchanged, so its new bytes are scanned when they arrive again. A full
retransmission does not wait. Flow tracking cannot see the drop, and the
retransmission is dropped when it leaves, after that frame in flow order.
In that window the rule is kept per direction and not per byte: a full
retransmission that arrives before any drop of its direction is known to
flow tracking, and that leaves after a frame of the same direction whose
bytes were scanned and that was then dropped, is dropped and counted
RETRANS, even when all its bytes lie before the dropped
ones. The receiver already holds such bytes. This state ends with the
connection (a flow end or a SYN that starts a new connection).

A UDP datagram is scanned by itself from the start state, its stream offsets
start at 0, and it has no sequence number.

A blocked flow still ends on RST or FINs and writes FLOW_END. Frames that
arrive after the flow ends meet the flow while it is closing and otherwise
the untracked policy, so their classification depends on timing. A frame
without SYN that meets a closing flow follows POLICY.UNTRACKED and counts
UNTRACKED, and creates no flow.

8.5 Held segments
~~~~~~~~~~~~~~~~~

A future segment is held: the whole frame moves to a block of the
reassembly store and enters the flow's sorted list (section 3.3), and
HELD is counted. A flow holds at most eight segments. A segment that would be
the ninth, that finds no free block, whose bytes are all held already, or
that comes in a frame above 2,016 bytes, is dropped (HOLD_REFUSED). So is a
segment that meets a full table of list
records lost to write errors (section 10.3).

A FIN counts as one byte after the segment's payload in these rules, so a FIN
without payload ahead of ``N`` is held like any future segment and released
when ``N`` reaches its sequence number. A FIN whose sequence number is held
already (inside a held segment or on a held FIN) is dropped (HOLD_REFUSED).
A data byte at or beyond the sequence number of a held FIN conflicts with
that FIN. A segment that carries such a byte, in order or future, writes an
EVASION event (its offset field holds the segment's first sequence number),
counts EVASION and is dropped whatever POLICY.EVASION_FWD says.

A payload byte at or beyond the sequence number of a held FIN of the same
direction conflicts with that FIN. A segment with such a byte, in order or
future, writes an EVASION event (its offset field holds the segment's first
sequence number), counts EVASION and is dropped as EVASION under both values
of POLICY.EVASION_FWD, because the held FIN leaves no held byte that could
win. A FIN without payload beyond a held FIN is no conflict.

Bytes received first win. Where a new segment overlaps held bytes, only its
bytes that are not held are kept, and its overlapping bytes are compared with
the held ones. A difference sets the flow's evasion flag, writes an EVASION
event (its offset field holds the segment's first sequence number), counts
EVASION, and drops the segment unless POLICY.EVASION_FWD is 1. With
EVASION_FWD set, a conflicting future segment is held and a conflicting
in-order segment is scanned and forwarded, with the held bytes winning in
both cases.
The compare comes before the hold limits, so a conflict is never hidden by
a full list. A conflicting segment that would be the ninth held one, or that
finds no free block, is handled as a conflict (EVASION event and count, and
dropped as EVASION) when EVASION_FWD is 0. When EVASION_FWD is 1 it still
writes the EVASION event and counts EVASION, but it cannot be held, so it is
dropped as HOLD_REFUSED.
Under EVASION_FWD a conflicting future segment is held only when the bytes it
keeps form one range, that is, when it reaches past no later held segment (a
held segment that starts after the segment's first byte and ends before its
last byte). A conflicting segment that reaches past one is handled like the
ninth: it writes the EVASION event, counts EVASION and is dropped as
HOLD_REFUSED. With EVASION_FWD 0 it is dropped as EVASION like every other
conflicting segment.
Released bytes are not kept, so a retransmission of released bytes is
forwarded unscanned and never compared. An in-order segment that runs into
the lowest held segment is scanned up to it, its overlap is compared in the
same way, and any bytes beyond the held segment are scanned in order as a
further range of the same frame.

When ``N`` reaches the lowest held segment, the held segments that are now in
order are released: each is read back, scanned and sent in sequence order
before any later frame of the flow, and counted RELEASED. Their bytes are
scanned in sequence order. A segment that keeps only part of its bytes takes
the place of its first kept byte in that order, for its scan and its egress
alike, even when it starts on an earlier held segment. A held segment is
never forwarded before its gap is filled, unless the hold timeout applies.

8.6 Flow context
~~~~~~~~~~~~~~~~

The context is 64 bytes, stored in bytes 64 to 127 of the flow's slot. Its
layout is given by the ``EL_CTX_*`` constants and is not needed to use the
block. Software may read it from DRAM for a flow that is not cached, in which
case it may be stale.

8.7 Timers
~~~~~~~~~~

Time is counted in ticks of TICK_DIV cycles. A flow that has held a segment
for HOLD_TIMEOUT ticks without release meets the hold policy: by default the
gap is skipped (the held segments are released, the DFA states of the
direction restart from the start state, the skipped bytes are never scanned
or forwarded later, and a HOLD_TIMEOUT event is written); with
POLICY.HOLD_DROP the held segments are dropped and ``N`` stays, so the gap
and the dropped bytes are taken when they arrive in order. A flow without a
frame for
IDLE_TIMEOUT ticks is aged out: it is deleted from the table (FLOW_AGED)
after its held segments are freed. A timeout and a frame of the same flow are
applied in one order, and a timeout whose condition no longer holds when it
is applied has no effect.

Hold timeouts do not depend on SWEEP_RATE or on whether the flow is kept in
the on-chip flow cache. The hold policy is applied no earlier than
HOLD_TIMEOUT ticks after the segment became the lowest held one, and at most
32,768 clock cycles and one tick later unless egress backpressure holds the
block, also for a flow evicted from the cache while it holds segments. The
hold timeout
of a flow that is not on chip loads its context from the table like a
lookup, and is counted in CACHE_HIT or CACHE_MISS. Every flow can hold segments off chip, up to one per block of
the reassembly store, and no flow or frame waits for a hold timeout to enter
the cache.

9. Scanning
-----------

9.1 Streams and matches
~~~~~~~~~~~~~~~~~~~~~~~

A scan stream is one direction of one flow for one DFA. Every in-order byte
of a TCP direction is scanned exactly once per DFA of the flow's generation,
in stream order, continuing across frames. A UDP datagram, the first bytes of
a connection, the first bytes after a skipped gap and the first bytes after a
generation change start from the DFA's start state.

A rule matches at stream offset ``e`` when some run of stream bytes ending at
byte ``e`` matches its regular expression, and for a rule anchored with ``^``
that run starts at stream offset 0 or at the first byte after a restart (a
skipped gap or a generation change), and for UDP at the first byte of the
datagram. Each rule reports each such offset once. The regular-expression
subset and the compiler are described in the rule image format document,
section 8.

9.2 Match record
~~~~~~~~~~~~~~~~

A match is reported as rule id, flow (slot index), direction and the stream
offset of its last byte modulo ``2^32``.

9.3 Actions
~~~~~~~~~~~

Each rule has a 4-bit action: 0 report, 1 drop the frame, 2 block the flow.
Other values act as report.

9.4 Generation image
~~~~~~~~~~~~~~~~~~~~

The generation image is defined in the rule image format document,
section 7, and the records it holds in sections 1 to 4 of that document.
Its DFA headers come before its rule words, and a load must write them to
the engines in that order.

10. Events and interrupt
------------------------

10.1 Event record
~~~~~~~~~~~~~~~~~

Every event is one 32-byte record, laid out as in the following table.
Unused fields are zero. A RULE_LOADED record carries only its type and
the generation slot flag. An AXI_ERROR record carries its type and the
client in the aux field. The port field is the ingress port in EVASION and
FLOW_END records and zero in the others. The slot field is zero in TABLE_FULL
records.

=========== ========== =============================================================
Field       Bits       Contents
=========== ========== =============================================================
type        7:0        record type, listed with its value in section 4
flags       15:8       bit 8 direction, bit 9 overflow, bit 10 generation slot,
                       bit 11 the frame was dropped
rule        31:16      rule id (MATCH)
slot        63:32      slot index of the flow
offset      95:64      stream offset (MATCH), sequence number (EVASION, HOLD_TIMEOUT)
time        127:96     tick count when the record was written
aux         159:128    MATCH: DFA index; TABLE_FULL: bucket b1; AXI_ERROR: client
port        163:160    ingress port of the frame (EVASION, FLOW_END)
=========== ========== =============================================================

10.2 Interrupt
~~~~~~~~~~~~~~

The pending count is the number of records between RING_TAIL and RING_HEAD.
IRQ_STATUS.EVENT is set while the pending count is at least IRQ_THRESHOLD,
unless IRQ_THRESHOLD is 0. While records are pending below the threshold (or
at all when IRQ_THRESHOLD is 0), a holdoff timer runs. It starts when records
come to wait below the threshold, sets IRQ_STATUS.EVENT at the IRQ_HOLDOFF-th
tick after its start (the first tick when IRQ_HOLDOFF is 0), and then starts
again, so records left unread set EVENT again every IRQ_HOLDOFF ticks after
software clears it. The timer stops when the ring empties or the pending
count reaches the threshold.

The timer does not depend on how the records came to wait. A record written
before CTRL.ENABLE (the RULE_LOADED record of a load made before the enable,
for example), the first record written into an empty ring, and records left
unread by a RING_TAIL write all start it in the same way as records written
later. The event ring, its counts and the interrupt work the same before and
after CTRL.ENABLE.

IRQ_STATUS.ERROR is set with any bit of ERR_STATUS. irq is high while any
IRQ_STATUS bit is set with its IRQ_MASK bit. A write of one to an IRQ_STATUS
bit clears it, and a set condition in the same cycle wins. A full ring drops
new events and counts EVENTS_LOST.

10.3 Errors
~~~~~~~~~~~

An AXI response other than OKAY sets ERR_STATUS.AXI_READ or AXI_WRITE, records
the client in ERR_ADDR_CLIENT (first error only, until ERR_STATUS is
cleared), counts AXI_ERRORS, and writes an AXI_ERROR event while the ring is
reachable. The frame or flow whose data was affected is dropped (flow table
or reassembly read) or loses the affected update. A flow-table read error
drops the frame whose lookup it answers, and later frames of the flow that
waited on that lookup look the flow up again.

After a failed write of the signature clear the table is undefined, and
software must reset the block and initialize it again.

A failed flow-table write of a new flow's entry is written again, up to
four attempts in all, so one error costs neither the frame nor the flow.
When all four attempts fail, or when a write of a kick-out move fails, the
entry is cleared and the flow is refused as in section 8.3: TABLE_FULL is
counted, the TABLE_FULL event is written and the frame follows
POLICY.TABLE_FULL_DROP. A write error therefore never drops a frame without
a drop counter.

A failed context write of a flow's write-back is written again, together
with the flow's signature entry, up to four attempts in all, so one error
costs no update. A failed entry write whose context write passed is written
again alone, up to four more times. When all four attempts of the context
write fail, the flow keeps its entry and slot, and the entry is written with
written clear, held and gen as the context gives them, up to four attempts.
The write-back completes as usual, and AXI_ERRORS counts each failed
response. The flow has then lost its state.

The flow also loses its state when the failed writes leave its entry unable
to say so: a context write passed but no entry write did, or neither a
context write nor an entry write with written clear passed. The entry in
DRAM then keeps an earlier value, or has written set over bytes 64 to 127
that the flow did not write. The block keeps such a slot on chip, with the
gen and held of the last failed write-back of the slot, in a table of eight
lost slots. A lost slot is handled as an entry with written clear and with
the gen and held kept for it, until a later write-back of the flow records
the flow or its loss in DRAM, the flow is deleted, or a new flow is written
into the slot. The aging sweep loads an expired lost slot through the flow
cache, a hold timeout of a flow in a lost slot uses the held kept for it,
and a kick-out never moves one. Initialization empties the table.

While all eight places are taken, a write-back in that state whose slot is
not in the table writes its entry again until a write passes or a place
frees. Requests on its bucket wait meanwhile, and so do requests that share
a bucket with a waiting request. Once eight flow-table requests wait, every
later flow-table request waits too, and ingress stops once the flow cache
has no free miss entry. The aging sweep stops at that bucket. Everything
goes on once a write passes or a place frees. Under write errors that
persist, the block therefore waits for as long as they last, as the
reassembly store does for its kept records.

A lookup of a flow whose entry has written clear, or whose slot is a lost
slot, finds the flow in its slot with a new context, whatever its create bit
and POLICY.UNTRACKED. Its next frame is handled as the first frame of a new
flow (a TCP frame without SYN takes its sequence number as the next
expected, as under POLICY.UNTRACKED 0): its TCP state, DFA states and
BLOCKED bit start afresh. The rule-set generation of the lost flow's last
write-back is released, FLOW_INSERT does not count the flow, and segments
that it held are freed, not returned to it.

A lost flow whose entry or lost slot has held set is loaded through the flow
cache like an aged flow (section 8.7) as soon as its write-back ends, without
waiting for a frame. Every segment of its list in both directions is freed,
and its blocks return to the pool, its generation is released, and the flow
is deleted and counted in FLOW_AGED. A flow that is cached again meanwhile
keeps its context, and nothing is freed. The aging sweep ages a lost flow
like any other. A flow whose write fails therefore loses its state, and
never takes on the state of another flow.

Each read beat and each write response with an error counts once in
AXI_ERRORS. An error that arrives while an AXI_ERROR record still waits to
enter the ring shares one further record, which names the first client. An
error of the event ring's own writes writes no AXI_ERROR record.

When the write of an event record fails, RING_HEAD stays on that record. The
record is lost, together with every record accepted by the ring writer up to
the cycle of the error response, and each is counted in EVENTS_LOST. The
next record is written at RING_HEAD. Software therefore never reads a record
whose write failed.

The reassembly store handles its errors as follows. A segment is listed
only after the writes of its block are answered, so a failed block write
drops the frame of its hold and the block returns to the pool. A failed
block read of a release drops that held segment, which is neither scanned
nor forwarded, and the expected sequence number passes over it. A list
record read is tried up to four times. When every try fails, the command
loses its effect and the record in DRAM is left as it was: a hold drops its
frame, a compare drops its frame, a release or skip takes nothing and
reports no segment held in its direction, and a FREE frees nothing. A read
error of held bytes during a compare drops the frame that was compared.

Every command that changes a segment list writes the whole record and waits
for its write response before it goes on. A failed list write is written
again, up to four attempts in all, so one error costs only time. The command
takes effect only after an OKAY response: a hold then frees the frame's
cells and counts HELD, a release or skip re-injects its segments, and a FREE
returns its blocks to the pool. When all four attempts fail, the record in
DRAM is undefined and the command loses its effect as for a list read
error: a hold drops its frame, a release or skip takes nothing and reports
no segment held in its direction, and a FREE frees nothing. The blocks that
the record may still list, the block of the hold among them, leave the pool
until the next initialization. The store keeps the slot of such a record, up
to four slots. Every later command of that flow is then handled as if the
record could not be read, without reading it, until a hold of the flow that
holds nothing writes the record afresh and receives an OKAY response.

While four slots are kept, the record of any other flow is never given up.
A hold of such a flow is refused as when no block is free, and is dropped as
HOLD_REFUSED. A release, skip or FREE of such a flow writes its record again
until a write is answered OKAY, so it waits for as long as the write errors
last, and the later commands of that flow wait as well, and so may commands
of other flows. No command therefore reads a
record whose writes failed, a block is never handed out twice, and a held
segment is never released twice.

A failed refill read of the free-block stack is tried again, and a hold that
meanwhile finds no block on chip is refused (HOLD_REFUSED). A stack write
that fails four times is given up, and its eight blocks leave the pool. A
failed initialization write ends the pool below the first failed burst,
which covers 128 blocks. A frame dropped for a DRAM error is counted in no
drop counter, as for a flow-table read error, and AXI_ERRORS counts the
error.

A rule load that receives a read error in its header or body ends with
RULE_STATUS.ERROR and writes no RULE_LOADED record. The current generation
does not change. The slot that was being loaded holds no generation
afterwards, so in replace mode the flows of the overwritten generation are
scanned by no DFA until they end or a later load fills the slot.
RULE_STATUS.BUSY stays set until DONE or ERROR is set.

11. Counters
------------

The counters are listed in the register table of section 4, each with its
meaning. Every dropped frame is counted by exactly one drop counter:
DROP_MAC_ERR, DROP_CSUM, DROP_MALFORMED, DROP_TABLE_FULL, DROP_RULE,
DROP_BLOCKED, OUT_OF_WINDOW, HOLD_REFUSED, EVASION (when dropped), UNTRACKED
(when dropped) or RETRANS (when dropped). RX_FRAMES counts every frame
accepted on s_axis, error frames included. Beats discarded after reset are
not a frame and count only RESET_DISCARD. A zero UDP checksum over IPv6 is an
error. Held frames freed by a new connection, a teardown, aging or
POLICY.HOLD_DROP are counted by no drop counter.

A frame dropped behind a block (section 7.2) counts DROP_BLOCKED and no
other counter of this section, so it counts neither EVASION nor HOLD_REFUSED
even when it conflicts with held bytes or its hold is refused. This holds
whether or not the block verdict was known when flow tracking classified the
frame. When the verdict was still on its way, the frame's EVASION event is
written and the flow's evasion flag set all the same, because flow tracking
finds the conflict before it can know the verdict. The event's dropped flag
then tells whether the conflict itself would drop the frame. A conflicting
frame that is not dropped behind a block counts EVASION once, whatever its
verdict.

A future segment that flow tracking sends to be held keeps its place among
the frames of its flow in arrival order. When its hold is refused, it is
counted at that place: a segment that arrived before the block frame counts
HOLD_REFUSED or EVASION as in section 8.5, also when the refusal becomes
known after the block frame, and one that arrived after it counts
DROP_BLOCKED alone. A conflicting segment that is held under
POLICY.EVASION_FWD counts EVASION at that place in the same way, whatever
then happens to it, unless it arrived after the block frame. A segment that
is held takes the place of its release (section 7.4).

12. Ordering where requests meet
--------------------------------

The outcome wherever two requests can meet on one address or resource is
given in the following table.

============================================== ===============================================
Case                                           Outcome
============================================== ===============================================
two frames of one flow                         processed in arrival order; leave per 7.4
frames of different flows                      order free
a timeout and a frame of one flow              one order; a stale timeout has no effect
gap-filling segment and hold timeout, same     the segment fills the gap if it passes flow
cycle                                          tracking first; otherwise the timeout applies
                                               and the segment is a retransmission of skipped
                                               bytes (dropped)
SYN and held segments of the old connection    the held segments are freed first
block verdict and later frames of the flow     the later frames are dropped and counted
                                               DROP_BLOCKED alone (section 11), also those
                                               accepted before the verdict
refusal of a held segment and a block frame    counted in arrival order: the segment's own
that arrived after the segment                 HOLD_REFUSED or EVASION (section 11)
hold of one flow and a release, skip or FREE   order free: the hold is refused when no block
of another flow sent before it                 is free as it is stored, also while the blocks
                                               of the earlier command are not yet back
block verdict and a SYN of a new connection    the SYN is dropped (DROP_BLOCKED) and starts
behind it                                      the new connection, whose later frames are
                                               not blocked
APB write of a W1C bit and a hardware set      the set wins
read of a counter's low word and an increment  the snapshot is taken before the increment
RING_TAIL write and a new record               both take effect; pending count uses both
RULE_CTRL.START while BUSY                     ignored
two events in one cycle                        both written, order between sources free
AXI read to an address with an unacknowledged  the read waits for the write response
write of the same client
============================================== ===============================================
