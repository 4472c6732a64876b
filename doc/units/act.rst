.. ============================================================================
.. act.rst : match collection, actions and verdicts
.. ============================================================================

el_act: actions and verdicts
============================

1. Design
---------

el_act collects the matches of every packet in a shared pool of report
groups. A group holds the match count, the most severe action so far, the
first four matches in stream-offset order and the packet id that owns it. A
packet takes a group at its first match and returns it with its done record,
so packets without a match use no group. Matches and done records enter one
three-stage pipeline in arrival order, with matches first, so every match of
a packet is applied before its done record reads the group. Offsets within a
frame are ordered by their low 12 bits, because a frame spans at most 2,048
bytes of its stream.

The storage is listed in the following table.

=============== ============ ====================================================
Table           Size         Use
=============== ============ ====================================================
head table      2048 x 9     group of each packet id, one-port SRAM
report pool     260 x 213    owner, count, action and four reports, 1R1W SRAM
group flags     260 flops    group in use, reset
action table    128 x 256    rule actions of both generation slots, one-port SRAM
block epochs    2048 x 8     epoch of each flow handle's block, one-port SRAM
block flags     2048 flops   block entry valid per flow handle, reset
result queue    4 x 293      finished packets for the verdict sequencer, flops
=============== ============ ====================================================

Each match reads its rule's action from the action table (64 rules of 4 bits
per word). Action-table loads from the rule DMA share the RAM port and
alternate with matches when both wait.

2. Pool
-------

Stage 0 reads the packet's head pointer, stage 1 reads its group, and stage
2 checks that the group is in use and owned by the packet, inserts the match
or hands the group to the result queue, and writes the group back. A match
of a packet that owns no group takes the free group with the lowest index,
and its head pointer is written in the next cycle, in which the pipeline
takes no input.

Head pointers are never cleared, so the unit needs no table clear after
reset. A head counts only when it lies inside the pool, its group flag is
set and the group names the packet as its owner. The range check matters
after reset, because the 9-bit head of a packet id that has not yet had a
match can hold any value up to 511, and the flags and the pool have no
entry beyond 259.

A head read in the cycle of an allocation is stale for that packet. The
packet's next operation takes the new group from the allocation register in
stage 1, or from the operation ahead of it in stage 2, and a group written in
the cycle it is read is forwarded from that write.

The pool has 260 groups, the number of packets that can hold one. A packet
holds one of el_disp's 256 slots from its first range to its done record, and
its matches arrive only while it holds the slot. After the slot is freed the
done record can still wait in el_disp's release read stage and output
register and in stages 1 and 2 here, four records in all. A match is taken
only while the free groups outnumber the matches in stages 1 and 2, so the
pool cannot run out and, while el_disp keeps its slot count, a match never
waits for a group. Were the pool short, matches would wait at the input
while done records are still taken and free their groups. No match is ever
dropped.

3. Order of matches
-------------------

Matches sort by stream offset in serial arithmetic, then by DFA index, then
by rule id. A new match is inserted into the four stored ones and the
latest drops out, so the stored four are the first four of the packet
whatever order the engines report them in.

4. Verdict sequence
-------------------

A finished packet goes to a four-entry result queue. For each packet the
sequencer sends a drop record first when the verdict is drop or block, then
sends the verdict to el_pbuf, then writes up to four MATCH events. The
fourth event carries the overflow flag when the packet had more than four
matches. DROP_RULE counts every drop or block verdict. A packet of a blocked
flow (section 7) sends no drop record and no event, gets a drop verdict and
counts DROP_BLOCKED. A SYN dropped behind a block (section 7) sends no event
and counts DROP_BLOCKED, and its drop record carries the rule-drop bit of
its direction without the blocked bit.

MATCHES is counted at the verdict, because the matches of a frame behind a
block can arrive before the block frame's done record. The group keeps a
16-bit match count, which saturates at 65,535 matches per frame. The count
of every packet that is not blocked is added to an amount owed, and up to
three of it leave toward MATCHES in each cycle. Matches enter at one a cycle
at most, so the amount stays below one frame's count plus the matches of the
packets in the unit, and the unit is idle only when it is zero.

The drop record names the flow and the frame's connection epoch, the action
bits to set (the direction's rule-drop bit, and the blocked bit for a block)
and the frame's first scanned sequence number as the DROPSEQ word of its
direction. el_fcache applies it in the read-modify-write of the context
bank, with the stored word in hand, by the rules in the following table.
"Before" is the serial order of sequence numbers, modulo 2^32.

=========================================================== ================================
Stored context                                              Effect of the drop record
=========================================================== ================================
EPOCH byte differs from the record's epoch                  none, the record is discarded
EPOCH byte equal                                            action bits ORed into ACT
rule-drop bit or el_tcp's DROPV bit of the direction set,   DROPSEQ of the direction kept
record's sequence number not before the stored DROPSEQ
rule-drop bit or el_tcp's DROPV bit of the direction set,   DROPSEQ of the direction written
record's sequence number before the stored DROPSEQ
neither bit set                                             DROPSEQ of the direction written
=========================================================== ================================

Action bits are therefore never cleared by a record, so a drop in one
direction keeps the other direction's rule-drop bit and a block after a drop
keeps the drop bit. The earliest mark of a direction stays, whatever order
the drops arrive in, so a retransmission of any dropped byte is dropped
(RETRANS). This covers el_tcp's own drop (an overlap conflict or a hold
timeout with the drop policy) recorded before the verdict of an earlier
frame's rule drop arrives. Two rules for el_tcp's writes go with these. An
el_tcp write that carries the EPOCH byte writes the ACT byte from el_tcp's
data too, which clears the action bits of the old connection even when a
record landed after el_tcp read the context. An el_tcp write of a
direction's DROPSEQ bytes is not applied while that direction's rule-drop bit
is set after the write, unless its sequence number lies before the stored
DROPSEQ. el_tcp sets a mark only while it sees no drop, so this rule acts
only when a record landed after el_tcp read the context, and then the
earlier of the two marks is kept. el_tcp in turn takes a direction's
DROPSEQ from the delivered context whenever that direction holds a rule
drop there, and not from the view of its own it keeps in its history, so
it uses the earliest mark as soon as a delivery carries it.

A 32-bit serial compare does not fit between the bank read data and the
merge at 600 MHz, so a drop record, and an el_tcp write that carries DROPSEQ
bytes, holds its bank for one cycle between the read and the write half. In
that cycle each direction's 16-bit halves are compared from the held read
data (the borrow of the low half, the sign of the high difference and
whether the high difference is 0 or 0x8000), and the write half joins them
in a few gates. Other writes keep the read-then-write of two cycles.

The bytes a write applies, after these rules, are also merged into the
deliveries still queued in el_fcache, so a delivered context never holds
action bits or marks that the bank does not. The rules lie between the read data
of a bank and its write data and delivery merge. ``make synth-unit
UNIT=el_fcache_ctx`` (file list ``rtl/fcache_ctx.f``) at commit ``77e1608``,
before the mark compare, gives 104,187 cells, 32 macros and 416.3 ps of
setup slack at the slow corner after synthesis, from the input ``enable``.
On the same run the worst path from a bank's read data, through the epoch
compare into a slot of the el_rsm delivery queue, has 661.6 ps. Before the
rules the unit had 103,488 cells and 965.1 ps on its worst path from the
bank read data. With the compare, the same target at commit ``9dd123d``
gives 104,435 cells, 32 macros and 403.8 ps, again from the input
``enable``, so no path through the compare is worse. No placed run has been
made. The record port has a mode
input, which el_top ties high. With the input low the port makes plain
byte-masked writes, which the el_fcache unit test uses to count writes in
the ACT byte.

5. Connection epoch
-------------------

el_disp keeps each packet's connection epoch, taken from its first range, in
its slot table with the other done fields (256 x 90 bits), and the done
record carries it to el_act and on in the drop record. When a SYN starts a
new connection while a frame of the old one is still being scanned, the
drop or block decided for that frame is discarded by the epoch compare if
el_tcp's write of the new epoch is in the bank first, and cleared by that
write otherwise. The frame's own verdict is unaffected. A drop record of the
new connection always finds its epoch in the bank, because el_tcp hands a
range to el_disp only after the context write that carries the range's
epoch has been granted (el_tcp unit document, section 4.1). The epoch is 8 bits,
so a record would be applied to a connection exactly 256 epochs younger,
which needs 256 SYNs of one 5-tuple during the scan of one frame.

A SYN that starts a new connection behind a block is dropped and counted
DROP_BLOCKED, and still starts the new connection (sections 7.2 and 12 of the
interface specification). When the block reached the context first, el_tcp
drops the SYN itself, starts the connection, which clears the ACT byte, and
marks the SYN's payload dropped. When the SYN was classified first, it waits
in el_pbuf behind the block frame, whose block drops it, and el_tcp marks it
as the end of its flow's old connection, so el_pbuf lifts the block for the
frames after it. A SYN with payload has been scanned in the new connection
then, and its done record reaches this unit after the block frame's. The
block entry holds the old epoch, so the SYN is told apart by its START bit
and gets the outcome of section 7. Every other frame of the new connection
is left alone.

6. Verification
---------------

``make test-act-verdict`` loads random action tables and sends 3,000
packets on 8 flows with up to nine matches each. Up to 256 packets are open
at once, as many as el_disp has slots, their matches interleave, half of
them back to back on one packet, and packet ids are reused after their
verdicts. Finished packets wait for their done record in larger numbers
than el_disp allows, so the pool runs short and matches wait at the input.
Every output sees random back-pressure. Each flow's epoch moves on with one
packet in four, so block entries meet packets of their own and of other
epochs, and the model keeps an entry per flow, applied in done-record order.
The test checks every verdict, the drop record and its epoch before each
drop or block verdict, every report field, the overflow flag, and MATCHES,
DROP_RULE and DROP_BLOCKED. It fails unless at least 50 packets are blocked.
A directed part runs first on a flow of its own: a block, then packets of
the same epoch whose done records follow at one, two and three cycles, a
packet of the next epoch and a packet without matches, and after a handle
fill a packet of the old epoch, which is not blocked. With either set
register disabled the directed part fails. Before the fill, a block is
followed by a done record with the START bit one epoch later that matches a
block rule itself. It must be dropped as blocked, with a drop record of its
own epoch that sets the rule-drop bit and not the blocked bit, and the frame
of that epoch behind it and a START frame two epochs on are not blocked.

``make test-act-reset`` runs the same traffic but asserts reset after 600
verdicts, with more than 100 packets open. The packets open at the reset
are dropped from the model, their ids are used again, and the action table
is loaded again, its first word in the first cycle after the reset. The
second run of 3,000 packets is checked in full.

The test is built with random initial contents of every register and RAM,
so head pointers beyond the pool and groups with stale owners are met from
the first packet. ``make test-act-seeds`` runs it with eight further seeds.
The bound checker ``el_act_chk`` checks the output handshakes, that the
free count equals the number of clear group flags, that an allocation
takes a clear group and a release a set one, and that the result queue is
never full when a done record reaches it. A pool without the range check
fails ``test-act-seeds`` on three of its eight seeds.

``make test-act-record`` runs el_act with el_fcache_ctx and checks every
context it reads back against the rules of section 4, applied in the order
the context store grants the writes. Directed cases come first: rule drops
in both directions with a second drop of the first direction, a block after
a drop with a frame behind the block, a block of an old epoch after a new
one, and el_tcp's own mark against a rule drop in both orders. The earliest
mark is checked in both orders named in section 4: el_tcp's mark recorded
before the record of an earlier frame's rule drop, which replaces it, and a
rule drop that lands before el_tcp's write of an earlier and then a later
mark. Marks across the 2^32 wrap and at a high-half distance of 0x8000 with
and without a borrow close the directed part. Then 6,000 drop and block
records meet random el_tcp writes, a tenth of them with a new epoch, reads
and deliveries on 16 flows across the four banks, and a quarter of the
records carry an older epoch. Deliveries of both queues wait while el_tcp's
ready is low three cycles in four, and each must hold, when taken, every
write granted up to two cycles before, or three for a write with a mark
compare. The test fails unless stale records, kept and earlier marks of
records and of el_tcp writes all occur and at least 1,000 reads and
deliveries are checked.

``make test-top-ruledrop`` sends rule drops in both directions on four flows,
with a second drop in the first direction, and then retransmissions of the
first dropped bytes of each direction, which the reference model drops and
counts in RETRANS. ``make test-top-epoch`` sends, on four flows, a
1,500-byte frame that ends in a drop rule's pattern followed at once by the
SYN of a new connection whose sequence numbers lie after the dropped bytes,
and then data and a retransmission of the new connection, which the
reference model forwards. Run on the design before the drop-record rules,
``test-top-ruledrop`` forwards all eight retransmissions of dropped bytes,
and ``test-top-epoch`` drops the four retransmissions of the new
connections for the old connection's mark.

``make test-top-blockqueue`` sends, on two flows, a 1,500-byte frame that
ends in a block rule's pattern with a reply frame carrying a drop rule's
pattern right behind it, and later frames of both directions after the
verdicts. The reply's stream is scanned beside the longer frame's, and its
done record reaches el_act about 5,100 cycles before the block frame's. The
block entry of section 7 drops the reply as blocked, because el_disp sends
the done records of one flow in order. Before el_disp kept that order, the
test failed on the reply's counts and MATCH event.

7. Frames queued behind a block
-------------------------------

A frame of a blocked flow that el_tcp classified before the block record
reached the context is scanned and reaches el_act. The specification drops
it as a frame of a blocked flow, without match reports. el_act gives it that
outcome with a block entry per flow handle (valid flag in flops, epoch in a
2048 x 8 one-port SRAM, indexed and never searched):

* el_disp sends the done records of one flow in the order of their first
  ranges, so the done record of a frame behind a block reaches el_act after
  the block frame's.
* A done record reads its handle's epoch in stage 0 and is checked in stage
  2. A done record that owns a block verdict there, and is not blocked
  itself, sets the entry with its epoch. The epoch is written from a set
  register in the next cycle, in which no done record is taken, so the RAM
  needs one port. The epochs set in the two cycles before a done record
  reaches stage 2 are not in its read data and come from the two set
  registers. A done record whose entry is valid with its own epoch is
  blocked.
* A flow with a frame in flight is pinned in el_fcache from its lookup to
  its release by el_pbuf, which follows its verdict, so the handle names the
  flow for as long as any of its done records can reach el_act. el_fcache
  reports every handle it fills (``install_valid`` and ``install_flow``,
  wired to ``fill_valid`` and ``fill_flow``), and the entry is cleared. A
  flow that ends while blocked and is created again with the same 5-tuple
  starts at epoch 0 and can take the same way, so without the clear its
  frames would find the old entry. ``el_act_chk`` asserts that a fill never
  names the handle whose entry is set in the same cycle.
* A done record with the START bit (the payload of a SYN that started a new
  connection on an open flow) whose entry is valid with the epoch just
  before its own is the SYN behind the block. It gets a drop verdict, no
  match event and no MATCHES, counts DROP_BLOCKED, and sends a drop record
  with its own epoch that sets its direction's rule-drop bit and offers its
  first scanned sequence number as DROPSEQ. The new connection's ``N`` has
  passed the payload in el_tcp, so the mark makes a retransmission of those
  bytes a dropped retransmission, as when el_tcp drops the SYN itself. The
  SYN does not set the entry, even when its own bytes match a block rule.
  el_tcp sets START only on a flow that is not closing, because a flow that
  ended lifts the block in el_pbuf before its next SYN.
* el_top adds el_act's DROP_BLOCKED increment to those of el_tcp and
  el_pbuf.

``make synth-unit UNIT=el_act`` at commit ``c1d0246`` gives 25,667 cells,
15 macros and 177.3 ps of setup slack at the slow corner after synthesis,
on the pool path from ``act_group_s2`` to ``act_last_group``. The unit had
13,756 cells and 14 macros before the block entries. Most of the growth is
the 2,048 valid flags with their decoder and read select. With the START
rule, the same target at commit ``364ebf6`` gives 25,823 cells, 15 macros
and 167.8 ps on the same pool path. No placed run has been made.

``test-top-blockqueue`` needs el_disp's done records of one flow in order as
well, and so does the START rule above.

``make test-top-synpending`` sends, on four flows, a SYN with 120 bytes of
payload that carry a report rule's pattern right behind a 1,500-byte block
frame, so flow tracking starts the new connection before the block verdict.
After the verdicts it sends the SYN again with other bytes, the SYN without
payload, the handshake, the SYN's bytes again as data and the rest of the
stream. The reference model drops the SYN (DROP_BLOCKED) without a MATCH
event and drops both copies of its bytes as retransmissions (RETRANS). Run
before the START rule, the SYN's match was reported and both copies were
forwarded unscanned.
