.. ============================================================================
.. dfa.rst : dFA engines and rule memory
.. ============================================================================

el_dfa: dFA engines
===================

1. Design
---------

el_dfa holds 16 engines (``ENGINES``) of four contexts each (``CONTEXTS``)
over a rule memory of 64 single-port banks (``BANKS``) of 256 words of 256
bits. The image layout it reads is described in the rule image format
section. Every context keeps the full transition set of its current state,
256 entries of 8 bits, in its own flops and patches it with the pairs of each
state it enters.

An engine offers at most one rule-memory read per cycle. A read passes three
stages. In stage A the request meets the bank arbiters, in stage X the word
returns through the crossbar and its pairs are aligned and masked by count,
and in stage D the context patches its set and forms its next request. The
pairs of the arriving word are bypassed into the lookup of the next byte, so
a context that is granted every time issues once every three cycles and four
contexts keep the engine's request slot full. A refused request returns to
its context and the engine offers the other waiting contexts first.

A record longer than one word is read word by word by its context while the
other contexts keep issuing. An entry whose state identity (its resume
pointer) equals the context's current state is not applied, and its overflow
words are not read, because the set already holds that state.

Every context also holds the accept flag and match-list pointer of the entry
word it read last, together with that word's address (the current state).
When the next lookup names the same address, the state loops on itself
through the same entry, so the request is marked as a held-word request. It
still takes the engine's request slot and passes stages A, X and D, but it
asks no bank and cannot be refused. In stage X the held header replaces the
returned word, with no pairs and the current state identity, so the set is
left as it is and the match list is read as usual when the state accepts.
The held header is dropped at every job start and becomes valid again with
the next entry word or resumed entry word. A stream that sits in one state
on a run of bytes of one group (for example a run of zero bytes in the root
state) then reads the rule memory once for the whole run.

2. Rule memory
--------------

Each bank arbitrates round-robin among the engines every cycle. Requests for
the same word in the same cycle are all granted with the winner and receive
the same data. Rule-load words are written into a bank in a cycle in which no
engine asks for it. DFA header words (region table, root-set pointer, root
entry) are kept in flops for two generations of four DFAs.

3. Jobs and streams
-------------------

Every engine has its own job bus (engine ``i`` reads
``job[i*EL_JOB_W +: EL_JOB_W]``), so several engines can take a job in the
same cycle. A job enters the engine's window of four jobs when
``job_valid[i]`` and ``job_ready[i]`` are both high. The oldest window job whose stream (flow,
direction, DFA) has no job running issues to a free context. The start state
is chosen at issue in the order of the following table.

=========================================================== ======================================
Condition                                                   Start
=========================================================== ======================================
restart bit set                                             root set, state = root entry
stream in the table, context holds the stream's last set    live set, no reads
stream in the table                                         root set and resume list of its state
saved state in the job (SVALID)                             root set and resume list of that state
otherwise                                                   root set
=========================================================== ======================================

A table entry is used only when its generation and epoch equal the job's.
Every job end writes the stream's end state into the engine's stream-state
table of eight entries. A stream leaves the table when its entry is needed
for another stream or after about 768 cycles without a job, and its state is
then sent as a LEAVE record. A stream with a job presented on the job port,
waiting in the window or running never leaves.

A leaving stream stays visible to the issue logic until its LEAVE record has
been accepted on the record port. A job of that stream that arrives in the
meantime starts from the leaving state. el_disp must therefore give a job a
saved state that includes every LEAVE record of the stream it accepted
before presenting the job.

4. Payload and outputs
----------------------

Each context reads its job's payload into two 32-byte slots of its own. It
asks for a word only when a slot is free, so the response is never refused,
and it walks the packet's cell chain by the next-cell values of earlier
responses. The read tag is {engine, context, slot, skip}, and a skip read only
advances the chain.

An accepting state's match list is read into the engine's output queue of
four entries, each read holding a reserved entry. A match record is emitted
per rule id with stream offset = job offset + byte index, modulo 2^32. A job
end record leaves the engine only after every match of the job has been
accepted on the match port. ``cnt_bytes`` counts the bytes whose entry word
was applied in a cycle.

5. Ports and parameters
-----------------------

The ports are listed in the following table.

=================== ====== ========================================================
Port                Dir    Use
=================== ====== ========================================================
job_valid/ready     in/out one bit per engine, one ``job`` bus per engine (EL_JOB_*)
end_valid/ready     out/in ``end_rec`` (EL_END_*), KIND JOB or LEAVE
match_valid/ready   out/in ``match`` (EL_MATCH_*)
pbuf_rd_*           out/in payload read {cell, word, tag}
pbuf_rsp_*          in     payload response {data, next, tag} in request order
rld_*               in/out rule word (target 0) or DFA header word (target 1)
cnt_bytes           out    bytes scanned this cycle
idle                out    no job, record, read or table entry held
=================== ====== ========================================================

The internal sizes are set in ``el_dfa_defs.vh`` and listed in the next table.

=================== ====== ========================================================
Constant            Value  Meaning
=================== ====== ========================================================
EL_DFA_WINDOW       4      jobs waiting per engine
EL_DFA_TABLE        8      stream-state entries per engine
EL_DFA_QUEUE        4      output queue entries per engine
EL_DFA_AGE_TICK_W   8      table age tick of 256 cycles, leave after three ticks
=================== ====== ========================================================

6. Verification
---------------

The unit testbench (``dv/unit/dfa``) loads two compiler images, the basic
rule set as generation 0 and a rule set with wide states as generation 1,
through the rule-load port. It acts as the dispatcher and the packet buffer,
and checks every match, job end and LEAVE record against its own scan of the
uncompressed DFA that the compiler writes. End states are compared through
the state identity of the entry address. The tests are listed in the
following table with their results on seed 11. The throughput tests measure
the bytes applied per cycle and engine over 20,000 cycles, starting 2,000
cycles after the images are loaded, with every engine running four streams
of different DFAs, 700-byte jobs and no backpressure.

============== ====================================================================== ======================
Test           Traffic                                                                Result
============== ====================================================================== ======================
dfa-basic      16 engines, mixed payload, two generations, saved starts, epoch changes pass
dfa-text       text payload, 24 streams per engine (more than the table holds)        pass
dfa-o1         four DFAs of one flow on one engine, 60 back-to-back packets           pass
dfa-perf       ``basic.rules`` in 4 DFAs, random payload                              0.821 B/cycle, pass
dfa-zeros      ``basic.rules`` in 4 DFAs, all-zero payload                            0.997 B/cycle, pass
dfa-wide       ``throughput.rules`` in 1 DFA, random payload                          0.244 B/cycle, fails
============== ====================================================================== ======================

Each test runs as ``make test-<name>``. The next table shows how each change
moved the two throughput figures, as printed by the command lines of ``make
test-dfa-perf`` and ``make test-dfa-zeros`` at each step. The first row is
the testbench with one job bus shared by all engines, and the other rows use
one job bus per engine.

==================================================== ============= ==============
Design                                               dfa-perf      dfa-zeros
==================================================== ============= ==============
shared job bus, hot placement from bank 0            0.57          0.21
one job bus per engine, hot placement from bank 0    0.656         0.285
hot placement rotated by DFA and generation slot     0.815         0.997
rotation and held entry word                         0.821         0.997
==================================================== ============= ==============

With random payload an engine now offers 0.95 requests per cycle, and 0.90
are granted. About 14 percent of the reads are overflow words, and 6 percent
of the entry lookups use the held word. With all-zero payload almost every
lookup uses the held word, so an engine asks for 0.003 bank reads per cycle
and is limited only by its request slot.

``dfa-wide`` is kept in the known-failure list. The 256-rule set gives states
close to the root with nearly 256 pairs and short resume lists, so an engine
needs about 3.8 reads per byte, and its figure is bound by the rule-memory
reads (0.93 grants per cycle) rather than by bank conflicts.

7. Root-set copy
----------------

The image allows an engine to enter a state by copying the root set into the
live set and applying the state's resume list, when that list has fewer
words than the state's overflow pairs (rule image format, section 6). The
engine does not take this shortcut, because it cannot be built within the
transition-set flops. The next table gives the rule-memory reads per byte on
16 KiB of random bytes for the engine as built, for a root copy made by
reading the 8 root-set words again, and for a root copy taken in one cycle
from a stored root set. They were counted by the engine model of the image
scanner, extended by hand with the held entry word and the two copies, and
are not part of the test suite.

=========================== ============ ================ ==================
Rule set, DFAs              as built     copy by reads    copy in one cycle
=========================== ============ ================ ==================
basic.rules, 4              1.103        1.103            1.020
throughput.rules, 1         3.767        2.584            1.128
throughput.rules, 4         2.830        2.386            1.104
=========================== ============ ================ ==================

Only the one-cycle copy reaches 0.75 bytes per cycle on the 256-rule set.
It needs a root set at every context, because the four contexts of an engine
normally run streams of different DFAs. A second 2 Kbit register per
context, loaded while the start words of a job are read, would add 128 Kbit
of flops and double the transition-set budget. A root store per engine holds
up to eight sets (four DFAs in two generations), 16 Kbit, which must be an
SRAM, and an SRAM delivers one 256-bit word per cycle, so the copy takes
eight cycles of the engine's request slot, which is the copy by reads above.
Copying by reads is not built either, because it saves nothing on the basic
rule set and leaves the 256-rule set below 0.4 bytes per cycle.
