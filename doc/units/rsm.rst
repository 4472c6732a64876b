.. ============================================================================
.. rsm.rst : reassembly store
.. ============================================================================

Reassembly store (el_rsm)
=========================

1. Design
---------

``el_rsm`` keeps the TCP segments that arrive ahead of a gap in DRAM and
hands them back to ``el_tcp`` once the gap is filled. A held segment is the
whole frame, copied from ``el_pbuf`` into one 2 KiB block. Each flow has a
64-byte segment list in DRAM, indexed by its slot, with up to eight entries
sorted by sequence number within each direction. Free blocks live on a stack
in DRAM with a 32-entry cache on chip.

The unit is built from the modules listed in the following table.

================  ===============================================================
Module            Content
================  ===============================================================
``el_rsm_disp``   command window, start of commands on the engines, stale slots
                  (section 4.4)
``el_rsm_ctl``    one command engine: command registers, the 32-word data buffer
                  (``el_fifo_sram``) that carries block data in either
                  direction, request muxes and the records sent to ``el_fcache``
``el_rsm_seq``    command sequencer of an engine
``el_rsm_hold``   frame reads from ``el_pbuf`` and block write bursts of a hold
``el_rsm_rel``    block read bursts and frame writes to ``el_pbuf`` of a release
``el_rsm_cmp``    compare of a frame's bytes with held bytes
``el_rsm_list``   list record of the command, insert, coverage and release scan,
                  overlap selection
``el_rsm_free``   free-block cache, stack top and stack initialization
``el_rsm_port``   turns of the engines at the record, pin, frame write, free and
                  block return ports, packet ids back to their engines
``el_rsm_turn``   round-robin turn at one shared port, held while a transfer or
                  a frame is open
``el_rsm_axi``    DRAM request merge, pending-write table, marks of failed writes,
                  list write responses
================  ===============================================================

Three command engines (``EL_RSM_ENGINES``) run commands at once. Engine 0
takes every command; engines 1 and 2 take RELEASE without COMPARE, SKIP and
FREE, and have no frame store, hold copy or compare. Commands wait in a
window of eight (``EL_RSM_WINDOW``), and each cycle the oldest command that
may start is handed to an engine: a HOLD or a RELEASE with COMPARE when
engine 0 is free, any other command when an engine is free, the lowest one
above 0 first. A command may start only when no older command in the window
and no running command has its slot, so the commands of one slot, and so of
one flow, run one at a time in arrival order. Commands of different flows
run in any order. A release, skip or FREE does not wait for a hold of
another flow ahead of it, so the skips of hold timeouts go on while holds
are stored (section 3.7). The block transfers
inside a command are pipelined in bursts of up to 16 beats.

2. Ports
--------

The ports are those of the ``u_rsm`` instance in ``el_top``. They are listed
by group in the following table.

=============================  =========  =====================================================
Group                          Direction  Use
=============================  =========  =====================================================
``tcp_*``                      in         commands (op, packet record, flow, slot, sequence)
``fc_valid``, ``fc_pkt``,      out        re-injected, refused and compare records
``fc_flow``
``fc_op_*``                    out        PIN and UNPIN of the flow (section 3.5)
``pbuf_rd_*``, ``pbuf_rsp_*``  out/in     reads of a frame's words and cell chain
``pbuf_wr_*``, ``pbuf_id*``    out/in     re-injected frame words and the new packet id
``pbuf_vd_*``                  out        free of a stored frame's cells, ``pbuf_vd_kept`` for
                                          a kept conflict (section 7)
``axi_*``                      out/in     client 1 of ``el_axi_arb``
``evq_*``                      out        unused, ``evq_valid`` stays low
``cfg_*``, ``init_*``          in/out     base addresses, block count, stack build
``cnt_inc[2:0]``               out        HELD and RELEASED strobes, bit 1 (HOLD_REFUSED) low
``hold_waiting``               out        a HOLD or a compare waits in the window for engine 0
``idle``                       out        no command, no DRAM transaction open
=============================  =========  =====================================================

3. Commands
-----------

3.1 HOLD
~~~~~~~~

The segment is described by the packet record (id, length, port, direction,
payload offset and length, flags) and by ``tcp_seq``. The record's aux field
carries the direction's held count and lowest held sequence number before the
command, and aux bit 39 is set when the other direction holds segments. When
the count is zero and bit 39 is clear, the flow holds nothing, so the list
record is taken as empty without being read and is written whole afterwards,
whatever the outcome. Otherwise the record is read. The entries of the
direction are then scanned once to measure how far held sequence numbers
cover the segment. A FIN counts as one sequence number after the payload,
both in the segment and in every held entry. The segment is handled as
follows, in this order of checks.

==================================================  ============================================
Condition                                           Handling
==================================================  ============================================
a payload byte at or beyond a held FIN's number     refused with CONFLICT and FIN_CONFLICT (aux
                                                    bit 36) without a compare, also under KEEP;
                                                    HOLD_REFUSED is not counted
bytes overlap held bytes of the direction           overlap compare (section 3.3); a difference
                                                    refuses the hold with CONFLICT set, and
                                                    HOLD_REFUSED is not counted
eight entries held, or frame above 2,016 bytes      refused, HOLD_REFUSED counted, except for
                                                    a conflict without KEEP
every sequence number already held                  refused, HOLD_REFUSED counted, unless
                                                    a kept conflict (section 7)
no free block, or no stale slot left (section 4.4)  refused, HOLD_REFUSED counted
otherwise                                           stored, HELD counted
==================================================  ============================================

A stored segment pops a block from the cache (waiting for a refill when the
cache is empty and the stack is not) and writes the segment header and the
frame words to the block. Once those writes are answered, the whole list
record is written with the new entry in place. Only when that write is
answered OKAY does the unit count HELD and free the frame's cells with
``pbuf_vd``. A refused segment
keeps its cells: the unit sends the command's packet record back with ptype
HOLD_NAK, and ``el_tcp`` enqueues the frame to ``el_pbuf``. The refusal's aux
field holds the direction's current held count and lowest held sequence
number, CONFLICT (bit 37) when the refusal comes from a difference, and
REFUSED (bit 39) when the table above counts HOLD_REFUSED. The unit does not
count HOLD_REFUSED itself. el_tcp hands the mark to ``el_pbuf``, which counts
HOLD_REFUSED when the frame is dropped and DROP_BLOCKED instead behind a
block (el_pbuf, section 3.3), since a block verdict of a frame ahead can
still be on its way when the hold is refused.

A FIN without payload is held like any other segment and takes one of the
eight entries. It is refused when its sequence number lies inside a held
segment or on a held FIN. Only payload bytes take part in the overlap
compare. The list entry keeps the FIN in its fin bit (interface
specification, section 3.3). A segment with a payload byte at or beyond the
number of a held FIN conflicts with it (interface specification, section
8.5). The list evaluation finds it for every entry at once, from the same
difference of sequence numbers as the overlap check, and the unit then
refuses a HOLD, or answers a compare, with CONFLICT and FIN_CONFLICT set and
no byte compare, so ``el_tcp`` drops the frame whatever EVASION_FWD says.
A FIN without payload beyond a held FIN is held as usual.

A HOLD of a frame of up to 2,016 bytes takes its block as soon as the cache
offers one and copies the frame while its list record is read and scanned,
so the list read does not add to the time of a HOLD. When the checks then
refuse the segment or find an overlap, the unit waits for the end of that
copy, returns the block to the cache and handles the segment as the table
says, with a new copy after a compare without difference.

3.2 RELEASE, SKIP and FREE
~~~~~~~~~~~~~~~~~~~~~~~~~~

RELEASE carries the lowest held sequence number of the direction given by the
record's dir bit. The entries of that direction are taken in list order while
each starts at or before the running end of the released sequence numbers,
which begins at ``tcp_seq`` and moves to the end of each taken entry that lies
further on, its FIN included. A RELEASE with the pace bit (aux bit 36) takes
only the first such entry (``EL_RSM_RELEASE_MAX`` is 1), and the entries it
leaves are kept and counted in the summary of its record.
SKIP takes every entry of the direction. The new list record is written
first, and the unit waits for its write response. ``fc_op`` PIN is then
sent, and each taken entry
is read back from DRAM, written into ``el_pbuf``, and re-injected as a
REINJECT record with the id that ``el_pbuf`` returned. A block goes back to
the free cache only after its record has been accepted on ``fc_*``, and
RELEASED is counted at the same time. UNPIN follows the last record. A
RELEASE or SKIP that takes nothing sends one REINJECT record without a frame
instead, with aux bit 39 (VOID), the last flag and the direction's held
count and lowest sequence number, so that the park of the flow always ends.

FREE drops every entry of the command's direction only. It writes the list
record without them and returns their blocks to the cache once that write is
answered OKAY. No record is sent.

3.3 Overlap compare
~~~~~~~~~~~~~~~~~~~

Bytes received first win. A HOLD whose bytes overlap held bytes of the same
direction, and a RELEASE with the COMPARE bit (aux bit 37), compare the
frame's overlapping payload bytes with the held ones byte for byte. The frame
is first read from ``el_pbuf`` into a 64-word frame store of two banks, even
and odd words. Then, for each overlapping entry, the block's header word is
read for the held payload offset, the held words that cover the overlap are
read in bursts, and each held word is compared with the two frame words under
it, shifted into place, with a byte mask for the ends. The compare stops at
the first entry that differs.

A RELEASE with COMPARE changes nothing in the list. It answers with PIN, the
command's packet record with ptype REINJECT, ORIGIN (aux bit 38) set, CONFLICT
(aux bit 37) set when any byte differs or a payload byte lies at or beyond a
held FIN, FIN_CONFLICT (aux bit 36) in the latter case, and the direction's
held summary, and then UNPIN. The frame's cells are left in ``el_pbuf``.

3.4 Re-injected record
~~~~~~~~~~~~~~~~~~~~~~

The record is rebuilt from the segment header, as listed in the following
table. Fields that are not listed are zero.

================  ==============================================================
Field             Value
================  ==============================================================
id                packet id returned by ``el_pbuf``
len, port, dir    from the segment header
poff, plen, seq   from the segment header
flags, ack        from the segment header
ptype             REINJECT
aux               last record of the command: last flag, count and lowest
                  sequence number of the entries of the direction still held;
                  other records: zero
================  ==============================================================

3.5 Pins and contract with el_tcp
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A HOLD hands the frame's pin to the unit, which returns it with UNPIN when the
command ends, after the refusal record when there is one. A release or a
compare takes its own pin with PIN before its first record and returns it
after the last. ``el_fcache`` gives every record it delivers from this unit a
pin of its own. List records are never cleared by the hardware, so the unit
relies on these rules from ``el_tcp``:

* a HOLD's aux count and bit 39 are zero only when the flow holds nothing;
* RELEASE, SKIP and FREE are sent only for a flow that holds segments, or
  whose list record is its own and may list segments;
* the flow handle stays valid while a command is queued.

FREE reads the record whatever its aux count says. A flow whose context the
flow table lost while it held segments is freed by FREE of direction 0 and
then of direction 1, which together free every block that its record lists
and leave the record empty (el_tcp unit document, section 3.3). The
commands of one slot run in arrival order, so the two commands find the
record as the flow's last command left it.

3.6 Progress
~~~~~~~~~~~~

An engine waits on ``fc_*`` while it holds a refusal, a compare answer or a
re-injected record, and it takes no command until its current one has
ended. The engines take turns at each shared port, a record or pin operation
keeps its turn until it is accepted, and a frame keeps the frame write port
from its first word to its last. ``el_fcache`` queues these records apart from packet records, in four
entries of their own, and delivers them to ``el_tcp`` on a port of their
own. ``el_tcp`` takes them ahead of new records and keeps four of the six
entries of its command queue for the commands they make, so it never stops
taking them while this unit is busy (the el_tcp section, 5.5). Every wait of
an engine on ``el_fcache`` therefore ends, each engine finishes its command,
and the window and the command queue of ``el_tcp`` drain. The engines'
other waits are on DRAM, ``el_pbuf`` and the free-block cache, none of which
waits for ``el_tcp``. A frame that holds the frame write port waits only
for its own block reads, which were issued with room in its engine's
buffer.

3.7 Rate
~~~~~~~~

At 60 cycles of DRAM latency a HOLD of a flow that holds nothing waits for
two write responses in a row, its block's and its list record's, and takes
engine 0 for about 150 cycles. A SKIP of one segment waits for a list read,
its list write response and the block read, about 230 cycles, on any
engine. Holds are therefore stored at most about once every 150 cycles, and
the two release engines apply the skips of their hold timeouts about once
every 115 cycles even while holds go on, so the skips keep up with the
holds (interface specification, section 8.7). These are estimates from the
DRAM round trips; ``test-top-holdrate`` measures the result at the top
level, 300 holds taken from s_axis one every 140 cycles and their timeouts
applied within the bound.

The window has eight entries so that the skips pass the holds that wait for
engine 0. el_fcache issues no new packet while a hold waits (el_fcache,
section 3.2), but the packets already past that point, misses and fills
among them, still make holds, and in ``test-top-holdrate-many`` up to eight
holds wait at once.

4. DRAM use
-----------

4.1 Layouts and requests
~~~~~~~~~~~~~~~~~~~~~~~~

The block, list and stack layouts are those of the interface specification,
section 3.3. Block ``b`` is at ``BLOCK_BASE + 2048b``, the list of slot
``s`` at ``LIST_BASE + 64s`` and stack entry ``k`` at ``STACK_BASE + 4k``.
The list entry has a 15-bit block field, so BLOCKS must not exceed 32,768.
The requests of the unit are listed in the following table, where ``e`` is
the index of the engine that issues the request. Read data is taken by the
engine whose index the tag carries.

================  ===========  =====================================================
Request           Tag          Bursts
================  ===========  =====================================================
block write       0            header and frame words, up to 16 beats each
block read        4e + 2       first burst sized from the payload length plus 96
                               header bytes, the rest after the header arrives;
                               beats past the frame are discarded
compare reads     2            header beat, then the words of the overlap
list read         4e           2 beats
list write        0            2 beats, the command waits for the response
stack build       0            up to 16 beats at 512-byte boundaries
stack spill       0            1 beat of eight entries
stack refill      1            1 beat of up to eight entries
================  ===========  =====================================================

Every burst stays within one 2 KiB block, list record or stack beat, so no
burst crosses 4 KiB. A read is issued only when its engine's data buffer has
room for all its beats, so ``axi_rready`` is always high and the shared response
queue of ``el_axi_arb`` never waits on this unit. The copy from ``el_pbuf``
issues a word read only when the buffer has room for its response, and a
block write burst starts only when all its beats are in the buffer.

4.2 Error responses
~~~~~~~~~~~~~~~~~~~

``el_axi_arb`` records and counts every error response. The unit limits
the damage of each one to the command that met it, as listed in the
following table (interface specification, section 10.3). None of these
outcomes counts HOLD_REFUSED or RELEASED.

=====================  ==================================================================
Access                 Handling
=====================  ==================================================================
block write of a hold  the hold waits for the write responses of its block before it
                       frees the frame's cells; a failed one puts the block back and
                       refuses the hold, with CONFLICT when the segment was a kept
                       conflict
block read of a        the segment is dropped and a lost record takes its place
release                (below)
list read              tried again up to three times; after the fourth failure the
                       record is neither used nor written back, a hold is refused, a
                       compare is answered with FAILED (aux bit 36), a release or skip
                       ends with a VOID record that reports nothing held, and FREE ends
compare read           the compare stops; a hold is refused, a compare is answered with
                       FAILED; a failed header beat ends the entry without data reads
stack refill read      the beat stays on the stack and is read again; the pool counts
                       as empty until a refill succeeds, so an allocation is refused
                       instead of waiting
stack spill write      the top moves only after the response; the beat is written
                       again up to three times, then given up with its eight blocks
initialization write   the stack ends below the first failed burst of 16 beats
list write             written again up to three times; after the fourth failure the
                       slot is kept as stale (section 4.4), a hold is refused, a
                       release or skip ends with a VOID record that reports nothing
                       held, and FREE ends; the blocks of the record and the block
                       of the hold stay out of the pool; while every stale slot is
                       taken by other flows, written again until a write succeeds
=====================  ==================================================================

A refusal for an error carries the held summary of the command when the
list record could not be read, and ``el_tcp`` drops the frame as it drops any
refused hold. A compare answer with FAILED and without CONFLICT makes
``el_tcp`` drop the frame without an EVASION event and without a drop mark,
so a retransmission of its bytes is tracked as usual.

A failed header beat of a release gives no frame length, so no frame is
written to ``el_pbuf``. After a failure on a later beat the frame is written,
and the unit frees it with ``pbuf_vd`` once ``el_pbuf`` returns its id. In
place of the re-injected record the unit sends a lost record without a
frame, as listed in the following table. The release goes on with the next
entry.

================  ==============================================================
Field             Value
================  ==============================================================
dir, seq, plen    from the list entry
flags             FIN from the list entry, other flags zero
ptype             REINJECT
aux               bit 37 (LOST) set, ORIGIN clear; on the last record of the
                  command also the last flag, count and lowest sequence number
other fields      zero
================  ==============================================================

A failed block write sets a mark on the block in ``el_rsm_axi``, which the
put of the block clears. A hold is the only command that writes a block, it
runs on engine 0 alone, and it puts a failed block back before it ends, so at
most one mark is in use,
which ``el_rsm_chk`` asserts. The table keeps four marks. A segment is listed
only after its block writes are answered without error, so no listed block
carries a mark, and the compare and the release do not look the marks up. A
block goes back to the free cache only after all its writes are answered, and
a segment refused after its early copy, and FREE, wait for the write
responses of their blocks.

4.3 Pending-write table
~~~~~~~~~~~~~~~~~~~~~~~

All writes use one tag, so their responses return in issue order. The table
is a queue of 16 entries, each holding the 2 KiB granule of one write and
the engine that issued it, from its address handshake to its response, which
goes to that engine. The engines take turns at the write and read address
channels, and a write burst keeps the write channel from its address to its
last beat. A read whose granule matches a queued
write, the write being presented, or the write being loaded in the same
cycle, waits. The compare is coarse: a list read can wait for the write of
another list record in the same granule, which costs time only. A write is
held back while the table is full.

4.4 List writes
~~~~~~~~~~~~~~~

Every command that changes a list writes the whole 64-byte record and waits
for the write response before it goes on, so its effects follow an OKAY
response only. An error response writes the same record again, up to four
attempts in all, and one to three errors cost only time. The write response
of a list record is told apart from block and stack writes by the
pending-write table, and each engine has at most one list write open.

When the fourth attempt fails, the record in DRAM may be the old one, the
new one, two beats of different versions or anything else. The unit then
keeps every block that the record may list out of the pool: the blocks taken
by a release, a skip or a FREE are not put back, and the block of a hold is
neither listed nor returned. A block can therefore leave the pool, but it is
never handed out twice. The command ends as after four failed list reads,
and the hold's refusal carries the command's own held summary and CONFLICT
when it was a kept conflict. HOLD_REFUSED is not counted.

The slot of such a record is entered in a table of four stale slots in
``el_rsm_disp``, which every engine reads. Write responses come one per
cycle, so at most one engine enters or removes a slot in a cycle. A command
whose slot is stale issues no list read and is
handled as if four reads had failed, except a HOLD of a flow that holds
nothing, which writes the record afresh. An OKAY response to that write
removes the slot from the table. The release and skip answers with nothing
held, and ``el_tcp`` clearing the count of a freed direction, bring the flow
to that point.

While the four entries hold other slots, a record given up could not be
entered, and a later command of its flow would read two versions or worse,
which can list a block twice. The unit therefore never gives up such a
record. A HOLD of another flow is refused at its block allocation as when
the pool is empty, after any overlap compare, so HOLD_REFUSED is counted and
a kept conflict carries CONFLICT. Its early copy is not started, and the
empty record of a refused hold of a flow that holds nothing is not written.
That flow still holds nothing, so its next hold does not read the record
either. A RELEASE, SKIP or FREE of another flow cannot be refused without
losing held segments, so it writes its record again until a write is
answered OKAY. Each failure is counted by ``el_axi_arb``, and a record whose
writes always fail keeps its engine on that command until the next reset,
and the later commands of its slot wait with it. A
record is thus given up only when its slot is, or can be, in the table, and
no block is handed out twice or returned twice.

Waiting costs one DRAM write latency per command. The commands of other
flows overlap it on the other engines, and a hold of another flow on the
next free turn of engine 0.

5. Free-block cache and initialization
--------------------------------------

On ``init_start`` the unit writes index ``k`` at stack position ``k`` for
every block, eight entries per beat, in bursts of up to 16 beats. The last
beat may carry indices past BLOCKS, which are never read. When every write
response has returned, ``init_done`` pulses and commands are accepted. The
stack top is then BLOCKS and the cache is empty.

The cache is a last-in first-out array of 32 block indices in flops. Below
eight entries it refills one stack beat. The first refill takes only the
entries below the top when BLOCKS is not a multiple of eight, so the top
stays aligned to a beat afterwards. Above 24 entries it spills eight entries
as one beat. Refill and spill never overlap. The pool is empty when the
cache and the stack are both empty and no refill is running.

6. Reset
--------

Every control register is reset. A command in progress is lost with its
segment and its blocks, since the stack is rebuilt by the next
initialization. The stale slots are cleared as well, because the
initialization also clears the flow table, so no flow refers to a list
record written before the reset. After reset the unit accepts no command until
``init_done``.

7. Not built and limits
-----------------------

The following items are not built in this version:

* while four stale slots are kept, holds of other flows are refused, and a
  release, skip or FREE of another flow whose list writes always fail keeps
  its engine and the commands of its slot (known issues);
* a list record that cannot be read in four tries leaves its blocks listed,
  and they leave the pool if a later hold of a flow that holds nothing
  writes the record afresh;
* no event records: ``el_tcp`` writes the EVASION event;
* one hold at a time, on engine 0;
* the compare takes the sequence number of a frame's first payload byte from
  the record's seq field, without the SYN offset.

With POLICY.EVASION_FWD set, ``el_tcp`` marks every HOLD with aux bit 38
(KEEP). A conflicting segment is then stored, ending where the first later
held segment that it overlaps begins, so the held bytes win at release, and
its FIN is cleared in the header. A conflicting segment that reaches past a
later held segment (one that ends before the segment does) would keep bytes
on both sides of it, which its single entry cannot describe, so it is refused
after the compare with CONFLICT set and HOLD_REFUSED counted, and ``el_tcp``
writes the EVASION event and drops it. ``el_rsm_list`` finds such an entry at
EVAL, from the same end difference as the held-FIN check. After the list
write the unit frees the frame's cells with ``pbuf_vd_kept`` set, and
``el_pbuf`` counts EVASION at the frame's place in its flow's order unless
that place is behind a block. The count therefore does not depend on how the
segment later leaves the store. The unit then sends the command's record as
HOLD_NAK with CONFLICT and KEPT (aux bit 38), from which ``el_tcp`` writes
the EVASION event. The segment header carries the kept bit (bit 112), which
the unit writes and does not read. A kept conflict whose block or list write
fails is refused with CONFLICT instead, so it is counted through the refusal
(section 4.2).

A conflicting segment whose sequence numbers are all held already, and which
reaches past no later held segment, is stored in the same way with a payload
length of zero and no FIN, both in its entry and in its header. The entry
takes one of the eight and keeps no byte, so it never covers a sequence
number or takes part in a compare. It is released in list order behind the
held segments that cover it, and ``el_tcp`` forwards the re-injected frame
without scanning it. A kept conflict that finds no free block is refused with
CONFLICT set and HOLD_REFUSED counted, and ``el_tcp`` drops it.

The overlap compare comes before the limit of eight entries, the frame
length limit and the block allocation, so a full list, a long frame or an
empty pool never hides a conflict (interface specification, section 8.5). A
conflicting segment that would be the ninth entry or whose frame is above
2,016 bytes is refused with CONFLICT set. HOLD_REFUSED is counted for it only
under KEEP, and ``el_tcp`` writes the EVASION event and drops the frame in
both cases. A frame above 2,048 bytes never reaches the unit. Should one
arrive, it is refused before the compare, whose frame store holds 2,048 bytes.


8. Verification
---------------

The testbench ``dv/unit/rsm/tb_el_rsm.sv`` drives commands from a reference
model of the lists and the block pool. It contains a sparse DRAM model with
random latency and backpressure, reads of different tags returned out of
order and writes applied only when their response is sent, a packet-buffer
model with scattered cell chains, and flow-cache and ``el_tcp`` stubs with
random ready. It checks the order of each flow's records and pin operations
and every field of each record, the bytes of every re-injected frame and the
kept bit of its segment header as its engine's release reads it, every freed
packet id, its flow's order and its kept mark, the counter strobes, and at
the end that every block is on the stack or in the cache exactly once. The
model decides a hold's refusal for an empty pool in the order the commands
are sent, so while the pool may run out the stub sends a hold only after the
releases before it have ended, and the next command only after a hold that
finds no block. ``dv/checkers/el_rsm_chk.sv`` checks every handshake, burst
size, alignment and 4 KiB rule, write-data order, reads that overlap a write
without response, that no block goes back to the cache while a write to it
is open, pins per flow, one packet id for each frame written, byte counts,
idle, that no kept conflicting segment reaches past a later held segment,
that every free marked kept is followed by the kept-conflict record of the
same frame before the next marked free, that no kept-conflict record comes
without such a free, that no two engines run commands of one slot, and that
a stale slot is entered or removed by one engine at a time, set only by a
record given up and cleared only when its record is written. It keeps a map
of the free blocks and checks that no block is handed out while in use and
none is returned while free. ``dv/checkers/el_rsm_ctl_chk.sv``, bound into
each engine, checks the engine's pin balance, that it takes a command only
without a pin, that no list record of a kept slot is read or written except
by a hold of a flow that holds nothing, that a record is given up only when
its slot is kept or an entry is free, and that only such a hold's OKAY
clears the entry. The tests are listed
in the following table and run with ``make test-rsm-<name>``.

===================  ==============================================================
Test                 Content
===================  ==============================================================
``order``            three and four segments held out of order, then released
``full``             list full, a duplicate refused, ninth entries over held
                     bytes with and without a difference and KEEP, an oversize
                     frame, frames of 2,040 to 2,048 bytes over held bytes with
                     and without a difference, SKIP of both sides; refused frames
                     keep their cells
``pool``             12 blocks: pool empty, FREE alone, holds again
``free``             FREE of each direction
``skip``             SKIP over gaps
``slowb``            write responses after 300 to 700 cycles, release right after
                     hold, so reads wait on unacknowledged writes
``random``           1,500 random commands with overlapping and changed copies and
                     compares, 61 blocks, 8 flows
``small``            1,500 random commands with small frames, 24 flows
``fast``             full-rate valid and ready
``reset``            three resets in mid-command, each followed by initialization
``rate``             DRAM latency 60 cycles, segments up to 1,400 bytes
``compare``          compares with and without a difference over one and two held
                     segments and at many alignments; holds that overlap, differ or
                     are wholly held
``span``             release of several overlapping segments by running end, FREE
                     of one direction while the other holds
``void``             releases and a SKIP that take nothing, behind a refused hold
``keep``             conflicting holds with KEEP before, inside and over held bytes,
                     two with every sequence number held (kept without a byte) and
                     an equal one with every sequence number held (refused)
``split``            conflicting holds with KEEP over held [200,300) and [400,500):
                     one reaching to 560 and one from 150 to 350 refused, ones
                     starting inside a held segment kept whole, and an equal hold
                     over a later held segment held whole
``fin``              FINs without payload held, refused inside a held segment, on a
                     held FIN and as the ninth entry, then released in order
``findata``          payload over a held FIN: holds with and without KEEP over it,
                     at it and beyond it, a frame of 2,040 bytes and a ninth entry
                     beyond it, compares ending at it and past it, data and FINs
                     held up to it
``axierr``           SLVERR on the header beat, a frame beat and the only segment of
                     a release, on the block write of a hold, of a copy that is
                     refused and of a kept conflict, on three and on four list
                     reads of a hold, a compare, a release, a skip and a FREE, on
                     the header and a word of compare reads of a hold and of a
                     compare, on the first stack refill, and on a spill written
                     once and four times (its blocks then missing from the pool)
``random-err``       the ``random`` test with SLVERR on one beat of 5 percent of
                     the block read bursts of releases, of 5 percent of the list
                     reads (at most three in a row) and on 10 percent of the spill
                     writes (at most three in a row)
``initerr``          the ``random`` test with 400 blocks and the third
                     initialization burst failed, so the pool holds 256
``listwr``           one to three SLVERR on the list writes of holds, a release, a
                     skip, a FREE and the empty record of a refused hold, all
                     absorbed by the writes again; every write failed for a hold,
                     a release, a skip and a FREE of four flows at once, whose
                     later holds, compares, releases and FREEs then read nothing
                     until holds of flows that hold nothing write the records
                     afresh; every write failed for a hold of a flow that holds
                     nothing, for the empty record of a refused one and for a kept
                     conflict; 16 blocks are then missing from the pool
``random-listwr``    the ``random`` test with SLVERR on 5 percent of the list
                     writes and of the list reads, at most three in a row
``stale``            every list write failed for holds of four flows, which fill
                     the stale slots, then for holds of other flows (one that
                     holds nothing and one with an oversize frame among them),
                     which are refused without a list write, and for a release,
                     a skip and a FREE of other flows, written after five, six
                     and eight failures; later commands of those flows, a hold
                     and a kept conflict refused while the slots are full, fresh
                     holds that free them, and one more record given up and
                     kept. A failed list write lands its second beat only, so a
                     record read after it would list a block twice
``tcp``              ``el_tcp`` and ``el_rsm`` together (below)
===================  ==============================================================

The ``keep-random`` test is the ``random`` test with half of the
straddling holds marked KEEP and given a changed byte. The random tests give
the FIN flag to 10 percent of the segments (``+fin=``) and send a FIN without
payload in 6 percent of the holds, at a unit start, at the end of a held
segment or inside one, so later payload often meets a held FIN.

The ``tcp`` test (``dv/unit/rsm/tb_rsm_tcp.sv``) connects the real ``el_tcp``
and ``el_rsm`` with behavioral models of ``el_fcache`` (context store, park
with pull-back, wait-list replay, pins), ``el_pbuf`` and DRAM. Two flows send
both directions out of order with loss, straddling segments and copies with a
changed byte already sent, then the whole stream in order and FINs, with
POLICY.EVASION_FWD set. It checks that the scanned bytes of every direction
are each stream byte exactly once with its first-received value, that every
block is free and every cell released at the end, and that pins balance.
A copy that overlaps a held segment with a changed byte is always sent at
the start, and a stream byte is expected from the first copy that was not
refused. The test runs on its committed seed (``test-rsm-tcp``) and on seeds
1 to 16 (``test-rsm-tcp-1`` to ``test-rsm-tcp-16``), which all pass; seeds 17
to 60 were also run once and passed.
With ``+early_fin`` the same traffic first sends a FIN without payload at the
stream end of direction 0 of both flows, each twice, and of direction 1 of
flow 0, so that each is held, its copy refused and the FIN released by the
in-order sweep. The test checks that el_rsm re-injects exactly those three
FINs. It runs on seed 42 (``test-rsm-tcp-fin``) and on seeds 1 to 10
(``test-rsm-tcp-fin-1`` to ``test-rsm-tcp-fin-10``), which all pass. Seeds 11
to 60 were also run once and passed.
With ``+lost`` (``test-rsm-tcp-lost``) both flows hold eight segments, four
in each direction, and the flow table then loses both contexts: each flow's
aged load is answered with the lost marks, el_tcp sends the two FREE
commands, and the test checks that every block is back in the pool and every
cell released.

At the top level, ``test-top-overlap-full`` sends the overlap trace of
``test-top-overlap`` with seed 41, in which a conflicting segment meets a
full list. The same trace with seeds 42 to 46, and all six seeds with
EVASION_FWD set, were also run once with the top-level testbench and passed.
They are not in the suite. With the unit's handling of payload over a held
FIN and of error responses in place, ``test-top-overlap``,
``test-top-overlap-fwd``, ``test-top-overlap-full``, ``test-top-finhold``,
``test-top-finhold-drop``, ``test-top-axierr``, ``test-top-loss`` and
``test-top-reorder`` pass. None of them injects a list, compare or stack
error. With conflicting segments that reach past a later held segment
refused, ``test-top-overlap-fwd``, ``test-top-overlap-full`` and
``test-top-finhold`` were run again and pass. The other top-level tests were
not run again.

With the list writes of section 4.4 in place, ``test-top-writeerr``,
``test-top-axierr`` and ``test-top-reserve`` were run again and pass, as do
``test-rsm-tcp``, ``test-rsm-tcp-1`` to ``test-rsm-tcp-6``,
``test-rsm-tcp-fin``, ``test-rsm-tcp-fin-1`` and ``test-rsm-tcp-fin-2``. The
other seeds of the pair and the other top-level tests were not run again.
No top-level test injects a list write error.
``listwr`` and ``random-listwr`` were also run on a copy of the unit without
that change, and both fail there.

With holds refused and list writes repeated while every stale slot is taken
(section 4.4), every ``test-rsm-*`` unit test passes on its committed seed,
``stale`` among them, and ``rate`` still measures 1.26. The unit tests were
also run once at testbench seed 1001, where all pass except ``initerr``,
whose pool holds all 400 blocks although the third initialization burst was
failed (known issues). ``test-rsm-tcp``, ``test-rsm-tcp-1`` to
``test-rsm-tcp-16``, ``test-rsm-tcp-fin`` and ``test-rsm-tcp-fin-1`` to
``test-rsm-tcp-fin-10`` pass, as do ``test-top-writeerr``,
``test-top-writeerr-list``, ``test-top-writeerr-block`` and
``test-top-axierr``. ``stale`` has not been run on a copy of the unit without
the change.

The read-overlap assertion was checked to fire by running ``slowb`` with the
pending check removed, and the kept-conflict assertion by running ``split``
with the refusal of a segment that reaches past a later held segment removed.
With a DRAM latency of 60 cycles and full readiness, ``rate``
(``make test-rsm-rate``) measures 1.97 frame bytes per busy cycle in each
direction at its seed 31, with random compares, refusals and FINs without
payload among its commands. The same run at seeds 1, 2 and 3 measures
2.14, 1.74 and 1.57, so the lowest figure is 1.57, and at seed 31 with
frames of up to 100 bytes (``+unit=100``) 0.48. Small frames gain least
from the pipelined block copies, because each command waits for its list
read and its list write. Formal
proofs of this unit have not been run. Its line and branch coverage is given
in the Coverage document, section 3, and its synthesis before placement in
Synthesis and timing, section 4.
