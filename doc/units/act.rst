.. ============================================================================
.. act.rst : match collection, actions and verdicts
.. ============================================================================

el_act: actions and verdicts
============================

1. Design
---------

el_act keeps one entry per packet id in a 1R1W SRAM: the match count, the
most severe action so far and the first four matches in stream-offset order.
Matches and done records enter one pipeline in arrival order, with matches
first, so every match of a packet is applied before its done record reads
the entry. RAM contents are not trusted after reset, so the unit writes
every entry to zero in the 2,048 cycles after reset, before it takes its
first match, and a done record clears its entry. The last write is
forwarded to a read of the same packet in the next cycle. Offsets within a
frame are ordered by their low 12 bits, because a frame spans at most
2,048 bytes of its stream.

Each match reads its rule's action from the action table, a 128-word SRAM
holding both generation slots (64 rules of 4 bits per word). Action-table
loads from the rule DMA share the RAM port and alternate with matches when
both wait.

2. Order of matches
-------------------

Matches sort by stream offset in serial arithmetic, then by DFA index, then
by rule id. A new match is inserted into the four stored ones and the
latest drops out, so the stored four are the first four of the packet
whatever order the engines report them in.

3. Verdict sequence
-------------------

A finished packet goes to a four-entry result queue. For each packet the
sequencer writes the blocked flag into the context first when the verdict is
block, then sends the verdict to el_pbuf, then writes up to four MATCH
events. The fourth event carries the overflow flag when the packet had more
than four matches. MATCHES counts every match, and DROP_RULE counts every
drop or block verdict.

4. Verification
---------------

``make test-act-verdict`` loads random action tables and sends 3,000
packets on 8 flows with up to nine matches each. Up to 256 packets are open
at once, as many as el_disp has slots, their matches interleave, half of
them back to back on one packet, and packet ids are reused after their
verdicts. Every output sees random back-pressure. The test checks every
verdict, the context write before each drop or block verdict, every report
field, the overflow flag and the match count.
