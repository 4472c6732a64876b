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
256 entries of 8 bits, in its own flops, with a start flag per entry beside
it. A set entry whose flag is set stands for the start state's entry of that
character. Entering a state patches the set with the state's pairs and
clears their flags. A ROOT entry sets all flags first, in the same cycle, so
the set returns to the start state and then takes the state's few
differences from it. A full record replaces the whole set from 8 words of 32
indices.

Each engine has a root store, a register file of 64 words of 256 bits that
holds the start state's row of every DFA of both generation slots. It is
read once a cycle for the next byte of the context in stage A (below), and
the 8-bit start index is registered in that context for its next lookup. A
context that could not be served in stage A, or that looks up from the
waiting state, asks the root store on its own; waiting contexts are served
first, so every wait is bounded.

An engine offers at most one rule-memory read per cycle. A read passes three
stages. In stage A the request meets the bank arbiters, in stage X the word
returns through the crossbar and its pairs are aligned and masked by count,
and in stage D the context patches its set and forms its next request. The
pairs of the arriving word, or the entry of the next byte in an arriving full
word, are bypassed into the lookup of the next byte, so
a context that is granted every time issues once every three cycles and four
contexts keep the engine's request slot full. A refused request returns to
its context and the engine offers the other waiting contexts first.

A record longer than one word is read word by word by its context while the
other contexts keep issuing. An entry whose state identity (its resume
pointer) equals the context's current state is not applied, neither its ROOT
flag nor its pairs, and its overflow or full words are not read, because the
set already holds that state.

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

The DFA headers of a generation must be loaded before its rule words. A rule
word whose address lies in the root set of a header of the slot being loaded
is also written into that slot of every engine's root store, two cycles
after the rule-load port takes it. A header for DFA 0 retires the other
three headers of its slot, so a header left from an earlier image with more
DFAs never captures a rule word.

The root write leaves the rule memory from a register and is registered
again inside each engine, so that no flop drives the write pins of more than
one engine's root store. The engine register is kept inside the engine
because synthesis merges equal registers of one module into a single flop.
A generation slot is loaded only while no job of it is in flight, and its
load completes before a job of it is taken, so no root store read sees a
write still in these registers. In the unit tests the engine checker
asserts that no job is taken while a root write of its slot is in either
register, and that no root store read meets a write of its slot. The same
checkers are bound in the top-level tests.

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
restart bit set                                             start flags set, state = root entry
stream in the table, context holds the stream's last set    live set and flags, no reads
stream in the table                                         start flags set, resume list of its state
saved state in the job (SVALID)                             start flags set, resume list of that state
otherwise                                                   start flags set, state = root entry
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

A context that has ended its job is finished when the output queue has room
for its record. Its end state goes into the stream's own entry or, without
one, into a free entry. Every done context that has either is eligible in
the same cycle, and a round-robin arbiter picks one. While a done context
has neither, a live entry whose stream is not pinned leaves as a victim (one
idle for three age ticks first). A victim can leave in the cycle of another
context's finish, and its LEAVE record then follows that END record in the
same queue entry. The victim's entry is released in the cycle after its
LEAVE record has been accepted, unless its stream has been pinned again.

The table cannot fill with pinned streams. A done context that has its own
entry can finish, and one without an entry pins nothing. Once no context
loads or scans, only the window and the job on the port pin entries, which
is at most five of the eight. Each of the other entries is free, a victim,
or leaving, and a leaving entry is released once its LEAVE record has been
accepted. So whenever no context loads or scans, the queue has room and no
LEAVE record waits for the end port, a context finishes, a victim leaves or
a job starts in that cycle or in the next such cycle. The argument counts
streams, so it holds for any number of DFAs per flow, and it needs
``EL_DFA_TABLE`` to be at least ``EL_DFA_WINDOW`` + 2. While contexts still
load or scan, they can pin the remaining entries, and a done context without
an entry then waits until one of them is done.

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

=================== ====== ==========================================================================
Port                Dir    Use
=================== ====== ==========================================================================
job_valid/ready     in/out one bit per engine, one ``job`` bus per engine (EL_JOB_*)
end_valid/ready     out/in ``end_rec`` (EL_END_*), KIND JOB or LEAVE; a LEAVE names its engine in TAG
match_valid/ready   out/in ``match`` (EL_MATCH_*)
pbuf_rd_*           out/in payload read {cell, word, tag}
pbuf_rsp_*          in     payload response {data, next, tag} in request order
rld_*               in/out rule word (target 0) or DFA header word (target 1), headers first
cnt_bytes           out    bytes scanned this cycle
idle                out    no job, record, read or table entry held
=================== ====== ==========================================================================

The internal sizes are set in ``el_dfa_defs.vh`` and listed in the next table.

=================== ====== ========================================================
Constant            Value  Meaning
=================== ====== ========================================================
EL_DFA_WINDOW       4      jobs waiting per engine
EL_DFA_TABLE        8      stream-state entries per engine
EL_DFA_QUEUE        4      output queue entries per engine
EL_DFA_AGE_TICK_W   8      table age tick of 256 cycles, leave after three ticks
EL_DFA_ROOT_ROWS    64     root store words per engine (8 header slots x 8)
=================== ====== ========================================================

6. Verification
---------------

The unit testbench (``dv/unit/dfa``) loads compiler images through the
rule-load port, DFA headers first. The functional tests use the basic rule
set as generation 0 and a rule set with wide states as generation 1, or the
256-rule set in four DFAs as generation 0 and in one DFA as generation 1.
The testbench acts as the dispatcher and the packet buffer, and checks every
match, job end and LEAVE record against its own scan of the uncompressed DFA
that the compiler writes. End states are compared through the state identity
of the entry address. With ``+samples`` the text payload carries a matching
string of a random rule of generation 0 in every fourth word. The tests are
listed in the following table with their results on seed 11. The throughput
tests measure the bytes applied per cycle and engine over 20,000 cycles,
starting 2,000 cycles after the images are loaded, with every engine running
four streams of different DFAs, 700-byte jobs and no backpressure.

================== ====================================================================== ==================
Test               Traffic                                                                Result
================== ====================================================================== ==================
dfa-basic          16 engines, mixed payload, two generations, saved starts, epochs        pass
dfa-text           text payload, 24 streams per engine (more than the table holds)        pass
dfa-o1             four DFAs of one flow on one engine, 60 back-to-back packets           pass
dfa-pinned         one engine, three flows in three DFAs, jobs of up to 64 bytes          pass
dfa-pinned1        one engine, nine flows in one DFA, jobs of up to 64 bytes              pass
dfa-wide-mixed     256 rules in 4 DFAs and in 1 DFA, two generations, saved starts        pass
dfa-perf           ``basic.rules`` in 4 DFAs, random payload                              0.935 B/cycle
dfa-perf-text      ``basic.rules`` in 4 DFAs, text payload                                0.881 B/cycle
dfa-zeros          ``basic.rules`` in 4 DFAs, all-zero payload                            0.996 B/cycle
dfa-wide           ``throughput.rules`` in 1 DFA, random payload                          0.992 B/cycle
dfa-wide-text      ``throughput.rules`` in 1 DFA, text with rule samples                  0.813 B/cycle
dfa-wide4          ``throughput.rules`` in 4 DFAs of 64 rules, random payload             0.942 B/cycle
dfa-wide4-text     ``throughput.rules`` in 4 DFAs of 64 rules, text with rule samples     0.862 B/cycle
================== ====================================================================== ==================

The two pinned tests give the flows' packets in turn, so that the window,
the job port and the contexts hold nine different streams, one more than the
table. The scheduler checker counts the cycles in which no context loads or
scans, the output queue has room, no LEAVE record is open, and a context is
done or a job waits on the port. It fails when two such cycles pass without
a record or a job start in between, and it checks the table size against the
window.

Each test runs as ``make test-<name>``, and every throughput test fails
below 0.75 bytes per cycle. The next table shows how each change moved the
figures, as printed by the tests at each step.

======================================================= ========== ========== =============
Design                                                  dfa-perf   dfa-wide   dfa-wide-text
======================================================= ========== ========== =============
shared job bus, hot placement from bank 0               0.57       not run    not run
one job bus per engine, hot placement rotated           0.815      not run    not run
rotation and held entry word                            0.821      0.244      not run
ROOT entries, start flags and root store                0.936      0.993      0.758
full records                                            0.935      0.992      0.813
======================================================= ========== ========== =============

The budget of request slots per byte behind these figures is worked in the
architecture section, 3.3.4. With signature text the slot is full: each
byte takes its entry lookup, and about a quarter of the bytes take a further
overflow, full-word, match-list or refused request.
