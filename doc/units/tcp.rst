.. ============================================================================
.. tcp.rst : el_tcp TCP sequence tracking
.. ============================================================================

el_tcp: TCP sequence tracking
=============================

1. Design
---------

el_tcp takes every record that el_fcache delivers, in per-flow order, with the
flow handle, the 64-byte context and the lookup status. It classifies TCP
segments against the next expected sequence number of their direction, decides
which bytes are new and in order, and updates the context. New in-order bytes
go to el_disp as scan ranges. Segments ahead of a gap go to el_rsm. Every frame
is enqueued to el_pbuf, with its verdict when el_tcp decides it (pure ACK,
retransmission, blocked flow, out of window, refused flow), without one when
el_act will decide it after the scan, or as the place of a frame sent to
el_rsm (section 5.1).

The unit is a three-stage pipeline that accepts one record per cycle:

#. The input stage registers the record from the side lane (section 5), the
   el_rsm record port or the el_fcache record port, in this order of
   priority (section 5.5).
#. The merge stage replaces the delivered context by the newest view that
   el_tcp itself wrote, when a write of the same flow may still be in flight
   (section 4), precomputes the segment bounds and compares the halves of an
   own drop mark with a delivered rule drop.
#. The classify stage takes the context from the dispatch stage when the
   record ahead belongs to the same flow, classifies the record and computes
   the new context. Its flow is compared with the dispatch stage and with
   the park table one cycle ahead, as the record is loaded, so that only
   registered selects lie in front of the classification.
#. The dispatch stage formats the outputs and pushes them into two-entry
   queues, one per output port. A record is dispatched only when every queue
   it needs has room.

Back-to-back records of one flow pass without a stall, at the rate that the
admission rule of section 5.5 allows. The classify stage
holds a record for one cycle when the record ahead of it, of the same flow,
changes the park table (a release starts or ends).

The unit is built from the modules in the following table.

============== ===================================================================
Module         Function
============== ===================================================================
el_tcp         pipeline registers, context merge, stage control
el_tcp_class   classification and new context (combinational)
el_tcp_hist    five most recent context views by flow handle
el_tcp_park    28 parked flows, tails of compared segments, side lane of 8 records
el_tcp_out     range, command, event and context-write formatting, output queues
el_tcp_ticket  verdict phases of the frames sent without a verdict
el_tcp_mark    rule drop of el_act applied to a view (history and write path)
============== ===================================================================

2. Ports
--------

The ports are those of the el_tcp instance in el_top, plus one input listed
below. Record formats are those of el_defs.vh.

==================== ===== ==================================================
Port                 Dir   Use
==================== ===== ==================================================
fc_*                 in    records from el_fcache (valid/ready)
fc_rsm_*             in    records from el_rsm, queued apart by el_fcache
                           (valid/ready, status HIT)
fc_ctx_*             out   byte-masked context writes (valid/ready)
fc_op_*              out   PARK, UNPARK, CLOSE, AGE, REOPEN, UNPIN (valid/ready)
pbuf_*               out   finished frames, places of held frames and refusals
                           (valid/ready), with ``pbuf_dir``, ``pbuf_retx`` and
                           ``pbuf_evasion`` (sections 3 and 5.3)
disp_*               out   scan ranges, EL_RNG_* (valid/ready)
rsm_*                out   HOLD, RELEASE, SKIP, FREE (valid/ready)
rsm_holds_queued     out   a HOLD or a RELEASE with COMPARE is queued for
                           el_rsm, read by el_fcache (section 1 of its
                           document, issue priority)
evq_*                out   EVASION, HOLD_TIMEOUT, FLOW_END events (valid/ready)
act_ctx_*            in    el_act's drop records to el_fcache, observed
                           (valid, ready, flow, epoch, data)
act_verdict_*        in    el_act's verdicts to el_pbuf, observed
                           (valid, ready, packet id)
cfg_idle_timeout     in    IDLE_TIMEOUT register, for the idle re-check
cfg_hold_timeout     in    not used: the timer source measures the hold age
gen_inc_*, gen_dec_* out   live-flow count per generation (pulses)
gen_queued[1:0]      out   a range of the slot is queued in el_tcp_out
cnt_inc[6:0]         out   RETRANS, OUT_OF_WINDOW (both unused, section 3),
                           UNTRACKED, HOLD_TIMEOUT, EVASION (unused, section
                           5.4), DROP_BLOCKED, DROP_TABLE_FULL (pulses)
idle                 out   no record in the pipeline, queues, park table or lane
==================== ===== ==================================================

3. Classification
-----------------

A segment occupies ``[s, e)`` with ``e = s + SYN + payload + FIN``. Its data
bytes start at ``s + SYN``. ``N`` is the next expected sequence number of the
direction, ``L`` the lowest held sequence and ``W`` the hold window. All
comparisons are serial (modulo 2^32). Records are handled in the order of the
following table, and the first matching row applies.

================================= ===========================================================
Condition                         Handling
================================= ===========================================================
status FULL, flow field 1         lookup error: drop whatever TABLE_FULL_DROP says, no
                                  counter, untracked
status FULL, flow field 0         refusal: forward, or drop when TABLE_FULL_DROP
                                  (DROP_TABLE_FULL), untracked
status ABSENT                     forward, or drop under UNTRACKED policy 2; UNTRACKED
flow parked by el_tcp             packet or timer waits in the side lane
hold timeout                      section 6
idle timeout, aged flow           close when ``now - SEEN >= IDLE_TIMEOUT``, else discard
refused hold (HOLD_NAK)           section 5.3
flow blocked (ACT byte)           drop (DROP_BLOCKED), DROPSEQ set; a SYN that starts a
                                  new connection is dropped the same way and starts it,
                                  its payload unscanned and marked dropped, ``N`` past it
UDP                               whole payload scanned with restart, empty datagram forwarded
compare answer                    section 5.2
closing flow, no SYN              forward, or drop under UNTRACKED policy 2; UNTRACKED
RST, ``s >= N`` or direction      ``s`` in ``[N, N+W]`` or direction unseen: close, after
unseen                            scanning the payload of one at ``s = N``, else forward;
                                  beyond ``N+W``: drop (OUT_OF_WINDOW)
SYN-ACK with a new ISN, other     forward when it has no payload or FIN, else drop
direction seen, flow not closing  (OUT_OF_WINDOW); nothing else changes
new flow, new direction, new ISN  initialize (section 3.1), data scanned with restart
no payload and no FIN             forward uncounted (pure ACK, retransmitted SYN)
``e <= N``                        full retransmission: forward unscanned (RETRANS), or drop
                                  when it covers a byte at or after DROPSEQ (RETRANS);
                                  a released copy that is fully covered is dropped, uncounted
``s <= N < e``                    in order or partial: bytes ``[N, e)`` scanned, ``N = e``;
                                  a partial one whose old bytes reach DROPSEQ is dropped
                                  (RETRANS), and a partial packet that shows no such mark
                                  first waits for the verdicts ahead of it (section 5.7)
``N < s <= N + W``                held (section 5.1)
otherwise                         drop (OUT_OF_WINDOW)
================================= ===========================================================

A full retransmission that is forwarded and a partial one that is scanned
carry ``pbuf_retx`` (EL_RETX_FULL or EL_RETX_PARTIAL) when their direction
shows no drop mark (DROPV of el_tcp or el_act). A drop mark may then still
be on its way with a drop record, and el_pbuf drops such a frame when a
scanned frame of its direction was dropped ahead of it (el_pbuf, section
3.2). ``pbuf_dir`` gives every frame's direction. These fields and
``pbuf_evasion`` travel in a queue of their own in el_tcp, pushed and popped
with the packet-buffer queue.

A block verdict of a frame ahead can also be on its way, and a frame behind
it must count DROP_BLOCKED and nothing else. The rows of the table above
that drop a tracked frame as OUT_OF_WINDOW or RETRANS, or count a forwarded
one RETRANS, therefore give a forward verdict and a code in ``pbuf_retx``
(EL_RETX_OOW, EL_RETX_DROP, EL_RETX_COUNT or EL_RETX_FULL), and el_pbuf
applies it and counts (el_pbuf, section 3.3). el_tcp pulses neither counter
on ``cnt_inc``. Conflicts are handed over in the same way with
EL_RETX_CONFLICT and ``pbuf_evasion`` (section 5.2), and refused holds as
answers to the place of the held frame (section 5.3).

A FULL record carries its cause in the flow field, 1 (EL_FTQ_FULL_ERROR)
when the table lookup met a DRAM error and 0 for a refusal. The error is
counted in AXI_ERRORS by el_axi_arb, so its frame moves no counter here.

A FIN among the new bytes sets the direction's FIN bit. FINs of both
directions close the flow. The FIN takes the sequence number after the
payload, so a FIN without payload ahead of ``N`` is a future segment of one
sequence number and is held like any other (section 5.1). Its re-injected
record is in order when ``N`` reaches ``s``, sets ``N = s + 1`` and the FIN
bit, and closes the flow when the other direction has its FIN. A hold
timeout under the skip policy re-injects it in the same way, past the gap.

A RST carries data like any other segment. One at ``N`` has its payload
scanned as an in-order range and waits for the verdict of the rules, and
the flow is closed in the same record, as a FIN that closes it is. A RST
before ``N`` of a known direction changes no state of its own and takes the
rows below it, so it is forwarded as a pure ACK, counted as a
retransmission or scanned from ``N`` as a partial segment, and it does not
end the flow. A RST ahead of ``N`` inside the window has no in-order byte,
so it ends the flow and is forwarded unscanned.

Closing a flow sets CLOSING, sends CLOSE to el_fcache, frees the held
segments of each direction that holds some, writes a FLOW_END event and
sends a generation decrement. The frame that closes the flow goes to el_pbuf
with ``pbuf_end`` set, so that el_pbuf lifts the flow's block for the frames
queued after it.

3.1 New flows and connections
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A NEW record (or a context without VALID) initializes the flow: VALID, the
current generation (increment pulse) and epoch 0. A SYN sets ``N`` and the
stream base of its direction to ``s + 1``. A first non-SYN segment of a
direction (untracked policy 0, or data before the SYN-ACK) sets both to ``s``.
A SYN whose ``s + 1`` differs from the stream base on a direction already
seen starts a new connection: the held segments of both directions are freed (FREE), both
directions are reset, the epoch advances and the flow takes the current
generation (decrement of the old one and increment of the new one when they
differ). The SYN also clears the action byte (blocked flag and rule-drop
marks), which belongs to the old connection, and action bits delivered with
the older epoch are not merged into the new view. On a closing flow the SYN
also sends REOPEN and an increment. A SYN with ``s + 1`` equal to the base
is a retransmission and changes nothing, even after data has moved ``N``
past the base.

A SYN that carries ACK starts no connection while the other direction has
been seen and the flow is not closing. The blocked flag belongs to the
connection, so a forged SYN-ACK that started one would lift a block. Such a
SYN is forwarded when it carries neither payload nor FIN and is otherwise
dropped as OUT_OF_WINDOW, and the context keeps its sequence state. ``make
test-top-synackisn`` sends such SYN-ACKs on blocked and open flows. Run on the
design before this rule, it forwarded the later frames of the blocked flows
and the SYN-ACK with payload.

The payload of a SYN that starts a new connection on a flow that is not
closing goes to el_disp with the range's START bit (EL_RNG_START_LSB), which
el_disp returns in the done record. A block verdict of the old connection can
still be on its way when the SYN is classified, and el_act then drops the SYN
as blocked and marks its payload dropped (el_act unit document, section 7),
so the outcome equals that of a SYN that finds the block in the context.

3.2 Scan ranges
~~~~~~~~~~~~~~~

A range carries the payload offset of its first byte, its length, the stream
offset ``first - base`` (zero for UDP), generation, epoch, slot and the
restart bit. Restart is set on every UDP range and on the first range of a
direction after its start, a skipped gap or a new connection. The START bit
marks the payload of a SYN that starts a new connection on an open flow
(section 3.1). The flag byte
keeps one restart-pending bit per direction for this (bits 6 and 7). A frame
has one range unless it overlapped held bytes (section 5.2), in which case it
has two, and ``last`` is set on the final one only. A zero-length range with
``last`` closes a frame whose tail was fully covered by held bytes.

The generation decrement of a closing flow is sent when its record is
queued, while its last ranges can still wait in el_tcp_out behind a held
dispatcher intake. el_tcp_out therefore counts its queued ranges per
generation slot and reports each slot with a range queued in
``gen_queued``, and el_csr treats such a slot as live (interface
specification, section 6.2). The count falls in the cycle in which
el_disp takes the last range of the entry.

3.3 Lost contexts
~~~~~~~~~~~~~~~~~

el_ftbl answers a flow whose context it lost after failed write-backs with
status NEW and a zero context that carries the lost flow's generation slot
and two marks in the generation byte: ``EL_CTX_LOST``, and
``EL_CTX_LOST_LIST`` when the flow held segments at its last write-back,
whichever of that write-back's writes failed (el_ftbl unit document,
sections 3.1 and 3.4). The record that meets the
marks releases that generation slot (decrement pulse) and clears both
marks in its context write. With ``EL_CTX_LOST_LIST`` it also sends FREE for
direction 0 and then for direction 1. The flow's list record in DRAM is
still its own, and el_rsm applies commands in arrival order, so the two
commands free every segment that the flow held. Without the mark nothing is
freed, because the list record of a slot whose flows never held segments
can hold data that was never a list.

A timeout or aged-flow load that meets the marks closes the flow as an idle
timeout does (VALID and CLOSING, AGE, then UNPIN), without a further
decrement. A packet record is handled as the first frame of a new flow
(section 3.1) in the lost flow's slot, which counts the current generation,
so a frame that ends that new flow at once nets no generation pulse beyond
the lost flow's decrement.

4. Context writes and bypass
----------------------------

A record that changes the context writes the changed bytes only. The mask
never covers STATES0/1 and STAG0/1 (el_disp), the ACT byte (el_act) or SLOT,
which el_tcp reads from the delivered context. The DROPSEQ fields are shared
with el_act: el_tcp writes a direction's DROPSEQ only when it sets the DROPV
bit of the TCP byte and no drop is recorded yet, and el_act marks its own rule
drops with bits 1 and 2 of the ACT byte.

A delivered context may predate a write that el_tcp made for the same flow.
The merge stage therefore takes el_tcp's own fields from the newest view in
this order: the record in dispatch, then the history of the five most recent
views, then the delivered context. A view is used only when its slot equals
the delivered slot, so a handle reused by another flow is never merged, and
never for a NEW record. The ACT byte is the OR of both. DROPSEQ comes from
the delivered context unless the view holds an own drop. When the view holds
an own drop and the delivered context a rule drop of the same direction and
epoch, the earlier of the two marks is taken. el_fcache keeps the earliest
mark of a direction in the context, but an own mark whose write is still on
its way is missing there, while the rule drop of a later frame may already
have landed. A 32-bit serial compare behind the history select does not fit
in the cycle, so the merge stage compares the 16-bit halves of the history
view's mark and the delivered one (the borrow of the low half, the sign of
the high difference and whether that difference is 0 or 0x8000) and the
classify stage joins them in a few gates before it selects the mark. A view
from the dispatch stage is two records old at most, and no frame classified
after it has a verdict yet, so its merge takes a delivered rule drop without
a compare. ``make synth-unit UNIT=el_tcp`` at commit ``364ebf6`` gives 65,500
cells and 33.9 ps of setup slack at the slow corner after synthesis, on a path
from ``dp_flow`` to the park table's ``tail_bypass``. Before the compare, the
START bit and the SYN-ACK rule, commit ``efe4cb6`` gave 64,967 cells and
104.2 ps, from the park lookup to ``dp_r1_end``. No placed run has been made. The merge is correct
when el_fcache delivers no context older than the last three writes of el_tcp
(two history entries may be held by the diverting park entries of section
5.4). A record can wait long in
el_fcache while el_tcp holds packet records back (section 5.5), so el_fcache
merges every context write that reaches the bank into the records it has
queued, and only writes still on their way from el_tcp are missing.

4.1 Write order ahead of ranges
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A drop record of el_act carries the connection epoch of its frame, and
el_fcache discards a record whose epoch differs from the stored one
(el_act unit document, section 4). A range is therefore handed to el_disp
only after every context write that el_tcp_out queued at or before the
range's record has been granted on el_fcache's context port. That includes
the write of a SYN that starts a new connection, with its epoch, its cleared
ACT byte and its DROPSEQ state. el_fcache raises a port's ready only in the
cycle in which a bank takes the request, and the bank takes nothing else
until the read-modify-write is done. The drop record is sent after the
range has been scanned, so it always reads the word that holds the write.
The chain is shown in the following table.

====  ==========================================  ==================================
Step  Event                                       Ordered after the step above by
====  ==========================================  ==================================
1     record dispatched, write and range queued   one dispatch pushes both queues
2     context write granted, bank word written    write queue order
3     range taken by el_disp                      range waits for its writes (below)
4     frame scanned, drop record sent by el_act   scan of the range
5     drop record granted, epoch compared         bank grants one request at a time
====  ==========================================  ==================================

Each of the two range queue entries keeps the number of context writes it
still waits for. The count is set at the push to the writes then waiting in
the write queue, its own included, and each grant on the context port
lowers every count that is not zero. Writes are granted in queue order, so
an entry whose count is zero has seen every write ahead of it granted. The
counts are registered, so a range leaves no earlier than the cycle after
its write's grant and ``fc_ctx_ready`` does not reach ``disp_valid``. The
dispatch stage already waits for room in the same write queue, so the
wait adds no dependency between the units that the stages did not have
(section 5.5). The bound checker asserts that no range is taken before the
writes queued ahead of it have been granted.

The other design considered held in el_fcache a drop record whose epoch is
one ahead of the stored one until the write lands. It needs a record buffer
and a replay path in the context store. The wait in el_tcp costs two 2-bit
counts and a third for the writes in the queue.

A range now waits a cycle or two longer in el_tcp. The throughput targets
were measured at testbench timing seeds, without the wait (commit
``19ecc0a``) and with it, as given in the following table.

========================================  ====  ======  =======  ======
Make target                               Seed  Target  Without  With
========================================  ====  ======  =======  ======
``test-top-target3``, B/cycle             1     9.375   10.039   10.049
``test-top-target2``, B/cycle per engine  1     0.75    0.9127   0.9127
``test-top-target2``, B/cycle per engine  5     0.75    0.9156   0.9205
========================================  ====  ======  =======  ======

5. Held segments and release
----------------------------

5.1 Hold
~~~~~~~~

A future segment is sent to el_rsm with HOLD. The frame's pin passes to
el_rsm. In the same dispatch the frame is enqueued to el_pbuf as a tracked
packet with the free verdict, its place in flow order, which el_pbuf passes
over without waiting and joins later with the answer to the hold (el_pbuf
unit document, section 3.4). Every command to el_rsm carries, in its aux
field, the direction's held count and lowest held sequence as they were
before the command, and
aux bit 39 set when the other direction holds segments, so that el_rsm can
tell a flow that holds nothing. The direction's held count is incremented and
``L`` lowered to ``s`` when ``s`` is lower or nothing was held.

5.2 Release and overlap compare
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An in-order packet that ends exactly at ``L`` is scanned and enqueued as
usual, and the flow is parked: PARK to el_fcache, RELEASE with ``seq = L`` to
el_rsm. Every RELEASE without COMPARE carries the pace bit (aux bit 36), so
el_rsm re-injects only the lowest held segment. Without the bit it would
re-inject every held segment that starts at or before the running end of
the released bytes. Each is processed as an in-order segment. The last one carries the new held summary:
if ``N`` has then reached the new ``L``, a further RELEASE is sent and the flow
stays parked, otherwise the park ends. The further RELEASE joins the command
queue behind those of the other parked flows, so parked flows take turns at
el_rsm and their ranges reach el_disp interleaved.
The same holds on a blocked flow. A released segment is never dropped by
the blocked-flow row of section 3, because the block verdict can reach the
context while the release runs. Its bytes are scanned, the release goes on,
and el_pbuf drops it behind the block and counts DROP_BLOCKED.

An in-order packet that runs past ``L`` has bytes that overlap held ones.
First-received bytes win, so it is first sent to el_rsm with RELEASE and the
COMPARE bit (aux bit 37 of the record), and the flow is parked. Its pin is
released with UNPIN. el_rsm compares its bytes with every held byte they
overlap and answers with the same record as REINJECT, ORIGIN set (aux bit 38)
and CONFLICT (aux bit 37) when any byte differs. With no conflict, or with
EVASION_FWD, the answer is scanned from ``N`` to ``L`` (not last), enqueued,
and a plain RELEASE from ``L`` follows. Its tail, ``[N', e)`` where ``N'`` is
``N`` after the last re-injected segment, is emitted as the second range of
the same frame with ``last`` when the last re-injected segment is processed.
The paced release re-injects one held segment at a time, so the tail waits
while the summary of a last record still shows a held segment that starts
before the tail's end (``L' < e``). When ``L'`` lies beyond ``N'``, the
bytes ``[N', L')`` of the compared frame fill the gap as a range without
``last`` and ``N`` moves to ``L'``. In both cases a RELEASE from ``L'``
follows and the park keeps the tail. A VOID record treats the tail in the
same way.
With a conflict and no EVASION_FWD the frame is dropped, DROPSEQ is set to
``N`` and the park ends with the held segments untouched. The same happens
under EVASION_FWD when the answer also carries aux bit 36 (FIN_CONFLICT),
which el_rsm sets when a payload byte of the frame lies at or beyond a held
FIN, since no held byte could win there. A conflict always sets the EVASION
flag, writes an EVASION event and sets ``pbuf_evasion``, so that el_pbuf
counts EVASION unless the frame is dropped behind a block. A conflict that
is dropped is enqueued with a forward verdict and EL_RETX_CONFLICT, and one
scanned under EVASION_FWD waits for its verdict from el_act. An answer with aux bit 36
(FAILED) and without CONFLICT comes from a compare that could not read the
held bytes or the list: the frame is dropped and the park ends, without an
event, a count or DROPSEQ, so a retransmission of its bytes is tracked as
usual.

The held segment that made the compare can be refused after the compare was
sent, when its HOLD was still queued at el_rsm. Its HOLD_NAK then reaches
el_tcp first and moves ``L`` up. When the answer finds nothing held, or
``L`` at or after ``e``, the frame is handled as an in-order segment: bytes
``[N, e)`` are scanned as its only range, ``N = e``, and the park ends, or
a plain RELEASE follows when ``e`` equals ``L``.

For the case of ``N = 100``, ``[200,300)`` held and ``[100,400)`` arriving,
the scanned stream is ``[100,200)`` from the new frame, ``[200,300)`` from
the held frame, then ``[300,400)`` from the new frame, so every byte is
scanned once, in order, from its first copy. With ``[350,400)`` also held,
``[300,350)`` comes from the new frame, ``[350,400)`` from the held one,
and the new frame ends with an empty range.

5.3 Refused holds
~~~~~~~~~~~~~~~~~

el_rsm answers a hold that it cannot store (full list, empty pool, every byte
already held) or whose
bytes differ from held ones with a HOLD_NAK record: the frame's cells are kept,
and aux holds the current summary, the CONFLICT bit and REFUSED (bit 39) when
the refusal counts HOLD_REFUSED. el_tcp decrements the held count and drops
the frame, also under EVASION_FWD, because a future segment never leaves
ahead of its gap. The frame's place is already in its flow's queue, so the
refusal is sent to el_pbuf as an untracked free verdict that answers it,
with EL_RETX_REFUSED when REFUSED is set, EL_RETX_CONFLICT for a conflict
without it, and ``pbuf_evasion`` for every conflict. el_pbuf counts
HOLD_REFUSED or EVASION, or DROP_BLOCKED alone when the place was behind a
block, so the frame is counted where it arrived, also when a block frame
sent after it reached el_pbuf first. A refusal with neither bit comes from
a DRAM error and carries no code. Under
EVASION_FWD such a conflict comes only from a segment that el_rsm could not
keep, because it found no free block, would have been the ninth held one
or came in a frame above 2,016 bytes, or from payload over a held FIN
(FIN_CONFLICT, aux bit 36). The EVASION event's dropped flag and DROPSEQ
follow the conflicts that are dropped as EVASION: those without EVASION_FWD
and those with FIN_CONFLICT.
When the refused segment was the lowest, ``L`` is
taken from aux only when the aux count equals the new held count. Otherwise
holds of the direction are still queued behind the refused one and missing
from the summary, so ``L`` stays at the refused segment, below every segment
still held. The next release or compare answer then carries the exact
summary. A refused hold may be applied before packets that wait in the side
lane for the same flow.

5.4 Park and side lane
~~~~~~~~~~~~~~~~~~~~~~

The park table holds 28 flows (EL_TCP_PARKS), so that enough releases run at
once to keep the engines busy (Elster-DPI microarchitecture, section 3.8).
The flows and states are flops, compared in every cycle, and the tail of a
compared segment (section 5.2) sits in a 28 x 98 RAM read at the entry that
the lookup registers. A flow is WAITING while a partial retransmission waits
for verdicts (section 5.7). A flow is PARKED from the record that starts a release
until its last re-injected record, then DRAINING until the side lane holds
no record of it, and then UNPARK is sent. Packets and timers
of a parked flow that el_fcache delivered before it took the PARK wait in the
side lane of eight records. The lane replays them one at a time per flow,
ahead of new input, and a replayed record may start a new release without an
UNPARK in between. Re-injected and refused records are never held back. A
record that may start a park is taken from el_fcache only while a park entry
is free for it (section 5.6), so a release, a compare or a skip always finds
an entry.

el_fcache delivers every record that it decided before it took the PARK,
and any number of them can still wait in its command and delivery queues,
so the records that one park diverts have no bound of their own. The lane
is therefore bounded at the el_fcache port. A record from el_fcache is taken
only while the records in the lane and the packet, timer and side-lane
records in the three stages, the new one included, come to at most eight
(EL_TCP_SIDE). Only those records can be diverted, and a side-lane record
leaves the lane when it enters the stages, so a diverted record always finds
room and the dispatch stage never waits for the lane. Records from el_rsm are
not counted, so the re-injected records that end the parks keep entering
while later packets wait at the port. The wait ends because the lane holds
records of park entries only, which end by section 5.6, and the lane replays
them ahead of both ports.

The other way to bound the lane is for el_fcache to hold back, or return to
the wait list, the records of a flow whose PARK it has taken. Those records
are pinned and queued among records of other flows, and a returned record
would have to go to the head of the wait list, ahead of the lookups that
joined it after the PARK, while the list is pushed at its tail. The wait at
the port keeps every flow in order without a change to el_fcache: records
are taken in delivery order, a diverted record joins the lane behind the
earlier records of its flow, the lane replays a flow's records oldest first
once its park drains, and UNPARK is sent only after the last of them, ahead
of the wait list that el_fcache then replays. The port waits whatever the
flow of the record on offer, and only while the lane holds five records or
more.

An entry is diverting while a packet, timer or side-lane record of its flow
is in the stages or in the lane. Side-lane records carry no context and take
their flow's view from the history, so the history keeps the views of
diverting entries only. Section 5.6 keeps the diverting entries at two at
most (EL_TCP_DIVERTS), so three history entries stay free for recent writes,
whatever the number of park entries and of diverted records. The bound
checker asserts the lane bound, the count of diverting entries, that a
diverted record finds room in the lane and its entry is diverting, and that a
record from el_rsm waits only for a lane replay, a park hazard (section 1) or
the output queues.

A REINJECT record with aux bit 39 (VOID) carries no frame. It ends a release
that took nothing: the held summary is taken from it as from a last record,
the tail of a compared segment is emitted, and its pin is returned with
UNPIN. Under EVASION_FWD every HOLD carries aux bit 38 (KEEP), and a
HOLD_NAK with aux bit 38 (KEPT) reports a conflicting segment that el_rsm
stored: it sets EVASION, writes the EVASION event and returns its pin, and
changes nothing else. el_rsm marks its free of the stored frame, and
el_pbuf counts EVASION where the frame's place leaves its flow queue, unless
that place is behind a block.

A REINJECT record with aux bit 37 (LOST) and without ORIGIN carries no frame
either. el_rsm sends it in place of a held segment whose block read or write
failed, with the segment's sequence number, length and FIN. It is classified
like the segment it replaces, but nothing is enqueued, scanned or counted,
and its pin is returned with UNPIN. ``N`` passes over its span, its FIN is
not applied, no DROPSEQ is set, and the restart bit of the direction is left
as it is, so the next range continues from the saved DFA state, as the
reference model does. A later retransmission of the lost bytes is therefore
forwarded unscanned. As a last record it carries the held summary like any
other.

5.5 el_rsm command queue and progress
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

el_rsm takes a command only while it is idle, and it becomes idle only when
el_fcache has taken every record of its current command. Those records reach
el_tcp through el_fcache, so el_tcp must be able to take them while its own
command queue toward el_rsm is full. Three rules give this.

#. Records from el_rsm have a queue of four entries in el_fcache and a port
   of their own into el_tcp, which takes them ahead of new records. They
   never wait behind packet records.
#. The command queue has 64 entries in an SRAM FIFO. Each entry holds the
   commands of one record, a command and the FREE of the other direction,
   and a bit that tells whether a record from el_rsm made it. 56 entries
   (EL_TCP_RESERVE, two per park entry) are kept for commands made by
   records from el_rsm, and the other eight (EL_TCP_SHARED) are shared.
#. A packet, timer or side-lane record enters the input stage only while the
   queued entries made by such records and the records in the three stages,
   with the new one, come to at most eight. Every record in the stages is
   counted, which is more than the rule needs. Entries made by records from
   el_rsm are not counted, so packets keep entering while chained releases
   wait in the queue for el_rsm.

Records from el_rsm make commands as listed in the following table. A
refused hold and a kept-conflict notice make none.

=============================  ===============================================
Record                         Command
=============================  ===============================================
last REINJECT, VOID record     RELEASE of the next held segment, or the FREE of
                               both directions when it closes the flow
other REINJECT                 FREE of both directions when it closes the flow
compare answer (ORIGIN)        RELEASE from ``L`` when there is no conflict
                               and ``L`` is at or before the frame's end, or
                               the FREE of both directions when it closes
                               the flow
=============================  ===============================================

Each of these records belongs to a flow in the park table. A release is one
chain of commands, since its next RELEASE is made only by the last record of
the one before. A release command therefore has at most two entries in the
queue or still to come from records on their way: the FREE of a close, and
the command of its last record. A close sets both held counts to zero, so a
later record of the same command finds nothing to free. The entries that an
ended release leaves in the queue are ahead of the first command of the next
release on the same park entry, and that command is taken before any of its
records exist. With 28 park entries, records from el_rsm never need more
than 56 entries.

Each wait in the loop between the three units then ends:

#. The dispatch stage never waits for the command queue. A packet record
   finds one of the eight shared entries and a record from el_rsm one of the
   56 kept entries. The bound checker asserts both limits and that
   dispatch never finds the queue full.
#. The other output queues drain into el_pbuf, el_disp, the context and
   operation ports of el_fcache and el_evq, none of which waits for el_tcp
   to take a record, and a diverted record finds room in the side lane
   (section 5.4). The stages therefore keep moving.
#. el_fcache issues a record from el_rsm only with room for it in its own
   queue, which el_tcp drains by the two points above.
#. el_rsm therefore finishes every command and takes the next entry, so the
   command queue drains and new records are admitted again.

5.6 Park admission
~~~~~~~~~~~~~~~~~~

A park is started only by a TCP packet with status HIT that reaches or runs
past the lowest held segment of its direction or waits for verdicts, or by
a hold timeout under the skip policy. Records from el_rsm and side-lane records never need a new
entry, because their flow already holds one.

A record from el_fcache may start a park when it is a hold timeout under the
skip policy, or a TCP packet with status HIT whose direction holds segments
in the delivered context or in the newest view of the history, that starts
before ``N`` of either, or whose flow has a record in the input, classify or
dispatch stage. Such a record is taken
only while the free park entries outnumber the records of this kind already
in the three stages. Every record that starts a park has been taken this way,
so it always finds a free entry. The bound checker asserts that the records
of this kind in the stages never outnumber the free entries and that a park
is started only by one of them.

Such a record, and a record from el_fcache whose flow holds a park entry (the
record on offer when el_fcache took the PARK), is also taken only while the
diverting entries and the records of the first kind in the stages come to
fewer than two. Every packet or timer record that can make an entry diverting
is taken this way, so no more than two entries divert records (section 5.4).

The rules add one wait: a record at the el_fcache port waits until a park
entry ends or stops diverting. This wait ends for the following reasons.

#. The record waits outside the stages, so the stages keep moving as in
   section 5.5.
#. A parked entry is ended by the last record of its release or by its
   compare answer. Both come from el_rsm on their own port, and el_rsm
   finishes every command by section 5.5.
#. A waiting entry drains once the verdict phase count has moved by two,
   which section 5.7 shows to happen.
#. A draining entry ends once its side-lane records have been replayed,
   which the lane does ahead of both ports, and el_fcache has taken the
   UNPARK, which it does without waiting for el_tcp.
#. An entry stops diverting once its records have left the stages and been
   replayed from the lane. The records in the stages move by section 5.5,
   and the lane replays its records once their park drains.

A packet of a flow that holds segments therefore waits at the port only
while all 28 entries are in use or two entries divert records.

5.7 Verdict wait
~~~~~~~~~~~~~~~~

el_act writes a rule drop into the context just before it gives the
frame's verdict, so a partial retransmission classified while a frame
ahead of it is still scanned would not see the drop and would have its new
bytes scanned. A TCP packet that starts before ``N`` and ends after it, and
whose view shows no drop mark at or before ``N``, therefore waits. Its
record makes no output but PARK (when its flow has no park entry), sets the
entry WAITING with the current phase count as its ticket, writes its view
to the history and enters the side lane marked as waited. Later records of
the flow are diverted or wait in el_fcache's wait list, as for a release.
When the phase count has moved by two (EL_TCP_TICKET_WAIT) past the
ticket, the entry drains, and the waited record is replayed first and
classified again. It does not wait a second time, and the lane replays
the other records of its flow only after it. A replayed record that waits
keeps the entry, and is put back into the lane marked as waited.

el_tcp_ticket counts the frames enqueued to el_pbuf without a verdict in
two phases. A frame counts in the current phase, whose bit is kept by
packet id in a 2,048 x 1 array, and the verdict of that packet id on
el_act's port removes it from its phase. Once the older phase holds no
frame, the phases swap and the count moves on, which takes a cycle when
nothing is pending. A frame enqueued before the waiting record's dispatch
counts in the ticket's phase or an earlier one, and that phase has closed
when the count has moved by two, so every such frame has its verdict and
its drop record has been granted.

The drop records granted on el_act's context port are joined into the
history views of their flow and epoch by el_fcache's rules (the action
bits added, the earliest DROPSEQ kept). A record in the stages collects
those of its flow in a mark of its own, and a record from el_fcache also
those of the two cycles before it was taken, which the delivered context
can miss. The view written to the history carries the mark, so the
replayed record is classified against every drop of the frames ahead of
it. The record also counts as a record that may start a park at the port
(section 5.6), so it always finds an entry and the diverting entries stay
at two.

The wait ends for the following reasons.

#. Every frame that el_tcp enqueues without a verdict gets exactly one
   verdict from el_act, by packet id, after its last range is scanned.
#. Those frames do not wait for the waiting record. Their ranges and
   context writes sit in el_tcp_out's queues, which drain by section 5.5,
   and el_disp, el_dfa and el_act do not wait for el_tcp to take a record.
#. The older phase therefore empties, and the count moves on. New frames
   count in the other phase, so an open stream of traffic cannot keep the
   older one open.
#. The entry then drains by section 5.6.

The bound checker asserts that no verdict arrives for a phase without an
open frame, that the open frames never exceed the packet ids, that a
waiting record finds room in the lane and that an entry whose count has
moved by two stops waiting in the next cycle. The wait is two drains of the
frames in the scan path, so a waiting entry diverts for that long, and
while two entries divert a packet that may start a park waits at the port
(section 5.6).

6. Timers
---------

A hold timeout (ptype HOLD_TMO, aux LOWSEQ = the lowest held sequence it was
armed for) applies only when the flow is valid, not closing, still holds
segments in that direction and ``L`` still equals aux LOWSEQ. Otherwise it is
discarded. Under HOLD_DROP the held segments are freed (FREE), the count is
cleared, DROPSEQ is set to ``L`` and the event carries the dropped flag. Under
the skip policy the flow is parked and SKIP is sent, restart is set, and
DROPSEQ is set to ``N``, the first skipped byte. el_rsm re-injects all held
segments. A re-injected segment that starts after ``N`` skips the gap to it.
Both policies count HOLD_TIMEOUT and write a HOLD_TIMEOUT event with ``N`` as
offset. An idle timeout or an aged-flow load ends the flow when
``now - SEEN >= IDLE_TIMEOUT``. Every packet record of a tracked flow sets
SEEN to ``now``, whichever row of section 3 handles it: TCP, UDP, blocked,
closing or diverted and replayed from the side lane. Re-injected, refused
and compare-answer records leave SEEN alone, because the packet that they
carry set it when it arrived. It sends AGE instead of CLOSE and writes no
FLOW_END event, so that the table counts the flow as FLOW_AGED. Every timer
record ends with UNPIN.

Bytes skipped by a hold timeout are never scanned or forwarded later: a later
retransmission of them ends at or before ``N`` and covers a byte at or after
DROPSEQ, so it is dropped and counted in RETRANS.

7. Pins
-------

Every record delivered with status HIT or NEW holds one pin, which el_tcp
disposes of exactly once: a tracked enqueue to el_pbuf (el_pbuf unpins), a
HOLD (the pin passes to el_rsm, and the frame's place unpins nothing), or
UNPIN (timers, the first pass of a compared segment). Re-injected and
refused records hold their own pin, which el_pbuf returns with the frame
(a refused one once the refusal has met its place), and the records without
a frame (VOID, LOST) return it with UNPIN.

8. Verification
---------------

The unit testbench (dv/unit/tcp) holds a behavioural context store and stubs
of el_fcache (delivery delay, park with pull-back of undelivered records or,
in ``test-tcp-sidelane``, without it,
wait-list replay, pin counts, the cause of a FULL record in its flow
field), el_act (a verdict for every frame after its last range, and drop
records on the observed context port), el_rsm (sorted lists of eight, compare by byte version, release,
skip, refusal of payload over a held FIN, of a conflict, of a ninth segment
or of a FIN whose sequence number is held, in that order, and in
``test-tcp-arrival`` of a segment whose bytes are all held, a segment lost at
release), el_pbuf, el_disp and el_evq. A reference
model of the rules above predicts, per flow, the frames sent to el_pbuf, the
ranges, the el_rsm commands, the el_fcache operations and the events, and the
counters and generation counts in total. Independently of the model, the
scanned bytes of every direction are checked to be contiguous, in stream
order, and never from a copy that lost an overlap compare. The bound checker
el_tcp_chk carries the handshake and invariant assertions. Ready signals are
random at 70% except the operation port.

The tests listed in the following table pass.

==================== ===========================================================
Test                 Content
==================== ===========================================================
test-tcp-directed    handshake, in order, full and partial retransmission, future
                     within and beyond the window, gap fill, wrap across 2^32,
                     FIN both sides, SYN reuse (closing and established with held
                     segments), a SYN retransmitted after data, a new ISN at
                     ``N``, RST in and out of window, UDP, blocked flow, SYN of a
                     new connection on a blocked flow with and without payload,
                     its retransmitted SYN and SYN-ACK forwarded without RETRANS,
                     a SYN-ACK with a new ISN without and with payload on an open
                     and on a blocked flow, table full, untracked TCP
test-tcp-cases       own drops and el_act drops (DROPSEQ), an earlier el_act drop
                     recorded over an own mark while the flow is in the history,
                     overlap across a held segment with and without conflict, hold
                     timeout with skip and drop, late retransmission of skipped
                     bytes, idle timeout
test-tcp-marks       an own mark (hold timeout, drop policy) whose context write
                     reaches the store 400 cycles late, while in-order frames pass
                     it and a later rule mark lands in the store: the
                     retransmission between the two marks, delivered with the
                     rule mark only, is dropped, in direction 0 and in direction
                     1 across 2^32; with the compare removed both are forwarded
test-tcp-epoch       a SYN of a new connection while the context port is held
                     for 300 cycles, with the SYN's payload, and in a second
                     round the frame behind a SYN without payload, scanned
                     and dropped at once: the drop record finds the new epoch
                     and the retransmission of the dropped bytes is dropped;
                     before the wait of section 4.1 both records were
                     discarded and both retransmissions forwarded
test-tcp-burst       back-to-back packets of one flow, all ports always ready
test-tcp-random      two flows, displaced, duplicated and overlapping segments
test-tcp-random-b    the same with another seed
test-tcp-error       refused flow and lookup error, each under both values of
                     TABLE_FULL_DROP: verdicts and DROP_TABLE_FULL
test-tcp-fin         FIN without payload ahead of ``N``: hold, refused duplicate,
                     release by the gap fill, release that ends the flow, FIN
                     held behind a held segment, FIN met by a compared segment,
                     hold timeout skipping to the FIN
test-tcp-refused     compare answer after the refusal of the held segment that
                     made it: frame in order as a whole, frame still running
                     into the next held segment, frame ending at a held FIN
test-tcp-lost        released segments lost to block errors: in the middle of a
                     release, as the last record with a FIN, in a blocked flow
                     and in a hold-timeout skip
test-tcp-lostctx     lost contexts (section 3.3) of a flow with held segments in
                     both directions met by its aged load, of a flow with held
                     segments met by a frame, and of a flow without them met by
                     its aged load: FREE of both directions where the list mark
                     is set, AGE and CLOSING for the loads, a new flow of the
                     current generation for the frame, the lost generations
                     released and the marks cleared
test-tcp-evfwd       EVASION_FWD: a conflicting future segment whose bytes are
                     all held is kept and leaves after the frames that fill its
                     gap, and one refused for want of a block is dropped
test-tcp-ninth       a ninth segment over held bytes, with a difference and
                     without one, under both EVASION_FWD values: the conflict
                     writes the EVASION event and is dropped
test-tcp-findata     payload over a held FIN under both EVASION_FWD values:
                     future and in-order segments over and beyond a FIN
                     without payload, and over the FIN of a held segment,
                     dropped with the EVASION event; data before the FIN held
                     and released; a FIN beyond a held FIN held
test-tcp-cmperr      a compare answered as FAILED under both EVASION_FWD values:
                     the frame dropped without an event, its retransmission
                     scanned and the held segment released
test-tcp-reset       four resets in mid-traffic, two of them while a release holds
                     a park entry: outputs quiet and the unit idle in reset, a
                     record taken in the first cycle after it, and new traffic
                     that agrees with the model
test-tcp-release     40 flows hold five to eight segments and their gaps are
                     filled back to back while the el_rsm stub takes commands
                     slowly: paced releases, a full park table with records
                     waiting at the port, and next segments right behind the
                     last fillers diverted into the side lane; the test fails
                     unless all three occur
test-tcp-gen         an open flow with data is reopened by a SYN with a new ISN
                     after ``cur_gen`` moves to 1: the flow leaves generation 0
                     and counts in generation 1
test-tcp-sidelane    records decided before a PARK are delivered after it, 60
                     cycles late, as are the re-injected records: 24 segments
                     behind one flow's filler, then two parks beside an open
                     flow with 10 segments each; the test fails unless each
                     phase diverts more records than the lane holds and the
                     lane fills
test-tcp-aging       a UDP flow, a blocked TCP flow and a blocked UDP flow with a
                     frame every half idle timeout are not aged by an idle
                     timeout, and all three are aged a whole timeout later
test-tcp-rstdata     RST payload at ``N`` scanned before the flow ends, a partial
                     RST before ``N`` scanned from ``N`` and a full one counted
                     RETRANS without an end, RST ahead of ``N`` in and beyond
                     the window
test-tcp-retxwait    a partial retransmission right behind a frame that a rule drops
                     300 cycles after its scan, in direction 0 and in direction 1
                     across 2^32 with an in-order segment behind it: parked, not
                     scanned, dropped, ``N`` left at the dropped frame's end and the
                     segment behind scanned after the verdict; and one behind a
                     forwarded frame whose verdict comes 200 cycles late: scanned
                     from ``N`` after that verdict
test-tcp-arrival     a held segment sent just before an in-order block frame and
                     then refused (a repeat of held bytes, a conflict and a ninth
                     segment): its place precedes the block frame and the
                     refusal answers it with its code; a kept conflict behind
                     a block frame under EVASION_FWD: event written, no EVASION
                     pulse. Before places, the refusals entered the queue
                     behind the block frame and the kept conflict was counted
test-tcp-covered     compared segments that cover two to four held segments whole
                     or in part, with and without gaps between them: every held
                     segment re-injected, scanned and sent, the gaps scanned
                     from the new frame
==================== ===========================================================

The stubs deliver records from el_rsm on their own port and merge context
writes into the records they have queued, as el_fcache does. For
``test-tcp-marks`` the stub applies the writes it takes a fixed number of
cycles late, as el_fcache's port and bank arbitration can. For
``test-tcp-epoch`` a stub of el_act turns every range of the test's flow
into a drop record eight cycles after el_disp takes it, and applies it to
the store by the rules of el_fcache, the epoch compare included.

The el_rsm stub honours the pace bit as el_rsm does. Not covered yet: the
interaction with a real el_fcache (el_rsm is paired with el_tcp in ``make
test-rsm-tcp``).
