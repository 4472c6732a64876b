.. ============================================================================
.. verification.rst : test plan, reference model and cover points
.. ============================================================================

Verification
============

1. Testbench
------------

The top-level testbench places el_top between class-based models of its
partners, all written in SystemVerilog with virtual interfaces and run in
Verilator with assertions on, from random initial state
(``+verilator+rand+reset+2``) and a fixed seed (``TB_SEED``, default 1).

================= ================================================================
Component         Behaviour
================= ================================================================
MAC driver        frames from records or tests, random gaps and stalls inside a
                  frame, back-to-back frames, port and error in tuser, optional
                  wire-rate pacing, ingress tready statistics
host monitor      random m_axis tready, frame assembly, stability and tkeep rules
DRAM model        sparse 256-bit memory, latency 60 cycles plus optional jitter,
                  read bursts of different IDs out of order, random ready and
                  valid gaps on every channel, injected SLVERR by address range
                  or on one-beat writes with a given strobe, of which the first
                  writes with a given data bit set can be let pass, every
                  transaction dropped while rst_n is low, ``$readmemh`` images
                  at a given address, burst format and hazard checks
APB driver        APB4 transfers with a pready timeout and random idle cycles
watchdog          total cycle limit, and a progress limit of 100,000 cycles in
                  which no frame is taken at ingress and none leaves at egress
port checker      concurrent assertions on el_top ports, bound with ``bind``
reference model   parser, canonical key, flows, TCP tracking, reassembly, DFA
                  scanning, verdicts, reports, events and counters
scoreboard        egress frames per flow in model order, unordered frames, event
                  ring records, counters and the interrupt, a count of the
                  frames still expected
================= ================================================================

Each output of the testbench components is assigned once per clock cycle,
because Verilator 5.052 may commit two nonblocking assignments of one time
step from a suspended task out of program order.

At the end of a trace the testbench drains the egress until every expected
frame has left. The drain gives up after 50,000 cycles in which no frame was
taken at ingress and none left at egress, and the frames still expected are
then reported missing. Egress alone does not show progress, because held
segments keep it quiet for as long as their gaps stay open. In
``make test-top-reserve`` no frame leaves during the 46,000 cycles in which
320 segments are held. Each run reports the longest stretch without progress
in its drains and, for traces, the ingress cycles in which s_axis was
stalled. In a run of the 36 top-level tests the longest stretch was 10,275
cycles (``make test-top-target3``), 5,875 in ``make test-top-reserve`` and
below 4,000 in every other passing test, and ``make test-top-axierr``, then
a known failure, reached the limit. In a run with the testbench changed to
hold m_axis tready low (a change not kept), the reserve trace stopped after
66 frames and the drain ended 50,000 cycles later with the frames reported
missing, so a real hang is still caught.

A segment held behind a gap that stays open until the end of a trace leaves
no egress, so the drain does not wait for it to be stored, and a refused or
conflicting segment is counted at its place in its flow, which can come a
few hundred cycles after the last frame has left. Before it reads the
counters, the testbench therefore reads HELD, HOLD_REFUSED, EVASION and
DROP_BLOCKED every 500 cycles until each has reached the model's count, for
at most 100,000 cycles, and the counter check then compares them exactly.

The scoreboard counts the frames still expected as the model's TX_FRAMES
count, which grows with every frame the model queues for egress, less the
frames it has retired. At every drain and at the end of a run it compares
that number with a walk of every flow's queue. The walk used to run in every
cycle of the drain. Both versions ran ``make test-top-cache`` side by side on
the same design and machine load. The make target took 201 seconds with the
walk and 56 seconds with the count, of which the simulator took 183 and 36
seconds.

2. Reference model
------------------

The model is written from the interface specification only. It parses each
frame into its class (section 7.1), names tracked frames by the canonical key,
and keeps per flow and direction the next expected sequence number, the stream
base, the four DFA states and the drop mark. It classifies TCP segments with
modulo ``2^32`` arithmetic as in order, full or partial retransmission, future
within the hold window, or out of window. Future segments are held up to eight
per flow with first-received-wins overlap checking, a segment whose bytes are
all held already is refused, and under EVASION_FWD so is a conflicting one
whose kept bytes would lie on both sides of a held segment. Every conflict
counts EVASION when it is found, also one held under EVASION_FWD, whatever
then happens to the held segment, and a frame that arrives behind a block
counts DROP_BLOCKED alone. Held segments are released when the gap fills, and
their kept ranges are scanned one at a time, lowest first, with ``N`` moved
past each range before the next is chosen. The
released frames leave in the order of their first kept byte. A FIN takes the
sequence number after its segment's payload and is classified with it, so a
FIN without payload behind ``N`` is a full retransmission, and one ahead of
``N`` is held like a one-byte segment and finishes its direction when it is
released. The drop mark of a
direction is the first byte of the earliest frame dropped by a rule, a
block, an overlap conflict or the drop policy of a hold timeout. Scanning
steps the uncompressed DFA tables written by the rule compiler, so that a
fault in the dFA encoding shows as a mismatch.
Matches are sorted by stream offset, DFA index and rule id. The first four
become MATCH events and the fourth carries the overflow flag. The verdict is
the most severe action, and a block verdict drops every later frame of the flow.
A SYN that starts a new connection on a blocked flow is dropped as well, with
its payload unscanned, and the new connection it starts is not blocked. A data byte at or beyond a held
FIN is a conflict that drops its segment under either EVASION_FWD value.

Timed actions enter the model when the test applies them: a hold timeout
releases every segment its direction holds, skipping each gap on the way
(the DFA states restart at each, and the first skipped byte becomes the
drop mark), or drops them all; aging deletes every flow; a full table
refuses every new flow and writes a TABLE_FULL record with bucket ``b1`` per
refused frame, computed with the hash of the flow-key unit section; a lost
read drops its frame. Because a refusal made while four TABLE_FULL records
wait writes none, the scoreboard accepts fewer TABLE_FULL records than
refusals, at least four when there were four or more, and each record
written must match a refusal of the model. Where the
specification is silent the model takes the reading listed in section 6.

The model keeps one expected egress queue per flow and a list of frames without
flow order. It predicts the counters listed in the next table exactly. Cache,
table and aging counters depend on timing inside the block and are not
compared.

=============================== ===============================================
Compared counters               Not compared
=============================== ===============================================
RX and TX frames and bytes,     CACHE_HIT, CACHE_MISS, CACHE_EVICT,
drops by reason, UNINSPECTED,   FLOW_INSERT, FLOW_KICKOUT, FLOW_DELETE,
RETRANS, OUT_OF_WINDOW, HELD,   FLOW_AGED, UNTRACKED, TABLE_FULL,
HOLD_REFUSED, EVASION, MATCHES, HOLD_TIMEOUT, EVENTS_LOST, AXI_ERRORS
DROP_RULE, DROP_BLOCKED,
SCAN_BYTES, RELEASED
=============================== ===============================================

The tests of rule generations use a model extension that keeps the
generation slot of every flow: a flow takes the current generation when it is
created or restarted by a SYN, a normal load changes only the current
generation, and a replace restarts the DFA states of every flow of the
replaced slot. They also check three invariants at the end of the run. Every
accepted frame either left once or was dropped by a stated policy, for the
whole block (RX_FRAMES minus TX_FRAMES equals the model's drops, TX_FRAMES
equals the frames the host received, and every one of them was checked) and
for each flow (frames in equal frames out plus drops). SCAN_BYTES equals the
number of in-sequence stream bytes times the DFAs of the generation that
scanned them, counted from the raw sequence numbers apart from the model's
TCP tracking.

The model is itself checked against Python's ``re`` module. The script
``dv/traces/expect_matches.py`` reassembles each direction of an in-order trace
and lists every (flow, direction, rule, offset) match, and the model's list must
be identical.

3. Traces
---------

``dv/traces/gen_traces.py`` writes scapy traces as pcap files and as frame
records for the MAC driver. A record is a 128-bit header word (magic
``0x454C4652``, flow, frame index, error bit 20, port bits 19:16, length bits
15:0) followed by the frame bytes, byte 0 in bits 7:0, and a header of length
zero ends the file. Flows are TCP over IPv4 and IPv6 with zero, one or two VLAN
tags, with SYN, SYN-ACK, data, replies and FIN teardown, and UDP. Planted
patterns can span one, two or three segments. Loss, reorder by up to N places,
duplication and overlap with or without conflicting bytes are options. The
committed traces in ``dv/tests/cases/traces`` are generated, and their README
gives the commands.

4. Tests
--------

The tests are listed in the following table. A test that fails is listed in
the known issues and in ``XFAIL`` of its make fragment.

================================ =========================================================
Test                             Stimulus and check
================================ =========================================================
tb-axis                          400 random frames through MAC driver and host monitor
                                 with gaps, stalls and backpressure, then a trace file,
                                 then 120 paced frames of the target mix
tb-dram                          scripted master: 40 writes and reads on 12 IDs, reorder
                                 seen, SLVERR on write and read, hazard counted, reset
                                 drops 7 bursts, image load; one-beat writes under a
                                 strobe filter that lets the first write with its data
                                 bit set pass: OKAY for a full-strobe and an other-lane
                                 write, SLVERR, OKAY, SLVERR for three lane writes, and
                                 only the passed lanes in memory
tb-apb                           200 random accesses against a slave with wait states,
                                 SLVERR, watchdog expiry
tb-model-inorder                 model against Python re, 12 flows, IPv4 and IPv6, VLANs,
                                 UDP, patterns across two segments
tb-model-span3                   model against Python re, patterns across three segments
top-inorder                      inorder trace through el_top, all checks of section 2,
                                 also against tshark
top-span3                        span3 trace through el_top, also against tshark
top-blocked                      block rule: later frames of the flow dropped; also
                                 against tshark
top-cache                        2,600 flows, more than the 2,048 cache entries; also
                                 against tshark
top-reset                        reset in mid-traffic, APB read and stream beats in the
                                 first cycle after reset, discard up to the first tlast,
                                 RESET_DISCARD, a fresh model after initialization
top-target1                      one DFA, 4,096 flows, 7:4:1 mix of 64, 576 and 1500-byte
                                 frames paced at 125/12 bytes per cycle, warm-up of a
                                 third of the trace, then 200,000 cycles: no cycle with
                                 s_axis tvalid high and tready low
top-target2                      ``throughput.rules`` (256 rules) in four DFAs, the target
                                 trace offered at full ingress rate; the 20,000-cycle window
                                 starts after a third of the trace has been accepted, past
                                 the flow setup: CNT_SCAN_BYTES divided by 16 engines must
                                 reach 0.75 per cycle
top-swap                         long-running flows on set A; set B loaded by the rule DMA
                                 while a 1,400-byte job of A runs and the flows go on; new
                                 flows, UDP and a new connection take B, old flows keep A
                                 across the load; a third load waits (BUSY) while both
                                 sets hold flows and goes into A's slot when they end;
                                 GEN_FLOWS, RULE_STATUS and RULE_LOADED slots checked
top-replace                      sets A and B resident with flows; set C replaces A
                                 (RULE_CTRL.REPLACE) while a 1,400-byte job of A runs and
                                 a SYN reuses that flow's 5-tuple; old flows move to C
                                 with their states restarted (patterns split across the
                                 replace must not match); the new connection's generation
                                 is read from GEN_FLOWS; a SYN after the replace on a moved
                                 flow takes C
top-reload                       B into the free slot and C over A in replace mode, then C
                                 over its own slot eight more times, each after a replace
                                 of B's slot; a flow that sent under C stays idle through
                                 the eight loads and its last frames continue pattern
                                 heads, which must not match; another flow splits a
                                 pattern across a 3,000-cycle pause before every load,
                                 which must match from the saved state
top-drain                        a flow of set A ends right behind 45 segments of 1,460
                                 bytes of a set B flow, which fill the set B flow's
                                 engine list; set C is started into A's slot as soon as GEN_FLOWS of the
                                 slot reads zero; the load must wait until the last range
                                 has been scanned with A (A's match is in the ring when
                                 DONE is read), and every match is checked against the
                                 model; without the queued-range counts of el_tcp_out
                                 and el_disp, C loads while the range waits and A's
                                 match is missing
top-target3                      one DFA, 4,096 flows, the 7:4:1 mix with exactly 5% of
                                 the data segments displaced by one to four places within
                                 their flow (two displaced segments of a flow at least
                                 five places apart) and exactly 1% duplicated, 32,768
                                 blocks, offered at 125/12 bytes per
                                 cycle after a warm-up of a third of the trace: accepted
                                 bytes over 200,000 cycles at least 75/8 per cycle
                                 (45 Gb/s), egress, events and counters against the model
top-reserve                      forty flows hold eight 1,500-byte segments each, their
                                 gaps filled back to back, 1,200 frames of 40 other flows
                                 behind them, all at wire rate: no hang, model and
                                 tshark agree
top-reserve-rate                 the reserve trace, which must end within 1.25 times its
                                 scan bound (section 4.1); prints the bound, the
                                 completion and the s_axis stall cycles; known failure
                                 at 2.11 times the bound
top-reorder                      48 flows, IPv4 and IPv6, UDP, reorder, duplicates and
                                 consistent overlaps; egress, scan count and matches also
                                 against tshark's TCP stream following
top-wrap                         24 flows whose client sequence crosses 2^32, patterns
                                 over three segments, reorder, duplicates and consistent
                                 overlaps; also against tshark
top-overlap                      40 flows with overlaps, half of them conflicting
top-loss                         32 flows with 4% loss; FINs wait until every held gap
                                 has timed out (skip policy), and a FIN behind a gap
                                 that segments refused for a full list left is held to
                                 the end; also against tshark with the lost gaps
                                 skipped and the eight-segment limit applied
top-overlap-full                 the overlap trace with another seed, in which a
                                 conflicting segment reaches a flow that holds eight
                                 segments
top-overlap-fwd                  the overlap trace with POLICY.EVASION_FWD, so that
                                 conflicting segments are held or scanned and
                                 forwarded with the held bytes winning
top-loss-drop                    the loss trace with POLICY.HOLD_DROP
top-finhold                      FINs without payload ahead of ``N``, and one on a
                                 segment with payload, held and released with their
                                 gap, so that the flow ends on the release; a second
                                 FIN on a held one and a FIN inside a held segment
                                 refused; a FIN sent again after it was taken
                                 (RETRANS); a gap never filled skipped by the hold
                                 timeout with the FIN behind it, and one timeout in
                                 each direction of another flow; also against tshark
top-finhold-drop                 the same with POLICY.HOLD_DROP, so the segments and
                                 the FIN held at the timeout are dropped
top-span3-retx                   a match over three segments with a retransmission of
                                 different bytes between them; the third segment held and
                                 overlapped with different bytes before the gap fills
top-inorder-conflict             an in-order segment runs into a held one with different
                                 bytes (dropped), then a consistent one fills the gap
top-duplicate                    16 flows, IPv4 and IPv6, every data segment of 64, 576 or
                                 1,500 bytes followed at once by an identical copy, at
                                 wire rate; also against tshark
top-evict                        2,200 flows visited twice in clusters of 48, DRAM latency
                                 150 to 230 cycles, so that flows are evicted and refilled
                                 while misses are outstanding; also against tshark
top-synreuse                     a SYN on a 5-tuple whose connection holds two segments,
                                 with and without a retransmitted SYN first; also against
                                 tshark, the old connection up to its first gap
top-rstsyn                       RST on a flow holding eight segments, a SYN at once; also
                                 against tshark, the old connection up to its first gap
top-race                         24 flows hold segments; gap fillers sent from 0.5 to 3
                                 hold timeouts later; the order taken per flow is read
                                 from the egress and the model follows it (skip policy)
top-race-drop                    the same with POLICY.HOLD_DROP
top-race-many                    the race of top-race over 48 flows, with a timeout of
                                 2,000 ticks, longer than the 96 holds take to store
top-race-edge                    48 flows; the first holds alone, and the cycles from its
                                 held frame to its HOLD_TIMEOUT count give the delay the
                                 block takes; each other gap filler is sent that delay
                                 after its own flow's first held frame, shifted from
                                 4,096 cycles before to 4,096 after in steps of 170
                                 cycles, so that the fillers bracket the sweep visit
                                 that applies the timeout; both orders must occur
                                 among those flows (skip policy)
top-race-edge-drop               the same with POLICY.HOLD_DROP
top-teardown                     FIN from both sides, RST in the window from either side,
                                 a blocked flow ended by RST, a 5-tuple reused after FIN;
                                 also against tshark
top-rstwindow                    a RST beyond the window and one behind N, both forwarded
                                 as pure segments; also against tshark
top-aging                        flows aged by IDLE_TIMEOUT (FLOW_AGED exact), then data
                                 without SYN, new SYNs and UDP on the aged 5-tuples; also
                                 against tshark, each aged direction restarted at its
                                 next data
top-tablefull                    every free signature entry filled by the testbench; new
                                 flows refused and forwarded uninspected, TABLE_FULL events
                                 with bucket b1, old flows unaffected; also against
                                 tshark, refused flows sent and not scanned
top-tablefull-drop               the same with POLICY.TABLE_FULL_DROP (DROP_TABLE_FULL);
                                 against tshark, refused flows neither sent nor scanned
top-flood                        64 established flows, then a full table at FLOWS_LOG2 =
                                 16; 64 frames of the established flows, each followed by
                                 eight 64-byte SYNs of new flows, one every 8 cycles
                                 (section 4.1): s_axis tready low in no cycle of the
                                 flood, every SYN refused and forwarded uninspected with
                                 its TABLE_FULL count and event; also against tshark
top-flood-drop                   the same with POLICY.TABLE_FULL_DROP (DROP_TABLE_FULL)
top-kickout                      table full but for two slots in one bucket; two new flows
                                 need paths of two and one moves through each other's
                                 buckets: both inserted, FLOW_KICKOUT 3; also against
                                 tshark
top-forged                       hold window 8,192: a segment beyond it (OUT_OF_WINDOW),
                                 one half the sequence space ahead (retransmission), one
                                 inside it held; the skip moves N to it, and the skipped
                                 bytes sent later are dropped
top-axierr                       SLVERR on a flow's signature read and on a held
                                 segment's read-back: ERR_STATUS, ERR_ADDR_CLIENT,
                                 AXI_ERRORS, AXI_ERROR event, frame dropped, traffic goes on
top-flows20                      reorder trace with FLOWS_LOG2 = 20 in its own simulator
top-flows20-inorder              inorder trace with FLOWS_LOG2 = 20
top-ruledrop                     rule drops in both directions on four flows, a second
                                 drop in the first direction, then retransmissions of
                                 the first dropped bytes of each direction (RETRANS,
                                 dropped)
top-epoch                        a rule drop decided for a 1,500-byte frame after the
                                 SYN of a new connection on the same 5-tuple, then data
                                 and a retransmission of the new connection, both
                                 forwarded
top-blockqueue                   a drop verdict for a reply frame queued behind a block
                                 verdict, then later frames of the blocked flows
top-dropmark                     seven flows at wire rate, each with a 1,500-byte frame
                                 dropped by a rule: on two an overlap conflict at a
                                 later sequence number (in order, then future) is
                                 dropped before the rule verdict arrives; on two the
                                 verdict lands after a later frame passed flow
                                 tracking, and the conflict comes after a drain; on
                                 three the conflict and a retransmission follow 94,
                                 100 and 104 non-IP spacer frames of 500 bytes later,
                                 with ACKs of the flow in between, a few spacers
                                 after the verdict; then retransmissions of the
                                 rule-dropped bytes and of the conflicting range
                                 (RETRANS, dropped) and of a reply in the other
                                 direction (RETRANS, forwarded)
top-dropmark-hold                POLICY.HOLD_DROP: on two flows a held segment is
                                 dropped by the hold timeout before a 1,500-byte frame
                                 in front of it is dropped by a rule, on two the rule
                                 verdict comes first; then a retransmission of the
                                 rule-dropped frame (RETRANS, dropped)
top-findata                      data over a held FIN, with and without payload on the
                                 FIN's segment, future and in order (EVASION, dropped),
                                 and data up to a held FIN and no further (held)
top-findata-fwd                  the same with POLICY.EVASION_FWD: the segments over
                                 the FIN are still dropped
top-keepfwd                      POLICY.EVASION_FWD: a conflicting future segment over
                                 a held one and past it is held, and after the gap
                                 fills the held bytes win (a pattern only in the
                                 forged bytes is not reported, one across the held and
                                 kept bytes is); one that reaches past one or two
                                 later held segments is refused (EVASION,
                                 HOLD_REFUSED), also when it starts on a held
                                 segment and keeps only the bytes past the next one
top-synblock                     a SYN of a new connection right behind a 1,500-byte
                                 block frame and one sent well after the block verdict
                                 (DROP_BLOCKED), then its retransmission (forwarded,
                                 not RETRANS), the handshake and data of the new
                                 connection (forwarded, scanned); also against tshark
top-synpending                   a SYN with payload of a new connection right behind a
                                 1,500-byte block frame, classified before the block
                                 verdict: dropped (DROP_BLOCKED) without a MATCH record,
                                 then the SYN again with other bytes and the SYN's bytes
                                 as data, both dropped (RETRANS), and the handshake and
                                 data of the new connection (forwarded, scanned)
top-synackisn                    a SYN-ACK with a new ISN, without and with payload, on
                                 two blocked flows (dropped, the block stays) and on two
                                 open flows between two segments that share a report
                                 pattern (forwarded, and dropped as OUT_OF_WINDOW with
                                 payload; the match across it is reported)
top-retxdrop                     a rule drop in each direction on four flows, each with a
                                 full retransmission of its bytes right behind it,
                                 classified before the drop mark lands (RETRANS,
                                 dropped)
top-retxdrop-partial             the same with partial retransmissions that carry 60
                                 new bytes, then a reset in the window (RETRANS,
                                 dropped unscanned)
top-retxfwd-partial              partial retransmissions right behind forwarded frames,
                                 both directions, rule strings split across the copy (new
                                 bytes scanned and forwarded); also against tshark
top-retxdrop-partial-mix         48 interleaved flows: copies behind pending drops, behind
                                 forwarded frames and in the other direction, beside plain
                                 traffic, at line rate
top-retxdrop-partial-many        96 flows, each with a copy waiting for a pending drop
                                 verdict at once
top-retxdrop-partial-held        a copy behind a pending drop on a flow that holds a
                                 segment past a gap, then the gap filled
top-retxdrop-partial-chain       two overlapping copies behind a pending drop, then the
                                 filler
top-retxdrop-partial-late        a copy sent after the drop verdict is known, then the
                                 bytes from N on
top-retxdrop-partial-end         a copy behind a pending drop followed at once by a RST,
                                 both FINs, a new SYN, or data and a RST
top-retxblock-partial            copies in both directions behind a pending block
top-retxdrop-partial-synless     a drop and a copy in both directions of a flow that saw
                                 no SYN
top-retxdrop-old                 a rule drop in each direction on four flows, each with a
                                 full retransmission of the forwarded frame before it
                                 right behind it, classified before the drop mark lands
                                 (RETRANS, dropped although its bytes lie before the
                                 dropped ones); after a wait the same bytes again
                                 (RETRANS, forwarded)
top-blockburst                   a block frame, short or 1,500 bytes, from either
                                 direction, with data and ACKs of both directions right
                                 behind it at wire rate, and more later: every frame
                                 behind the block dropped (DROP_BLOCKED); also against
                                 tshark
top-encap                        IPv4 with options, IPv6 with one to four extension
                                 headers and with five (malformed), ICMP, IPv4 and IPv6
                                 fragments, protocol 47, non-IP and ARP frames with
                                 patterns left unscanned, and tracked frames of 1,523 to
                                 2,048 bytes
top-errors                       MAC error bit, bad IPv4 header, TCP and UDP checksums,
                                 truncated headers, a bad IP version and a 2,100-byte
                                 frame, each ahead of the good copy of its segment
top-errors-fwd                   as top-errors with POLICY.PARSE_ERR_FWD: error frames
                                 leave uninspected with tuser bit 4 zero, the oversize
                                 frame is still dropped
top-overflow                     TCP and UDP frames with one to six matches, so that the
                                 fourth MATCH record carries the overflow flag
top-dfa3                         span3 trace scanned by the basic rules in three DFAs
top-overlap-full-fwd             overlap-full trace with POLICY.EVASION_FWD
top-overlap-kinds                segments that start behind ``N`` and end beyond it, held
                                 segments over and inside held bytes with the same bytes,
                                 then the gaps filled
top-overlap-kinds-fwd            as top-overlap-kinds with POLICY.EVASION_FWD
top-irq                          IRQ_THRESHOLD 8 and IRQ_HOLDOFF 1,000 ticks: after the
                                 ring is serviced, four records leave EVENT clear, eight
                                 raise it at once, one raises it by the holdoff and not
                                 before
top-irq-enable                   as top-irq, and the RULE_LOADED record of the load
                                 before CTRL.ENABLE, alone in the ring, raises EVENT by
                                 the holdoff (interface specification, section 10.2)
top-irq-rearm                    as top-irq, then the records of the last phase are left
                                 unread and EVENT is cleared after each rise: it must
                                 come back IRQ_HOLDOFF times TICK_DIV cycles (within 2)
                                 after the previous rise and not before, three times,
                                 with irq watched in every cycle
top-ringerr                      SLVERR on the first record of a frame with four MATCH
                                 records: EVENTS_LOST, RING_HEAD on the failed record,
                                 the later records in place, AXI_WRITE of client 2 and
                                 no AXI_ERROR record
top-ruleerr                      SLVERR on the header read of a second generation image:
                                 RULE_STATUS.ERROR, CURRENT and VALID unchanged, no
                                 RULE_LOADED record, an AXI_ERROR record of client 3,
                                 and later flows scanned by the first generation
top-kickout-one                  the kick-out case with one entry moved for the first
                                 flow and a free slot for the second (FLOW_KICKOUT 1)
top-writeerr                     SLVERR on the flow-table write of a new flow's insert:
                                 AXI_WRITE of client 0 and every frame forwarded
top-writeerr-block               SLVERR on the block write of a held segment: AXI_WRITE
                                 of client 1, the frame dropped at once and not counted
                                 HELD, a later segment held behind its gap, then a
                                 retransmission that fills the gap and releases it, and
                                 the FINs and FLOW_END of the flow
top-writeerr-list                eight flows hold two segments each; SLVERR on every
                                 attempt of the list write of a third segment's hold
                                 (frame dropped, not counted HELD), on the first
                                 attempt of a release's list write (written again,
                                 nothing lost) and on every attempt of another
                                 release's (its segments never sent, the direction
                                 holds nothing); later holds of those flows write the
                                 record afresh, retransmissions complete the flows,
                                 and sixteen flows then hold and release 64 segments
                                 through the pool; AXI_WRITE of client 1, AXI_ERRORS
                                 equal to the error responses, no frame duplicated
top-writeerr-rst                 two flows exchange data; a third holds a segment whose
                                 block write fails with SLVERR (AXI_WRITE of client 1,
                                 frame dropped, not counted HELD), then a RST in its
                                 window ends the flow before the gap fills, and the two
                                 other flows send a signature and close with FINs
top-dfa3-roundrobin              24 literal rules in three DFAs; 48 connections, then
                                 eight rounds of in-order 1,460-byte segments round
                                 robin as fast as s_axis takes them: every segment
                                 scanned and sent
top-dfa3-mix                     the same rules; 75 connections of 700- to 1,460-byte
                                 segments with some reordering and duplicates, back to
                                 back under POLICY.EVASION_FWD: every segment scanned
                                 and sent
top-sidelane-a                   twelve flows each hold eight 50-byte segments, then
                                 every filler back to back at DRAM latency 60 to 76:
                                 every held segment released and sent
top-sidelane-b                   forty flows hold eight 1,460-byte segments, the forty
                                 fillers together, then 100 in-order segments of the
                                 last flow back to back
top-sidelane-c                   24 connections, twelve at a time, with short segments
                                 reordered and duplicates that carry a changed byte,
                                 sent in bursts of one flow back to back
top-covered                      two to four held 100-byte segments, then an in-order
                                 segment that ends inside or beyond them: every held
                                 segment sent in order; also against tshark
top-rstdata                      RST and RST-ACK at ``N`` with 20 bytes holding a report
                                 or a drop rule's string, and a FIN beside them: bytes
                                 scanned, MATCH records, the verdict, FLOW_END
top-active-block                 a blocked UDP flow, an open UDP flow and a blocked TCP
                                 flow each send every 210 cycles against an IDLE_TIMEOUT
                                 of 2,000 cycles: no flow aged (FLOW_AGED, FLOW_INSERT
                                 exact), every later frame of a blocked flow dropped
top-ipv6-route                   IPv6 frames with a segment routing header (segments left
                                 1 and 2) or a type 2 routing header, checksum over the
                                 final destination (tracked, scanned, both directions
                                 meet) or over the header's destination (DROP_CSUM)
top-hold-sweep0                  one held segment never filled, SWEEP_RATE 0, TICK_DIV
                                 4, HOLD_TIMEOUT 100: HOLD_TIMEOUT within the bound of
                                 specification section 8.7 plus 1,024 cycles from the
                                 held frame's last beat
top-hold-sweep256                the same at SWEEP_RATE 256
top-quiesce-sweep1               CTRL.QUIESCE with nothing in flight at SWEEP_RATE 1:
                                 STATUS.IDLE set and read 1 in 300 reads in a row, then
                                 ingress opened again
top-quiesce-sweep256             the same at SWEEP_RATE 256
top-rulecount                    a second image whose header action count is one too
                                 many: RULE_STATUS.ERROR, no RULE_LOADED record, the
                                 first generation stays
top-missrate                     2,048 minimum frames of flows whose contexts were
                                 evicted, then 2,048 SYNs of new flows, paced like a
                                 50 Gb/s wire at DRAM latency 60: s_axis tready never
                                 low
top-blockwindow                  a segment and a RST 50 bytes beyond ``N + W`` right
                                 behind a block frame, and again after the verdict: all
                                 DROP_BLOCKED
top-holdevict                    one held segment, then 3,000 new UDP flows back to back
                                 that take its flow out of the flow cache (its context
                                 write-back seen before the timeout falls due), TICK_DIV
                                 64, HOLD_TIMEOUT 1,000, SWEEP_RATE 0: one HOLD_TIMEOUT
                                 and its record, and the held frame sent, no earlier
                                 than one tick before HOLD_TIMEOUT ticks and within the
                                 bound of specification section 8.7 plus 1,024 cycles,
                                 every UDP frame forwarded
top-holdevict-sweep              the same at SWEEP_RATE 256
top-holdrate                     300 connections, each a SYN, its SYN-ACK and its ACK,
                                 then one 40-byte segment each at stream offset 100 back
                                 to back, then 3,000 new UDP flows that evict them, no
                                 gap ever filled, BLOCKS 8,192, TICK_DIV 64, HOLD_TIMEOUT
                                 1,500, IDLE_TIMEOUT 1,000,000, DRAM latency 60, m_axis
                                 always ready: the timeout of every segment, seen by its
                                 HOLD_TIMEOUT record or by the released segment, no
                                 earlier than HOLD_TIMEOUT ticks after the segment's
                                 last beat at s_axis and no later than the bound of
                                 specification section 8.7 with 3,000 cycles for storing
                                 the hold and 1,024 for the sighting; HOLD_TIMEOUT, read
                                 every 200 cycles, within the same bounds; 300 timeouts
                                 seen; egress, records and counters against the model.
                                 Prints the worst and mean delay
top-holdrate-seeds               the same at testbench seeds 2 and 3
top-holdrate-many                the same with 2,000 connections, so that holds are
                                 still being stored when the first timeouts fall due
top-blockevasion                 a future segment, an overlap over it with other bytes
                                 and the gap fill right behind a pending block verdict,
                                 and again after it: every frame DROP_BLOCKED, no
                                 EVASION count, and no EVASION record after the
                                 verdict (specification sections 11 and 12)
top-blockrefused                 the same with the future segment sent twice: every
                                 frame DROP_BLOCKED, no HOLD_REFUSED
top-blockorder-repeat            four flows each hold a segment, and its repeat, whose
                                 bytes are all held, is sent right before the flow's
                                 block frame: HOLD_REFUSED and no DROP_BLOCKED for the
                                 repeat (specification sections 11 and 12)
top-blockorder-conflict          the same with a copy whose bytes all differ from the
                                 held ones: EVASION and its record, no DROP_BLOCKED
top-blockorder-ninth             the same with eight held segments and a ninth future
                                 segment: HOLD_REFUSED and no DROP_BLOCKED, at testbench
                                 seeds 1 to 6
top-blockorder-evfwd             POLICY.EVASION_FWD: a future segment, a segment that
                                 conflicts with it and keeps the bytes past it, and the
                                 gap fill, right behind a pending block verdict and
                                 again after it: every frame DROP_BLOCKED, no EVASION
                                 count
top-missrate-seeds               the top-missrate load at testbench seeds 1 to 6, with
                                 s_axis tready counted in the new-flow phase alone: no
                                 low cycle in either phase
top-holdmany                     4,400 connections back to back, each a SYN, its SYN-ACK
                                 and a 40-byte segment at stream offset 100, then 1,000
                                 new UDP flows, then the 4,400 gap fillers, BLOCKS 8,192,
                                 TICK_DIV 64, HOLD_TIMEOUT 100,000, DRAM latency 4 to 20:
                                 every future segment held, no frame refused at s_axis
                                 for more than 5,000 cycles, the UDP flows through s_axis
                                 within 16,000 cycles, every held frame sent behind its
                                 filler; also against tshark. A stall of 50,000 cycles
                                 ends the run
top-wbfail-reuse                 a blocked flow written back and ended by a RST, then a
                                 new connection on its 5-tuple whose slot still holds the
                                 blocked context; every write to that slot and to its
                                 signature block fails while 3,000 new UDP flows evict
                                 the connection: its next segment is not dropped as
                                 blocked and is handled as its own or, inserted anew
                                 (FLOW_INSERT), as a frame of an unknown flow
top-wbfail-blocks                BLOCKS 16; a flow holding eight segments is evicted while
                                 every write to its slot fails: its entry is cleared, and
                                 two new flows then hold eight segments each, all 16 held
top-wbentry-reuse                rule 1 blocks ``BLOCKME``; flow X is blocked by it at
                                 stream offset 20, written back, ended by a RST with ACK
                                 at ``N``, and connection Y on its 5-tuple takes X's slot;
                                 SWEEP_RATE 0, IDLE_TIMEOUT 1,000,000. While 3,000 new
                                 UDP flows evict Y, every write to the slot fails, and
                                 of the one-beat writes of Y's signature entry the first
                                 that sets written passes and every other fails. 20,000
                                 cycles after the errors stop, Y's next 40-byte segment
                                 is forwarded as Y's own or as a new flow's first frame,
                                 never dropped as blocked (specification section 10.3)
top-wbentry-blocks               BLOCKS 16, TICK_DIV 64, HOLD_TIMEOUT 100,000,
                                 IDLE_TIMEOUT 1,000,000, SWEEP_RATE 0; a flow holding
                                 eight segments is evicted while every write to its slot
                                 and every one-beat write of its signature entry fails;
                                 it then sends stream bytes 10 to 20, forwarded as a new
                                 flow's first frame, and two new flows hold eight
                                 segments each: HELD +16, no HOLD_REFUSED (sections 3.3,
                                 8.5 and 10.3)
top-keptrst                      POLICY.EVASION_FWD, HOLD_WINDOW 3,000, m_axis tready
                                 always high; one flow forwards stream bytes 0 to 100,
                                 holds 1,500 to 1,540 and then 1,520 to 1,560, whose
                                 first 20 bytes differ from the held ones; the counters
                                 are compared 3,000 cycles later with the segment held
                                 (EVASION +1 and its record), then a RST with ACK at
                                 ``N`` frees it, and counters, records and egress are
                                 compared again
top-keptblock                    POLICY.EVASION_FWD, rule 1 blocks ``BLOCKME``, m_axis
                                 tready always high; flow 0 forwards stream bytes 0 to
                                 100, holds 200 to 300 and then 250 to 350, whose first
                                 50 bytes differ from the held ones, and fills the gap
                                 with 100 to 200, which carries ``BLOCKME``: EVASION +1
                                 and its record for the conflict, which arrived ahead
                                 of the block frame, DROP_RULE and the MATCH record for
                                 the block frame, and both released segments
                                 DROP_BLOCKED (specification sections 8.5 and 11).
                                 Flow 1 holds 200 to 300 and is blocked by 100 to 150;
                                 once its verdict is known, a segment from 250 to 350
                                 whose first 50 bytes differ from the held ones is
                                 DROP_BLOCKED alone, without EVASION or its record.
                                 Counters are compared before and after that segment,
                                 and the model must have released a kept conflict
                                 behind the block
top-heldblock                    rule 1 blocks ``BLOCKME``, m_axis tready always high;
                                 flow 0 forwards stream bytes 0 to 100, holds 200 to
                                 300 and then 250 to 350 with the same bytes, and flow
                                 1 forwards 0 to 100 and holds 200 to 300 and 300 to
                                 400; each fills its gap with 100 to 200, which carries
                                 ``BLOCKME`` at 150: both held segments of each flow are
                                 released, scanned and dropped as DROP_BLOCKED
                                 (specification sections 8.5 and 11), and counters,
                                 records and egress agree with the model
top-keptdrop                     POLICY.EVASION_FWD and HOLD_DROP, 32 TCP flows with 4%
                                 loss, reorder, duplicates and overlaps of which half
                                 carry other bytes, TICK_DIV 100, HOLD_TIMEOUT 1,500: the
                                 hold timeouts drop every held segment, among them at
                                 least two held conflicts, and the counters after the
                                 traffic agree with the model (EVASION for every
                                 conflict, specification sections 8.5 and 11)
top-regs                         every word of the register table, read from
                                 ``sw/el_regs.csv``, against its reset value after the
                                 power-on reset; every RW field written to the inverse of
                                 its reset value (CTRL.ENABLE left 0) and read back
                                 changed, with bits no field covers zero; every word
                                 again after a second reset; then bring-up and the
                                 inorder trace against the model and tshark; every word
                                 again after a reset with the block idle
top-regs-asap7                   top-regs on el_top built with ``EL_ASAP7``, the ASAP7
                                 RAM macro models in place of the inferred RAMs
================================ =========================================================

The directed traces are written by ``dv/traces/gen_cases.py``. A frame record
may carry a phase in header bits 31:24. ``+before<p>`` and ``+after<p>`` name
an action that runs before or after the frames of phase ``p``: drain the
egress, wait for the hold timeouts the model predicts (``hold``) or for the
aging of every flow (``age``), fill the table (``fill``), arrange the
kick-out case (``kick``), inject a read error on a signature block or the
block pool (``sigerr``, ``blockerr``), inject a write error on the flow table,
the block pool or the list record of the next frame's flow (``sigwerr``,
``blockwerr``, ``listwerr``, and ``listwerr4`` for all four attempts),
check the error registers, wait for the hold timeouts within their bound
(``hold-bound``), watch the context bytes of the next frame's slot for
writes (``watch-context``) and time the hold timeout of its flow once it has
left the flow cache (``hold-evict``), compare the counters after a wait of
``n`` cycles (``counters<n>``), quiesce the block (``quiesce``) or load an
image with a wrong action count (``rulecount``). The list record is found by the flow's
fingerprint in the signature entries of its two buckets. A write error is
checked only once every injected error has been answered and counted in
AXI_ERRORS, or 50,000 cycles after the last frame was taken, which fails.
The wait for a timer ends when the block's counter reaches the model's
value, so only the time, not the count, comes from the block.

The tshark comparison (``dv/traces/tshark_check.py``) follows every TCP
connection of the ingress pcap with ``tshark -z follow,tcp,raw``. A 5-tuple
reused by a SYN with a new sequence number is a connection of its own. The
trace's own segments must give the bytes that tshark follows. They place each
byte at its sequence offset and name the frame that carried it first, so that
the stated policies can be applied to the tshark bytes. A frame whose bytes
complete a drop-rule match is not sent, and a block-rule match stops every
later frame of its flow. A gap that is never filled is either skipped by the
hold timeout (``--gaps skip``, each piece scanned from the start state) or
ends what leaves (``--gaps end``, held segments freed by a new connection or
a RST). Flows first seen in a given phase are refused (``--refused-phase``),
sent unscanned or, with ``--refused-drop``, dropped. A flow aged before a
given phase restarts its stream offsets and DFA states at its next data
(``--restart-phase``). With ``--hold-limit`` a flow holds at most that many
segments ahead of ``N`` until the hold timeout, which is taken to come after
its last data segment, and bytes that only refused segments carried do not
leave.

The checker rebuilds each direction from the egress frames in the order they
left. It requires the expected bytes and no frame ahead of an expected byte,
the UDP datagrams not dropped by a rule, SCAN_BYTES equal to the scanned
stream and UDP bytes times the DFA count, MATCHES equal to the matches
Python's ``re`` finds in the scanned pieces, and every MATCH record among
them. Frames behind a block may have been scanned before the block verdict,
so with a block rule SCAN_BYTES must lie in a range. A missing tshark fails
the test.

Every top-level trace without conflicting overlaps is compared with tshark,
except in the tests listed in the following table.

======================= =========================================================
Test                    Reason for no tshark comparison
======================= =========================================================
top-reset               the frames around the reset are lost by design
top-reserve-rate        the trace of top-reserve, which compares it
top-target1,            the run ends with the measurement window, before the
top-target2,            streams end; the egress is compared with the model only
top-target3
top-race, top-race-drop the order taken between timeout and filler is read from
top-race-many,          the egress, so the expected bytes follow the block's
top-race-edge,          choice; the model follows it
top-race-edge-drop
top-forged              the forged segment and the real bytes sent later at the
                        same sequence numbers differ, a conflicting overlap in
                        effect
top-axierr,             frames are lost to injected read or write errors
top-writeerr-block,
top-writeerr-list,
top-writeerr-rst,
top-wbfail-reuse,
top-wbfail-blocks,
top-wbentry-reuse,
top-wbentry-blocks
top-finhold-drop,       the drop policy of the hold timeout drops bytes that
top-loss-drop,          tshark follows
top-dropmark-hold,
top-keptdrop
top-swap, top-replace,  the rule set changes between generations
top-reload
top-dropmark,           the traces carry conflicting overlaps, and data beyond
top-findata,            a held FIN that tshark follows but the block drops
top-findata-fwd,
top-keepfwd,
top-keptrst,
top-keptblock
top-synpending,         the SYN's bytes are sent again with other bytes, and a
top-synackisn           forged SYN-ACK carries bytes that tshark follows but the
                        block drops
top-flows20,            the traces of top-reorder and top-inorder at another
top-flows20-inorder     table size
top-heldblock           segments held ahead of the block frame leave behind it
                        and are dropped, where the checker places the block by
                        arrival order
top-holdrate,           no gap is filled and no connection ends, so tshark
top-holdrate-seeds,     follows no byte of the held segments
top-holdrate-many
======================= =========================================================

The interrupt checks of el_evq were run on planted faults, each one line
changed in a copy of ``el_evq.v`` under ``build/`` and never in ``rtl/``
(``make evq-fault-<name>`` for the unit runs named by seed in ``mk/evq.mk``,
``make evq-fault-top-<name>`` for top-irq-rearm). Every run named in the
following table failed on its own checks.

=========== ============================ ============================ ============================
Fault       Change                       evq-irq unit runs            top-irq-rearm
=========== ============================ ============================ ============================
restart     timer loaded with 0xFFFF at  21, 23, 24, 26: holdoff      EVENT not raised again
            an expiry, not IRQ_HOLDOFF   passed without ``irq_set``   within 16,232 cycles
threshold   pending count ``>``          21, 23, 24: pending count at irq-high finds EVENT clear
            IRQ_THRESHOLD, not ``>=``    the threshold, no            at IRQ_THRESHOLD
                                         ``irq_set``
early       expiry at a count of 2, not  21, 24, 26: ``irq_set``      EVENT raised again after
            1 (one tick early)           before the holdoff           15,984 cycles, not 16,000
=========== ============================ ============================ ============================

The register reset checks were run on one planted fault, a deliberate test
bug applied with sed to a copy of the repository outside ``rtl/``: the reset
assignment of STACK_BASE_LO in ``el_csr.v`` replaced by an empty statement.
Both top-regs and top-regs-asap7 failed on it at testbench seed 1 with three
errors each: STACK_BASE_LO read ``d78385eb`` (its random power-on value)
after the power-on reset, ``fffff000`` after the reset that follows the
writes, and ``04000000`` (the base the bring-up wrote) after the reset that
follows traffic, where the register table lists 0.

4.1 Load figures
~~~~~~~~~~~~~~~~

Two tests check a rate figure on top of the model comparison. The
figures come from the trace and the requirements, never from a run.

``make test-top-reserve-rate`` bounds the time a trace may take by the scan
work it carries, with the release bound ``T`` of the microarchitecture,
section 3.8. The testbench counts the in-sequence stream bytes of the trace
from its raw sequence numbers: each TCP direction contributes the bytes
covered without a hole from its SYN, and each UDP datagram its payload. The
trace must complete within ``1.25 * T`` cycles, counted from the first beat
taken at s_axis to the last beat sent on m_axis. A trace with a hole that
later data lies behind has no bound and fails, and ``B * D`` must equal the
model's SCAN_BYTES. The wire time of the trace is not part of ``T``, and for
the reserve trace it is about 96,000 cycles. The microarchitecture document
states no release rate, so the bound rests on the scan target of its
section 3.3 alone.

``make test-top-flood`` paces its flood phase like a 50GbE wire: every frame
takes its length plus 20 bytes of preamble and gap at 10.5 bytes a cycle, so
the 64-byte SYNs arrive one every 8 cycles, the minimum-frame spacing of the
requirements (50.4 Gb/s). The established flows open and send their first
data before the testbench fills every free signature entry of the table, and
that phase is the warm-up. From the first frame of the flood to the last,
s_axis tready must be high in every cycle and m_axis is never stalled. Every
SYN of the flood is refused, and the counters TABLE_FULL and DROP_TABLE_FULL
and the TABLE_FULL records are compared exactly with the model, one per
refused frame.

5. Cover points
---------------

The cover points below are reached by the tests named with them. In
``make coverage`` each is measured by a cover property of the port checker,
a covergroup bin of the testbench or, where it says so, by a count that a
unit testbench requires or only by the directed test. The covergroups, their bins and the bins no test reaches yet
are listed in the Coverage document, sections 4 and 5.

=============================== ================================================ ==========================
Cover point                     Tests                                            Measured by
=============================== ================================================ ==========================
ingress stall                   top-target3, top-reserve                         ``ingress_stall``
egress backpressure             every top-level test                             ``egress_backpressure``
interrupt raised                every top-level test with events                 ``interrupt_raised``
read data out of order          every top-level test                             ``read_order_group``
frame lengths                   top-target1, top-duplicate, top-reserve          ``frame_group``
IPv4, IPv6, one and two tags    trace records                                    ``frame_group``
IPv4 options, IPv6 extension    top-encap                                        ``frame_group``
headers, other transports
error and uninspected frames    top-errors, top-errors-fwd, top-encap            ``frame_group``
TCP flag combinations           top-teardown, top-rstsyn, top-finhold            ``flags_group``
match across two segments       top-inorder, tb-model-inorder                    directed test only
match across three segments     top-span3, tb-model-span3                        directed test only
UDP pattern split over two      inorder trace (must not match)                   directed test only
datagrams
block verdict                   top-blocked                                      ``stream_group``
more flows than cache entries   top-cache, top-target1                           ``stream_group``
cache hit, miss and eviction    top-cache, top-evict                             ``counter_group``
victim buffer take-back         fcache-victim                                    count in the el_fcache
                                                                                 testbench
reset under traffic             top-reset                                        ``reset_group``
held segments released          top-reserve, top-reorder, top-span3-retx         ``stream_group``
overlap kind by outcome by      top-reorder, top-overlap, top-overlap-fwd,       ``segment_group``
POLICY.EVASION_FWD              top-overlap-full, top-duplicate,
                                top-overlap-kinds, top-overlap-kinds-fwd,
                                top-keepfwd
FIN held, released or refused   top-finhold, top-finhold-drop                    ``fin_group``
conflicting overlap, held       top-span3-retx, top-overlap                      ``segment_group``
conflicting overlap, in order   top-inorder-conflict                             ``segment_group``
data over a held FIN            top-findata, top-findata-fwd                     ``fin_group``
conflicting bytes kept          top-keepfwd, top-overlap-fwd                     ``segment_group``
drop mark, both orders          top-dropmark, top-dropmark-hold                  directed test only
SYN behind a block              top-synblock                                     directed test only
frames right behind a block     top-blockburst, top-blockqueue                   directed test only
hold timeout by policy and      top-loss, top-loss-drop, top-race-drop           ``hold_timeout_group``
held segments
hold timeout, both orders       top-race, top-race-drop (per-flow notes)         ``race_group``
hold timeout at its deadline    top-race-edge, top-race-edge-drop (both orders   ``race_group``
                                required)
sequence wrap                   top-wrap                                         ``stream_group``
teardown by FIN and RST         top-teardown, top-rstsyn, top-synreuse           ``teardown_group``
flow aged                       top-aging                                        ``counter_group``
table full, both policies       top-tablefull, top-tablefull-drop                ``counter_group``
kick-out                        top-kickout, top-kickout-one                     ``counter_group``
match report overflow           top-overflow                                     ``stream_group``,
                                                                                 ``record_group``
every event type                top-overlap, top-loss, top-tablefull,            ``record_group``
                                top-teardown, top-swap, top-axierr
DFAs per generation             top-target1, top-inorder, top-target2,           ``generation_group``
                                top-dfa3
normal and replace loads under  top-swap, top-replace                            ``load_group``
a running job
AXI error response by client    top-axierr, top-writeerr, top-ringerr,           ``axi_error_group``,
                                top-ruleerr                                      ``record_group``
interrupt moderation            top-irq, top-irq-enable                          ``interrupt_group``
busy scan engines               top-target2                                      not visible at the ports
=============================== ================================================ ==========================

6. Readings where the specification is silent
---------------------------------------------

The model and the tests take the readings in the following table where the
interface specification does not decide. Each is a question for the
specification, not a fact about the design.

=============================================== ===============================================
Case                                            Reading taken
=============================================== ===============================================
sequence number and port of a HOLD_TIMEOUT      not compared
record
HOLD_TIMEOUT record under POLICY.HOLD_DROP      written, with the dropped flag set
held frames freed by a SYN, a teardown, aging   no drop counter
or the drop policy
AXI_ERRORS for a read burst with SLVERR         one per burst or one per beat, both accepted
AXI_ERROR records for a read burst with SLVERR  the model's one per burst, and up to one more
                                                per further error beat, because each beat that
                                                arrives after the waiting record entered the
                                                ring takes a further record (section 10.3)
frame dropped after a failed flow-table or      no drop counter
reassembly read
segment that conflicts with held bytes and      EVASION, not HOLD_REFUSED
whose bytes are all held
segment that conflicts with held bytes and      EVASION, not HOLD_REFUSED
would be the ninth held one
future segment that conflicts with held bytes,  held under POLICY.EVASION_FWD, without a kept
all of them held already                        byte, and released in its place
drop mark of a segment dropped for an overlap   its first payload byte, also for an in-order
conflict                                        segment that starts behind ``N``
FIN without payload behind ``N``                a full retransmission of its sequence number
                                                (RETRANS), so dropped past the drop mark
FIN of a segment with payload whose payload     a partial retransmission, not counted, and
is all behind ``N``                             ``N`` moves past the FIN
FIN of a segment dropped for an overlap         not seen, the direction is not finished
conflict
hold timeout of a direction that holds          every held segment of the direction is released
segments behind more than one gap               at once, with the DFA states restarted at each
                                                skipped gap, and one HOLD_TIMEOUT is counted
HOLD_TIMEOUT count and record                   one per direction that holds segments
partial retransmission that crosses the drop    dropped as RETRANS, ``N`` unchanged
mark
time at which a drop verdict of a scanned       from the next phase of the test's trace on, so
frame is known to flow tracking                 a test that sends a retransmission behind such
                                                a verdict waits before its next phase, and
                                                sends no such copy late in a phase
drops known to flow tracking at once            overlap conflicts, data over a held FIN, hold
                                                timeouts and a SYN dropped behind a block
refused flow with several frames                one TABLE_FULL count and record per frame
flow aged out                                   no event
failed flow-table write of a new flow's insert  the frame is forwarded and the flow goes on
                                                from the flow cache
hold whose block write fails                    not counted HELD, because its segment never
                                                enters the list
records lost to a failed ring write             the first records of the frame, in offset order
AXI_ERROR records of a list write that fails    two to four, because the later attempts can
on all four attempts                            meet a waiting record and share one further
                                                record (section 10.3)
failed read of a generation image's header      RULE_STATUS.BUSY and DONE clear, CURRENT and
                                                VALID unchanged
future segment behind a block verdict that is   may count HELD, and RELEASED once its gap
still pending                                   fills, before it is dropped (DROP_BLOCKED)
conflicting frame behind a block verdict that   may write its EVASION record, counted
is still pending                                neither EVASION nor HOLD_REFUSED (section 11)
=============================================== ===============================================

7. Continuous integration
-------------------------

``.ci/run`` installs the missing Debian packages (ccache among them) and
scapy, and then runs ``make lint`` and ``make elab`` beside ``make test``,
followed by ``make mutants-ci``. The three lint parts run side by side under
``make -j 3``. The flow-table lint covers ``FLOWS_LOG2`` 16 and 24, because
``lint-verilator`` already lints el_top at its default of 20.

``make test`` calls ``scripts/run_tests.py``. It reads the test targets and
their prerequisites from the make database and builds every simulator and
input file once, each with a make of its own, so that a test starts as soon
as the files it needs are built. Builds for the top-level tests go first,
then tests that are ready, then the other builds. A test whose simulator or
input does not build fails. The simulators' C++ is compiled at ``-O1``, and
ccache compiles the Verilator run-time library once for all simulators.

The compiler option was chosen on the top-level simulator. The following
table gives the CPU seconds of compiling its C++ and of one
``make test-top-target1`` run at each option.

======== ================== =====================
Option   C++ compile (s)    test-top-target1 (s)
======== ================== =====================
-O0      78                 325
-O1      142                46
-Os      178                55
-O2      234                38
======== ================== =====================

Verilator inlines every task and function into its caller. The el_rsm unit
testbench grew until its main process became one C++ function of 53 MB,
which gcc had not compiled after 35 minutes and 9.6 GB. Its functions are
now marked ``no_inline_task``, with the IMPURE warning waived in
``mk/rsm.mk`` because only clocked processes read the model state they
write, and the simulator builds at ``-O1`` in about half a minute.

``make elab`` keeps its flow. read_slang flattens the design while it
elaborates, and its process passes take most of the 213 CPU seconds.
Reading with ``--keep-hierarchy`` took 238 CPU seconds and 5.7 GB instead of
3.5 GB.

The minutes of each part on a clean clone with an empty ``HOME`` are given
in the following table, before and after these changes, on the same design
and tests. Lint and elab run beside the tests after the changes, so their
minutes no longer add to the run. Both runs shared the 8-core machine with
other builds at a load average of 15 to 30, so all minutes are well above
those of an idle machine, and the ten-minute aim is not met. Both runs
ended with 133 tests passed and the same 11 known-issue tests failing, and
``make mutants-ci`` killed 27 faults and found 3 equivalent in both.

============================ ==================== ======== ========
Part                         Make target          Before   After
============================ ==================== ======== ========
lint                         ``make lint``        1.1      3.7
elab                         ``make elab``        27.3     17.7
test                         ``make test``        65.2     25.9
lint, elab and test          ``.ci/run``          66.3     25.9
mutants                      ``make mutants-ci``  18.9     11.7
whole run with installation  ``.ci/run``          85.2     37.7
============================ ==================== ======== ========

The after run still built the el_rsm unit simulator at ``-O1``. Its build
was the last to finish, and the other 128 tests were done after 20 minutes.
Before the changes the longest path of ``make test`` was the top-level
simulator build followed by ``test-top-cache`` and ``test-top-evict``, which
took 376 and 337 CPU seconds. About 60% of their time was spent counting the
pending frames of the scoreboard, which visited the queue of every flow in
every cycle of the egress drain. The scoreboard now keeps a count instead
(section 1).

Later runs on a clean clone with an empty ``HOME`` are given in the
following table, with what shared the 8-core machine during each run. The
minutes include the installation of the packages.

=========== ======================= ============================== ======== ========
Commit      Shared with             Tests, mutants, proofs         Test     Whole
                                                                   (min)    (min)
=========== ======================= ============================== ======== ========
``51e65de`` three synthesis         153 passed, 4 known failures,  7.2      9.6
            processes               27 killed, 3 proved, 12 of 12
``545ccd1`` a full-block synthesis  188 passed, 1 known failure,   not      10.3
            on four cores           27 killed, 3 proved, 17 of 17  taken
``efe4cb6`` a full-block synthesis, 227 passed, 3 known failures,  17       27
            load 11 to 14           26 killed, 3 proved, 17 of 17
``5db2ea0`` a full-block synthesis, 251 passed, 2 known failures,  about 40 56
            a unit layout and unit  26 killed, 3 proved, 19 of 19
            tests, load 11 to 18
``c9b3ef0`` a full-block synthesis  253 passed, 2 known failures,  28       45
            and a unit layout, load 55 killed, 4 proved, 19 of 19
            7 to 12
``cb698fe`` other unit tests        254 passed, 2 known failures,  21       36
                                    54 killed, 4 proved, 2 gone,
                                    19 of 19
``1d2c3d6`` two unit layouts, load  283 passed, 4 known failures,  28       44
            14 to 21                54 killed, 4 proved, 2 gone,
                                    20 of 20
``312b308`` no other build          305 passed, 2 known failures,  21       37
                                    54 killed, 4 proved, 2 gone,
                                    20 of 20
``a00d6e1`` a Murphi model run at   325 passed, 2 known failures,  19       30
            its start               54 killed, 4 proved, 2 gone,
                                    20 of 20
``753cf56`` no other build          327 passed, 2 known failures,  27       39
                                    54 killed, 4 proved, 2 gone,
                                    20 of 20
``2a77ca4`` unit and top-level      337 passed, 6 known failures,  46       73
            builds, load 8 to 25    54 killed, 4 proved, 2 gone,
                                    20 of 20
``954b64b`` unit syntheses and      343 passed, 2 known failures,  38       67
            top-level builds, load  54 killed, 4 proved, 2 gone,
            1 to 11                 20 of 20
=========== ======================= ============================== ======== ========

The ten-minute aim is met on a lightly loaded machine and missed when the
machine is shared with other builds.

The mutant table holds 60 rows since its second draw (Mutation Check,
section 5). ``make mutants-ci`` ran them in 26.0 minutes with
``MUTANT_JOBS=2`` beside a synthesis and a layout at a load average of 9 to
19, and in 15 minutes with the default of four jobs in the run at
``c9b3ef0``, where ``make formal`` took 2.5 minutes. That run took 45
minutes in all, which misses the half hour that CI aims at.
