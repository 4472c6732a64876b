.. ============================================================================
.. architecture.rst : microarchitecture and budgets
.. ============================================================================

Elster-DPI microarchitecture
============================

1. Design
---------

Every frame is written into the on-chip packet buffer as it arrives and is
parsed in the same pass. Tracked TCP and UDP frames are classified to a
bidirectional flow, whose 64-byte context is held in a 2,048-entry cache over
a cuckoo hash table in DRAM. Flow tracking classifies each segment against
the direction's next expected sequence number and cuts the new in-order bytes
into scan ranges. The dispatcher turns each range into one job per DFA of the
flow's rule generation and sends all jobs of a flow to one of 16 delta-DFA
engines. The action unit collects the matches of a frame and returns its
verdict to the packet buffer, which releases each flow's frames in order.
Segments ahead of a gap move to the reassembly store in DRAM and come back
through the cache when the gap is filled.

The units and the records that pass between them are shown below. Every
arrow is a valid/ready channel of a record defined in
``rtl/include/el_defs.vh``. Frame bytes stay in the packet buffer and are
named by packet id, the index of the frame's first cell.

.. code-block:: text

    s_axis -> el_prs -> el_fkey -> el_fcache -> el_tcp -+-> el_disp -> el_dfa -> el_act -+
                 |                   |   ^              |                                |
                 v                   v   |              +-> el_rsm                       v
              el_pbuf <-----------el_ftbl |                   |                        el_pbuf -> m_axis
                 ^                        +---- re-injection -+
                 +-------------------- held frames ----------+
    el_evq  el_csr (APB, irq, rule DMA)      el_ftbl, el_rsm, el_evq, el_csr -> el_axi_arb -> m_axi

2. Units
--------

The units and their storage are listed in the following table. Every
storage above 2 Kbit sits behind the RAM wrappers ``el_ram_sp`` and
``el_ram_1r1w``, which map onto the ASAP7 fakeram and fakeregfile macros.

========== ================================================ =====================================
Unit       Function                                         Main storage
========== ================================================ =====================================
el_prs     parser, checksums, reset discard                 pipeline registers
el_fkey    canonical key, bucket hash, fingerprint          key and record delay register file
el_fcache  context cache, miss entries, wait lists, pins    tag, key and context SRAMs
el_ftbl    DRAM cuckoo table, locks, kick-out, aging        lock table
el_tcp     sequence tracking and classification             pipeline registers, bypass
el_rsm     held segments, lists, free-block stack           free-block cache
el_pbuf    packet buffer, release queues, egress            data, link and packet-table SRAMs
el_disp    jobs, engine affinity, state write-back          slot SRAM, range queue, mirror
el_dfa     16 engines of 4 contexts, 64-bank rule memory    rule SRAM, transition-set flops
el_act     match collection, actions, verdicts              action, head and report-pool SRAMs
el_evq     event ring writer, interrupt moderation          record stage
el_csr     registers, counters, timers, rule DMA            counter flops, read buffer
========== ================================================ =====================================

The sections of each unit are in ``doc/units/``.

A flop array above 2 Kbit is allowed only where an SRAM port cannot serve
its accesses, and each one is listed with its reason. el_pbuf and el_act
keep none. The arrays above 2 Kbit of el_dfa and el_disp, and the largest
arrays of el_pbuf and el_act, are listed in the following table. Every
indexed table of these four units is an SRAM.

======== ===================== ========== ===============================================
Unit     Array                 Bits       Use
======== ===================== ========== ===============================================
el_dfa   transition sets       64 x 2048  every context looks up any entry of its set
                                          every cycle and patches up to 32 entries at
                                          once, which no SRAM port can serve
el_dfa   start flags           64 x 256   returned to the start row in one cycle, all
                                          256 entries at once
el_disp  staging registers     16 x 172   each drives its own engine's job port every
                                          cycle, and a leave patches the start state of
                                          a staged range in the cycle it is taken
el_pbuf  ingress beat queue    8 x 149    beats from el_prs in front of the writer
el_pbuf  egress word buffer    4 x 279    words between bank reads and m_axis
el_pbuf  re-injection queue    2 x 267    words from el_rsm in front of the writer
el_act   result queue          4 x 293    finished packets for the verdict sequencer
el_act   group flags           260 x 1    report groups in use; each allocation picks the
                                          lowest clear flag of all 260 in one cycle
======== ===================== ========== ===============================================

In el_fcache every indexed table is an SRAM except the two arrays in the
following table.

============ ==================== ========== ============================================
Unit         Array                Bits       Use
============ ==================== ========== ============================================
el_fcache    owner entries        62 x 110   every lookup compares all fingerprints in L1
                                             and L2, the issue stage reads every state
                                             and count each cycle, and L2 reads the entry
                                             that its own search picks through the L3
                                             write of the same cycle
el_fcache    bank write stage     4 x 595    one read-modify-write register per context
                                             bank, all four in use every cycle
============ ==================== ========== ============================================

In el_ftbl every indexed table above 2 Kbit is an SRAM except the two
arrays in the following table. Each is kept as separate field arrays of at
most 3 Kbit.

============ ==================== ========== ============================================
Unit         Array                Bits       Use
============ ==================== ========== ============================================
el_ftbl      operation table      64 x 125   every phase is compared in every cycle by
                                             the read, write, answer, refusal and
                                             kick-out picks, and the fields of up to six
                                             operations are read and several written in
                                             one cycle
el_ftbl      lock table           64 x 48 +  the request at the head, the sweep and the
                                  32 x 24 +  kick-out engine compare their buckets with
                                  8 x 71     every held lock in every cycle, and every
                                             lock wait drops released operations from
                                             its set in every cycle
============ ==================== ========== ============================================

In el_prs, el_fkey, el_tcp, el_rsm, el_evq and el_csr every indexed table
above 2 Kbit is an SRAM behind the wrappers. Their flop arrays above 1 Kbit
are listed in the following table. Only the el_csr counters exceed 2 Kbit.
The key and the record of el_fkey wait beside the hash lanes in a 1R1W
register file of 8 x 421 bits.

============ ==================== ========== ============================================
Unit         Array                Bits       Use
============ ==================== ========== ============================================
el_csr       statistics counters  32 x 65    every counter can step in the same cycle,
                                             and each high half takes its carry one
                                             cycle later
el_tcp       view history         5 x 379    every record compares its flow with all
                                             five entries and takes the matching view in
                                             the same cycle
el_tcp       side lane            8 x 180    every cycle compares all eight flows with
                                             the parked flows, and the entries shift as
                                             one leaves
============ ==================== ========== ============================================

3. Budgets
----------

3.1 Line rate
~~~~~~~~~~~~~

At 600 MHz the 128-bit port carries 16 bytes a cycle, 76.8 Gb/s. 50 Gb/s is
10.42 bytes a cycle. A 64-byte frame takes 84 bytes of line time with its
preamble and gap, so at 50 Gb/s one arrives every 8.1 cycles. Back-to-back
60-byte frames on s_axis arrive every 4 cycles, and every unit on the frame
path accepts one record per cycle.

3.2 Target traffic
~~~~~~~~~~~~~~~~~~

The first target mix of 7, 4 and 1 frames of 64, 576 and 1,500 bytes carries
4,252 bytes in 12 frames. At 10.42 bytes a cycle that is 408 cycles, one
frame every 34 cycles. With 54 bytes of headers per frame, 3,604 bytes are
payload, 8.83 bytes a cycle to scan with one DFA. The frames take 266 beats
of the 408 cycles, 65% of the ingress port.

3.3 Scan capacity and rule memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each engine issues at most one rule-memory request a cycle and scans at most
one byte a cycle. Sixteen engines at the target of 0.75 bytes a cycle scan
12 bytes a cycle, 1.36 times the 8.83 of the first target. The target holds
for a deployed rule set of hundreds of signatures, so the budget below is
worked for the 256-signature set ``throughput.rules`` as well as for
``basic.rules``, on text that carries signature strings as well as on random
bytes.

3.3.1 State records
^^^^^^^^^^^^^^^^^^^

A state stores only the transitions that differ from its predecessors'. For
state ``t`` the compiler forms two lists of (character, index) pairs:

* the predecessor list, one pair for every character on which some
  predecessor of ``t`` differs from ``t``, so that patching any
  predecessor's full set gives the set of ``t``;
* the root list, one pair for every character on which ``t`` differs from
  the start state.

A state entered from many predecessors (the first bytes of many signatures)
has a predecessor list close to 256 pairs but a root list of a few pairs.
The compiler stores the list that needs fewer rule-memory words, the
predecessor list on a tie, and sets the ROOT flag of the state's entries
when it stores the root list. An entry word holds 12 pairs and every further
word 16, so a list of ``n`` pairs takes ``1 + ceil((n - 12) / 16)`` words. A
list that covers all 256 characters holds every transition of the state, so
its character fields carry nothing; it is stored as a full record of the
entry and 8 words of 32 indices in character order, 9 words instead of 17.
Next-state pointers keep the char-state compression: a set entry holds an
8-bit index into the region of the character's group, and the region table
of the DFA header turns it into the entry address.

3.3.2 Set and start row
^^^^^^^^^^^^^^^^^^^^^^^

Each context keeps its 256-entry set in flops, as before, and a 256-bit
start flag beside it. The effective index of character ``b`` is the start
state's index of ``b`` when flag ``b`` is set, and set entry ``b`` otherwise.
Applying a pair or a full word writes the set entries and clears their
flags. A ROOT entry first sets all 256 flags in the cycle it is applied,
which returns the set to the start state, and then applies its pairs in the
same cycle, so pairs win over the flags.

The start state's row of each DFA lives in a root store per engine: one
1R1W register file of 64 words of 256 bits (eight slots, four DFAs in each
of the two generation slots, eight words of 32 indices per slot), built from
four ``fakeregfile_64x64`` macros behind ``el_ram_1r1w``. It is written by
the rule load: the DFA headers of an image come before its rule words, and a
rule word whose address falls in the eight root-set words of a header of the
generation slot being loaded is also written into that slot of every
engine's root store. A header for DFA 0 retires the other headers of its
slot, so stale headers of an earlier image never capture rule words. The
rule memory keeps the root-set words as well.

A restart and a resume no longer read the eight root-set words. A restart
sets all flags in the start cycle, and a resume sets them and then reads the
saved entry and its root list.

3.3.3 Loop at 600 MHz
^^^^^^^^^^^^^^^^^^^^^

A context loops through three stages, and four contexts keep the engine's
request slot full. The cycles for byte ``n`` of one context are the
following.

====== ==========================================================================
Stage  Work
====== ==========================================================================
A      The entry request of byte ``n`` meets the bank arbiter of its bank. The
       root store is read at {generation, DFA, byte ``n+1`` bits 7:5} for the
       context in stage A, whose next byte is already known.
X      The bank word returns through the crossbar, its pairs are aligned and
       masked by count, and the ROOT flag is decoded. The root store word is
       reduced to the 8-bit index of byte ``n+1`` and registered in the
       context.
D      The set and flags are patched. The lookup of byte ``n+1`` selects the
       arriving pair or full-word entry for that byte, else the registered
       start index when the entry is ROOT or the flag is set, else the set
       entry, and forms the next entry address, which goes to stage A in the
       next cycle.
====== ==========================================================================

The start index is a flop in stage D, so stage D gains one 2:1 mux level
beside the pair comparison it already has, and the full-word bypass is a
32:1 mux of the arriving word on the next byte's low five bits, in parallel
with the pair comparison. The 32:1 reduction of the root store word sits in
stage X after the macro's clock-to-output. A context whose next byte was not
buffered during stage A, or which looks up from the waiting state, asks the
root store on a cycle of its own before its lookup. Waiting contexts go
before the stage-A context, so no context waits longer than the three
others' reads; the stage-A context that loses the port waits in turn. This
costs few cycles: 134 waits in 320,000 engine cycles on signature text and
425 on random bytes (``make test-dfa-wide-text``, ``make test-dfa-wide``).

3.3.4 Request slots per byte and bank conflicts
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The binding resource is the engine's request slot, one a cycle. Each byte
takes one entry lookup, either a bank read or a held-word lookup that asks
no bank, and some bytes take overflow, full or match-list words. A refused
bank request takes a slot too and is offered again. With 16 requests spread
at random over 64 banks, ``64 (1 - (63/64)^16) = 14.25`` banks are asked, so
0.89 of the requests are granted. Requests for the same word in one cycle
are all granted and share the read data. The root store is private to its
engine and adds no bank traffic.

The next table gives the slots per byte, by kind of request, measured by
the unit tests with 16 engines, four streams each and 700-byte jobs. The text payload mixes a
matching string of a random rule into every fourth word of a vocabulary of
protocol words (``+samples``).

======================= ========================= ====== ======== ===== ===== ======= ===== =======
Make target             Load                      lookup overflow full  match refused slots B/cycle
======================= ========================= ====== ======== ===== ===== ======= ===== =======
``test-dfa-wide-text``  256 rules, 1 DFA, text    1      0.026    0.085 0.029 0.087   1.23  0.813
``test-dfa-wide4-text`` 256 rules, 4 DFAs, text   1      0        0.068 0.007 0.085   1.16  0.862
``test-dfa-wide``       256 rules, 1 DFA, random  1      0.004    0     0     0       1.01  0.992
======================= ========================= ====== ======== ===== ===== ======= ===== =======

An engine scans ``1 / slots per byte`` bytes a cycle when its four contexts
keep the slot full, which the measured figures confirm. Before the change the
same set cost 3.8 reads per byte on random bytes (0.244 bytes a cycle), and
without full records the 1-DFA signature text reached only 0.758, because
two states that differ from the start state on every byte cost 17 words each.

In the worst case every engine asks for one bank, for example when all 16
engines start in the same DFA on a byte of one group at once. The arbiter
then grants one word per cycle, and requests for the same word are all
granted, so engines in the start state on the same byte pass together.
Engines on different words of one bank wait their turn round-robin, at most
15 cycles, and the hot placement of the compiler puts the start state's
successors of each DFA and generation slot in different banks so that this
case does not persist.

3.3.5 Storage added
^^^^^^^^^^^^^^^^^^^

The storage of the scan path is listed in the next table. The sets and
flags must be flops because every context reads any entry of its set every
cycle, patches up to 32 entries in one cycle and sets all 256 flags in one
cycle. Areas are the ASAP7 macro outlines and about 0.3 square microns per
flop.

========================= ========== ========== ========== ====================================
Structure                 Size       Kind       Area (um2) Reason
========================= ========== ========== ========== ====================================
transition set            2,048 b    flops      39,000     per context, 64 in all (128 Kbit)
start flags               256 b      flops      4,900      per context, 64 in all (16 Kbit)
start index               9 b        flops      170        per context, registered root store read
root store                16 Kbit    4 macros   15,000     per engine, 64 ``fakeregfile_64x64``
rule memory               512 KiB    64 macros  179,000    ``fakeram7_256x256``, unchanged
========================= ========== ========== ========== ====================================

The root store adds about 8% to the rule memory's macro area. Every lookup
whose entry is flagged needs the start index of its byte, and an engine
looks up close to one byte a cycle, so an engine needs close to one root
store read a cycle. A store shared by two engines on alternate cycles would
limit each engine to half a read a cycle, and one shared by more engines
through a crossbar would need as many read ports as engines, so each engine
has its own. The root-word counter of each context is gone, and the patch
decode of full words replaces the old root-word decode.

3.3.6 Job starts and generations
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A job names its generation slot and DFA, which select the root store slot
and the DFA header. A job whose start is the live set (the context last ran
the stream) keeps its set and flags. Every other start sets the flags. The
stream-state table of an engine is used only when generation and epoch equal
the job's.

A generation slot counts as busy while any of its ranges waits in el_tcp's
output queue or el_disp's intake, any of its jobs is in flight, or any of
its streams is resident in an engine's stream-state table. A load into a
slot waits until it is not busy, in replace mode too, so no engine holds a
state or a live set of the old image when the new one is written, and every
such state has been written back to its flow context. el_disp gives each
slot a new image number of six bits when a replace drain ends and writes the
number into the tag byte of every saved state. States under another number
are not used, so a flow of the replaced generation starts from the start
state at its next job. A number is given again only after the slot has held
no live flow and no queued range, so no idle flow can meet its old number, and a replace waits
while all 64 numbers are in use. A replace drain lasts until the idle
streams of the slot have aged out of the engines, about 768 cycles after
their last job.

3.4 DRAM
~~~~~~~~

A flow miss reads two 32-byte signature blocks and one 128-byte slot, six
beats, in two dependent reads of about 60 cycles each. A dirty victim writes
its 64-byte context half, two beats. The worst case of one miss per minimum
frame, every 8 cycles, loads the read channel to 75% with about 18 misses in
flight, within the 32 miss entries. When every miss also evicts a written
context, its write-back writes the context and then only its own signature
entry under a byte strobe, one more DRAM latency. An insert writes only the
key half of its slot and its block, and the first write-back of the new
flow writes the context, so a new flow writes 6 beats in all, which keeps
the write channel 74% busy at one miss per 8.06 cycles. el_ftbl then holds
each miss and its write-back in its operations for about three DRAM
latencies and the write queueing, about 27 operations on average and 32 at
the peak. The 32 lookups of the budget and the write-backs and inserts
beside them need more than 32 operations, so el_ftbl has 64. A request
whose bucket an earlier operation holds waits in a lock wait and lets the
requests behind it pass, so no request waits for another bucket's DRAM
latencies (el_ftbl, section 7). At the first target 4,096 flows share
2,048 entries, about one miss every 70 cycles, 9% of the read channel.

A hold timeout of a flow that is off chip costs a hold load in el_ftbl, a
block read and a key read under the bucket's lock, then a lookup through
el_fcache like any miss, and a SKIP in el_rsm. el_rsm stores holds on one
of its three engines, and a hold waits for its block writes and its list
write, about two DRAM latencies, so the timeouts of held segments fall due
at most about once every 150 cycles. A SKIP waits for three DRAM latencies,
about 230 cycles, and the two engines that take no hold run the skips while
holds go on, one every 115 cycles. el_ftbl runs up to eight hold loads at
once in operations of their own, each for about 140 cycles, one load every
18 cycles, so the loads never fall behind the timeouts, and a timeout waits
only for the loads that fell due with it. A load gives its bucket lock back
when its key read returns, before it waits for the age port, so the lookups
that free the miss entries el_fcache needs to take the port never wait for
it. The eight loads and the aging step take at most nine of the 64
operations beside the 34 of the line-rate peak. While holds keep el_rsm
busy, el_tcp takes packet records only as fast as el_rsm stores them, and
the deliveries of el_fcache wait. el_fcache then issues no new packet while
a hold waits for engine 0, and el_rsm keeps eight commands waiting, so the
holds of packets already past that point do not keep the skips of timeouts
out of the engines that are free. The resident sweep reads contexts past
the deliveries that wait and makes up the steps that waited to issue, so a
pass stays 16,384 cycles and a resident hold timeout comes out within two
passes of its segment becoming the lowest held one. An off-chip timer
leaves for its hold load only once the victim's write-back has set the
held bit in the table.

Held segments at 5% displacement by up to four places hold about 20% of the
data segments, about 2 bytes a cycle written and read back, 6% of each
channel. The event ring and the rule DMA add little.

3.5 Packet buffer
~~~~~~~~~~~~~~~~~

In a 408-cycle period of the first target the buffer takes about 133 word
writes, 133 egress word reads and 121 payload word reads, 387 accesses or
95% of one port. Spread over 16 banks each bank is about 6% busy, which
leaves room for reassembly traffic and bank conflicts.

Frames stay in the buffer from their first beat to the last egress beat. At
the first target, with about 3,200 cycles of mean residence, about 35 KB of
the 128 KiB are in use.

3.6 Context store
~~~~~~~~~~~~~~~~~

Per minimum frame the context store serves a read with the lookup, a write
by flow tracking, a state read by the dispatcher and, on misses, a fill and a
victim read. State write-backs happen when a stream leaves an engine, not
after every job. The store is banked by set, so these accesses spread over
its banks.

3.7 Dispatch
~~~~~~~~~~~~

A range of ``L`` bytes in a generation of ``n`` DFAs costs ``n L`` engine
bytes, one job per DFA. At the target of 0.75 bytes a cycle an engine spends
``n L / 0.75`` cycles on it: 1,600 cycles for the 300-byte mean payload of
the target mix in four DFAs, 7,800 cycles for a 1,460-byte payload and
10,635 cycles for the longest range, the 1,994-byte payload of a 2,048-byte
frame over IPv4 and TCP without options. One context issues at most once
every three cycles, so a single job of 1,460 bytes runs for at least 4,380
cycles.

el_disp binds a range to its engine at the head of the intake and pushes it
onto that engine's list in the linked range store (section 3.7.1). Each
engine also has a staging register that holds one range with its four start
states, reads the flow context for it, and presents its jobs. The push never
waits for the engine, so ranges of other engines pass a busy one. The
binding table passes one read-modify-write a cycle and a range takes three
cycles from its request to its push. Ranges arrive at most once every 8
cycles (one per minimum frame at 50 Gb/s), 38% of that rate.

A new flow goes to the engine with the fewest bytes bound and not yet
scanned, so a list grows only with ranges of flows already bound to its
engine. With scanning at the target the 16 engines take about one range of
the target mix every 100 cycles with four DFAs, one per engine every 1,600
cycles, the scan time of the mean range. A flow that sends ranges faster
than its engine scans them lengthens that engine's list and delays only its
own ranges and those of other flows bound to the same engine.

The worst waits of a range are listed in the following table.

============================== =============================================== ===========
Where                          Bound                                           Cycles
============================== =============================================== ===========
intake head, binding           request, read-modify-write, push                3
intake head, new connection    the older connection's ranges on its engine     k x 10,635
                               have read their saved states, k ranges listed
intake head, no free slot      256 packets wait for their done records         unbounded
list                           the k ranges ahead of it on its own engine      k x 10,635
staging, context read          ``DISP_READS`` reads in flight ahead of it      about 40
done record                    the done record of the flow's previous packet   its jobs
============================== =============================================== ===========

An idle engine can still wait for a busy one in two cases. The first range
of a new connection of a flow that still has ranges of its older connection
on an engine is bound only when that engine's list is empty and its staged
range has read its states, because leaves of the older connection write no
state from that binding on. This happens only on the reuse of a flow handle
by a new connection within about 768 cycles of the older one's last range.
The other is a pool of packet slots held by packets that wait for a busy
engine: 256 slots cover more than the packet buffer can hold in frames of
the target mix, so the buffer runs out first. The wait in a list is the work
ahead of the range on its own engine and follows from binding one flow to
one engine.

With the store, ``make test-top-target2`` measures 0.919 bytes per cycle
per engine at testbench seed 1, and ``make test-top-target3`` accepts 10.05
bytes a cycle (48.2 Gb/s) with s_axis tready low in 8,105 of the 200,000
cycles. The other seeds of target 2 have not been run with the store.

Engine load is counted in bytes: a bound range adds ``n L`` to its engine
and every job end subtracts the length of its packet's first range, which a
256-entry table keeps per packet slot. The tail range of a split packet is
counted with that same length. Every push writes the range's engine into
its packet slot, because a tail can be bound to another engine than its
head once the flow holds nothing between them, and no job of the slot is in
flight at that push. Adds and subtracts of each range then reach the same
engine, and the count never drifts. The bounds of the engine load and of a
flow's hold count are given in section 3.7.1. After reset the binding table
is cleared one row a cycle before the intake binds a range.

Done records of one flow leave in the order of their first ranges. The
binding table keeps the newest packet slot of each flow, and a packet whose
flow's newest slot is still held by a packet of the same flow waits for that
slot's done record. Each slot keeps the low seven bits of its flow handle
for this check, because a slot that has passed to a packet of another flow
could otherwise make the packet wait behind another engine's list. A false
match of seven bits only adds a wait on an older packet, so the waits
cannot form a loop. The storage added and removed by these changes is listed
in the next table.

============================= ============ =========== ======================================
Structure                     Size         Kind        Reason
============================= ============ =========== ======================================
linked range store            section      macros and  one entry per packet slot and open
                              3.7.1        flops       packet, one list per engine
slot lengths                  256 x 12 b   2 macros    length subtracted at each job end
binding table                 +13 b a flow +4 macros   newest slot, 11-bit holds, 464-bit rows
staging registers             16 x 172 b   flops       one per engine, replace 16 x 115 b,
                                                       listed in section 2
engine loads                  16 x 23 b    flops       replace 16 x 6 b job counts
packet predecessors           256 x 8 b    flops       compared with every released slot
slot flow bits                256 x 7 b    flops       predecessor held by the same flow
saved-state buffer            removed      flops       was 4 entries, about 1.2 Kbit
pending ranges                removed      flops       was 6 x 150 b
============================= ============ =========== ======================================

Each staging register drives the job port of its own engine and is
patched by leaves in all four states at once, so it stays in flops. The
predecessor of each slot is compared with the slot released in the cycle,
which a RAM port cannot serve. A slot that waits for none holds its own
number, so the array is 2,048 bits. The flow bits of the slot named by a
binding are read in the cycle of the push, so they stay in flops too
(1,792 bits).

3.7.1 Linked range store
~~~~~~~~~~~~~~~~~~~~~~~~

The queued ranges of all engines are held in one linked store. The store
has one entry for each of the 256
packet slots and one for each of the 28 open packets, 284 entries in all.
The first range of a packet is kept in the entry of its slot, and the tail
range of a split packet in the entry of its open packet. Every range that
reaches the head of the intake already owns a slot or an open packet, so a
push always finds its entry free and the store is never full. The intake
waits only while no packet slot or open packet is free, or, further up,
while the packet buffer has no free cells. An open packet is handed out
again only when its tail range has also left the store, so a frame that
opens a packet also waits while the tail ranges of all 28 open packets are
still listed.

Each engine keeps the ranges bound to it in a list with a head, a tail
and a count. A push writes the range into its entry and the entry's number
into the next pointer of the engine's tail, and moves the tail. A pop reads
the range at the engine's head into its staging register when that is
empty, and reads the head's next pointer in the same cycle. The storage is
listed in the following table.

=================== ============= ============== ==========================================
Structure           Size          Kind           Use
=================== ============= ============== ==========================================
range entries       284 x 99 b    6 macros       written at the push, read at the pop
next pointers       284 x 9 b     3 macros       written at the push, read at the pop
list pointers       16 x 27 b     flops          head 9, tail 9, count 9
pointer return      5 b           flops          engine whose next pointer returns
open entries busy   28 x 1 b      flops          tail range in the store
=================== ============= ============== ==========================================

The store takes the place of a 128 x 99 b range queue of 16 regions of 8
ranges and their 16 x 10 b pointers. The next pointers take 2,556 bits, above the 2 Kbit allowed in flops, so
both arrays are 1R1W register files behind the RAM wrapper.

A push and a pop happen in the same cycle for different engines without
conflict, because the push writes only the entry of its range and the
pointer of its engine's tail, while the pop reads the head of another list.
The read of a next pointer returns in the following cycle and is written
into the head register, so an engine that has popped is not offered for a
pop in that cycle. An engine pops at most every other cycle,
against the thousands of cycles that its staging register spends on one
range. A pop from a list of one entry leaves the list empty and discards
the returned pointer. When a push and a pop meet on the same list of one
entry, the pushed entry becomes the head at once, because the pointer that
the pop reads is being written in that cycle. The pop arbiter picks among
engines with a staging register empty, a count above zero and no follow
pending, and nothing searches the store. The paths are a 16:1 multiplexer
of head registers into the read address and of tail registers into the
write address.

A flow stays bound to one engine while it holds a job, a queued range or a
resident stream, and its ranges join that engine's list in the order of the
intake, so every list is in the order of each of its flows. A flow moves to
another engine only when it holds nothing, that is when none of its ranges
is in the store. The engine load still counts the bytes bound and not yet
scanned, from the push to the job end. With the store a flow can hold up to
``4 (1 + 284 + 1) + 12 + 2 + 8 = 1,166`` jobs and streams, so the hold
count takes 11 bits (a flow's entry is 29 bits, a row of 16 flows 464
bits in eight 64-bit tiles), and an engine's load reaches
``(4 (284 + 1) + 12) x 4,095 = 4,717,440`` bytes, 23 bits.

A range waits in the store for the ranges ahead of it on its own engine,
``k x 10,635`` cycles with ``k`` ranges ahead at the longest range in four
DFAs, and it holds up nothing behind it in the intake. Two waits at the
head of the intake remain. The first range of a new connection of a flow
whose older connection still holds its engine is bound only once that
engine's list is empty and its staged range has read its states, as in
section 3.7, and a range of a slot under a replace drain waits until the
drain ends (known issues). On reset the list pointers, counts, the pointer
return and the open-entry bits are cleared as flops. The two arrays are read only at
the head of a non-empty list and at the next pointer of a list of two or
more, which are entries written since reset. During a replace drain the
ranges of the drained slot that are already in a list stay there and keep
the slot busy through the job count taken at their push, so the drain ends
only after they have been scanned under the old image.

The cases below are worked through the store.

=========================== ================================================================
Case                        Behaviour with the linked store
=========================== ================================================================
one heavy flow, fifteen     The heavy flow's 45 ranges of 1,460 bytes join its engine's list
light flows                 in 45 entries and take 45 slots. Its engine load rises by
                            4 x 1,460 at each push, so the light flows bind to the other
                            15 engines, whose lists stay short. The intake never waits, and
                            the heavy engine takes 45 x 7,800 = 351,000 cycles at the
                            target rate to empty its list. ``make test-disp-burst``
                            runs this case.
all flows on one engine     Every range joins the one list, up to its 284 entries. The
after a rule swap           intake waits only once all 256 slots are held by packets
                            waiting for their done records. A flow that holds nothing goes
                            to the least-loaded engine and passes the queued ranges.
replace drain with ranges   Queued ranges of the drained slot stay in their lists and keep
queued for the old image    the slot busy. They are scanned under the old image, their
                            streams leave, and the drain ends. New ranges of the slot wait
                            at the head of the intake until the number changes.
range for an engine with a  The range is pushed at the tail in one cycle and waits there for
long list                   the ranges ahead. The intake takes the next range three cycles
                            later for any engine. New flows avoid the engine by its load.
=========================== ================================================================

3.8 Release of held segments
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A released flow is scanned on one engine, and each of its DFA streams takes
one context there. A context issues at most once every three cycles, so a
flow scanned with two DFAs takes at most 0.67 byte scans a cycle, where a
byte scan is one byte through one DFA, and an engine runs at its full rate
only with two such flows. el_disp builds jobs in range order, and a range
waits at its intake while the region of its engine holds eight ranges.
Segments of one flow that reach el_disp back to back therefore hold up the
ranges of every other flow. The release path is sized so that many flows
release at once and their segments reach el_disp interleaved. el_tcp parks
up to 28 flows, and every RELEASE it sends without a compare carries the
pace bit, so el_rsm re-injects one segment for it. The next RELEASE of the
flow joins the command queue behind those of the other parked flows.

The rate that each stage of the release path allows is given in the
following table for 1,448-byte segments and two DFAs.

====================== ================================================ ==================
Stage                  Limit                                            Byte scans a cycle
====================== ================================================ ==================
el_rsm read-back       three engines, each about 270 cycles for a       32.2
                       paced RELEASE (list read of about 65 cycles,
                       block read-back of about 180 cycles through its
                       32-word buffer at 60 cycles of DRAM latency)
el_tcp park table      28 flows releasing, 0.67 each                    18.7
el_fcache park entries 30, one per el_tcp entry and two for lists       18.7
                       still replaying
el_tcp command queue   56 entries kept for records from el_rsm, two     no limit
                       per park entry
el_disp open packets   28, one per park entry                           no limit
re-injection port      one record per segment, taken ahead of new       no limit
                       records
engines                16 at the target of 0.75 bytes a cycle           12
====================== ================================================ ==================

The number of park entries is set by the engines: 18 flows at 0.67 byte
scans a cycle fill the target of 12, and the rest covers engines that hold
a single released flow. The el_fcache owner index of six bits allows 32 miss
entries and at most 32 park entries. The block read-back time of one
command is the mean measured by a probe on the trace of ``make
test-top-reserve``. The engines are therefore the narrowest stage of
the release path, and the intake of el_disp is not sized by this budget. The packet buffer holds
about 87 frames of 1,500 bytes, which also bounds the released frames that
wait for their scan.

For a trace the release bound ``T`` is the longer of two times, both at the
scan target of 0.75 byte scans a cycle per engine. The first spreads the
scan work of the trace over the 16 engines. The second scans the flow with
the most bytes on its one engine, because every job of a flow goes to one
engine. With ``B`` the in-sequence payload bytes of the trace, ``B_f`` those
of its longest flow in both directions and ``D`` the DFAs of the rule set,
each term rounded up to a whole cycle, the bound is

.. code-block:: text

    T = max(B * D / (16 * 0.75), B_f * D / 0.75)

The trace of ``make test-top-reserve`` carries 871,520 payload bytes with
two DFAs, and its longest flow carries 17,188 bytes (the held flows carry
13,014 each), so ``T = max(145,254, 45,835)`` = 145,254 cycles, and 1.25
times the bound is 181,567 cycles. Its 320 held segments take about 46,000
cycles to arrive at 50 Gb/s and give no scan work until their gaps are
filled, so the rest of the trace must be scanned at about 13 byte scans a
cycle to meet that limit. The measured figure is listed under release
throughput in the known issues.

3.9 Area
~~~~~~~~

The area budget of a unit is the cell area that synthesis may give it,
macros included. It is the sum of the outlines of the macros that its
RAMs map to, the area of its flops and an allowance for its logic. Every figure is worked
from the storage that this document, the unit sections and the include
files give, not from a synthesis run. Buffers that placement, clock tree
synthesis and hold repair add are outside the budget.

The macros that the units use are listed in the following table. Their
areas are the outlines of the SIZE lines in the platform's LEF views.

====================== ============= ==========
Macro                  Outline (um)  Area (um2)
====================== ============= ==========
``fakeram7_256x256``   33.25 x 84.0     2,793.0
``fakeram7_2048x39``   20.33 x 166.6    3,387.0
``fakeregfile_128x64`` 8.36 x 33.6        280.9
``fakeregfile_64x64``  8.36 x 28.0        234.1
====================== ============= ==========

Every RAM above 2 Kbit maps to macros by the rules of the RAM wrappers
(shared building blocks, section 5.2), and an ``el_fifo_sram`` counts as a
1R1W RAM of its depth. The RAMs of each unit are listed in the following
table, where a copy is one wrapper instance. el_evq and the port logic of
el_top have none.

========= ===================== ============ ====== ====================== ======
Unit      RAM                   Words x bits Copies Macro                  Macros
========= ===================== ============ ====== ====================== ======
el_prs    record queue          8 x 378           1 ``fakeregfile_64x64``       6
el_fkey   key and record delay  8 x 421           1 ``fakeregfile_64x64``       7
el_fcache tag set words         512 x 360         1 ``fakeregfile_128x64``     24
el_fcache keys                  512 x 297         4 ``fakeregfile_128x64``     80
el_fcache context banks         512 x 512         4 ``fakeram7_256x256``       16
el_fcache miss-entry keys       32 x 343          1 ``fakeregfile_64x64``       6
el_fcache fill data             32 x 512          1 ``fakeregfile_64x64``       8
el_fcache victim keys and slots 24 x 322          1 ``fakeregfile_64x64``       6
el_fcache victim data           24 x 512          1 ``fakeregfile_64x64``       8
el_fcache wait-list records     128 x 167         1 ``fakeregfile_128x64``      3
el_fcache hold timers           2,048 x 67        1 ``fakeregfile_128x64``     32
el_fcache off-chip timers       4,096 x 95        8 ``fakeregfile_128x64``    512
el_fcache off-chip free list    8,192 x 60        1 ``fakeregfile_128x64``     64
el_fcache timer index per way   2,048 x 15        1 ``fakeregfile_128x64``     16
el_fcache table request queue   72 x 430          1 ``fakeregfile_128x64``      7
el_ftbl   operation keys        64 x 297          2 ``fakeregfile_64x64``      10
el_ftbl   write-back contexts   64 x 256          2 ``fakeregfile_64x64``       8
el_ftbl   signature blocks      128 x 256         1 ``fakeregfile_128x64``      4
el_ftbl   response contexts     64 x 256          2 ``fakeregfile_64x64``       8
el_ftbl   kick-out blocks       32 x 256          2 ``fakeregfile_64x64``       8
el_ftbl   kick-out links        32 x 71           1 ``fakeregfile_64x64``       2
el_tcp    command queue         64 x 240          1 ``fakeregfile_64x64``       4
el_tcp    park tails            28 x 98           1 ``fakeregfile_64x64``       2
el_rsm    data buffer           32 x 256          3 ``fakeregfile_64x64``      12
el_rsm    frame store           32 x 256          2 ``fakeregfile_64x64``       8
el_pbuf   data banks            256 x 256        16 ``fakeram7_256x256``       16
el_pbuf   link table            2,048 x 11        1 ``fakeram7_2048x39``        1
el_pbuf   free list             2,048 x 11        1 ``fakeram7_2048x39``        1
el_pbuf   frame information     2,048 x 16        1 ``fakeram7_2048x39``        1
el_pbuf   next packet           2,048 x 11        1 ``fakeram7_2048x39``        1
el_pbuf   flow queues           2,048 x 13        1 ``fakeregfile_128x64``     16
el_pbuf   packet state          2,048 x 17        1 ``fakeregfile_128x64``     16
el_pbuf   retransmissions       2,048 x 5         1 ``fakeregfile_128x64``     16
el_pbuf   drop bits             2,048 x 2         1 ``fakeregfile_128x64``     16
el_pbuf   held frames           2,048 x 2         1 ``fakeregfile_128x64``     16
el_disp   binding table         128 x 400         1 ``fakeregfile_128x64``      7
el_disp   range queue           128 x 99          1 ``fakeregfile_128x64``      2
el_disp   slot table            256 x 90          1 ``fakeregfile_128x64``      4
el_disp   slot lengths          256 x 12          1 ``fakeregfile_128x64``      2
el_disp   stream keys           16 x 224          1 ``fakeregfile_64x64``       4
el_dfa    rule memory           256 x 256        64 ``fakeram7_256x256``       64
el_dfa    root stores           64 x 256         16 ``fakeregfile_64x64``      64
el_act    action table          128 x 256         1 ``fakeram7_256x256``        1
el_act    head table            2,048 x 9         1 ``fakeram7_2048x39``        1
el_act    block epochs          2,048 x 8         1 ``fakeram7_2048x39``        1
el_act    report pool           260 x 213         1 ``fakeregfile_128x64``     12
el_csr    DMA read buffer       32 x 257          1 ``fakeregfile_64x64``       5
========= ===================== ============ ====== ====================== ======

The el_rsm flop bits were counted on the elaborated RTL (Yosys after
``proc`` and ``flatten``: flops and flop arrays, without the read registers
of the RAM macros): 11,700 for three engines and a window of eight. The same
count gives 4,800 for a unit of one engine, where the estimate by which the
other rows were made gives 3,300, so the other units' figures may be low by
a similar share.

The el_disp rows above and the el_disp budget below were derived for the
per-engine regions. The linked range store of section 3.7.1 replaces the
region queue with its own RAMs of range data and next pointers and widens
the binding rows to 464 bits, one more tile, and the el_disp budget has not
been derived again for it.

A flop is counted at the area of ``DFFHQNx1_ASAP7_75t_R``, 1.08 x 0.27 um
or 0.2916 um2. The flop bits of a unit are its flop arrays from section 2
and its unit section, each flop FIFO at its depth times its record width,
and each pipeline stage at the widths of the records it holds. Arrays and
FIFOs make up about 86% of the block's flop bits, and the pipeline stages
the rest. The bits of each unit are rounded to hundreds. A flop with
asynchronous reset is ``DFFASRHQNx1_ASAP7_75t_R`` of 0.379 um2, and the
logic allowance covers the difference for the control state.

The logic allowance is three times the flop area for a control unit and
twice the flop area for a datapath unit. A control unit compares, picks
and forwards on most of its flops in every cycle, while most flops of a
datapath unit hold bytes that pass through muxes, adders and hash or
checksum trees of a few levels. el_prs, el_fkey, el_pbuf and el_dfa are the
datapath units. The other units are control units, and so is the port
logic of el_top, which is the AXI arbiter and the reset synchronizer.

The budget of each unit and of the block is given in the following table.

========= ====== =========== ========= ========== =========== ============
Unit      Macros Macro (um2) Flop bits Flop (um2) Logic (um2) Budget (um2)
========= ====== =========== ========= ========== =========== ============
el_prs         6       1,404     5,100      1,487       2,974        5,865
el_fkey        7       1,639     3,000        875       1,750        4,264
el_fcache    782     258,546    26,600      7,757      23,270      289,572
el_ftbl       40       9,550    18,600      5,424      16,271       31,245
el_tcp         6       1,404     9,700      2,829       8,486       12,719
el_rsm        20       4,682    11,700      3,412      10,235       18,329
el_pbuf      100      80,707     7,400      2,158       4,316       87,181
el_disp       19       5,150    11,500      3,353      10,060       18,563
el_dfa       128     193,733   239,800     69,926     139,851      403,510
el_act        15      12,938     4,700      1,371       4,112       18,421
el_evq         0           0       400        117         350          467
el_csr         5       1,170     3,900      1,137       3,412        5,719
el_top         0           0     1,300        379       1,137        1,516
Block      1,128     570,923   343,700    100,225     226,224      897,371
========= ====== =========== ========= ========== =========== ============

Macros are 64% of the block budget and flops 11%. el_dfa takes 45% of the
block, and el_fcache 32%, of which its off-chip hold timers take 166,293
um2 in 592 register-file macros, one timer for each block of the largest
reassembly store. el_dfa's transition sets and start flags hold 147,456
flop bits, 43,000 um2. The five 1R1W tables of el_pbuf hold 2 to 17 bits an
entry and take 80 register-file macros, 22,472 um2, because the
register-file macro is 128 words deep. The cost of three of them is listed
in the known issues.

4. Ordering and ownership
-------------------------

The ownership protocol of flow contexts is described with its Murphi models
in the flow-context ownership protocol document. The rules that cross units are the
following:

* A flow context has one owner at a time: its DRAM slot, a miss entry, a
  cache way or the victim buffer.
* el_fcache delivers the packets of one flow to el_tcp in arrival order, with
  re-injected segments ahead of newer packets of a parked flow.
* A write accepted on a context port is seen by every read and every packet
  delivery that el_fcache starts after it.
* A flow stays pinned in the cache while any of its packets is in flight,
  any of its scan streams is resident in an engine, or its held segments are
  being released, so its flow handle is valid wherever it is used.
* el_dfa reports a job's end only after all its matches, and el_disp reports
  a packet done only after all its jobs' ends, so el_act has every match of
  a packet before it gives the verdict. el_disp sends the done records of
  one flow in the order in which el_tcp handed over their frames' first
  ranges.
* A stream counts as resident in its engine until its leave record has been
  taken by el_disp. el_disp takes a leave only while no context read is in
  flight, and patches the start state of every job it still holds for that
  stream, so no job starts from a state older than the leave. A leave of an
  older connection than its flow's newest range writes no state, because
  the direction's tag byte would then hide the newer connection's states.
* No DRAM client reads an address while its own write to that address is
  unacknowledged.
