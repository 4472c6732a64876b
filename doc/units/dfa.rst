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
following table with their results on seed 11.

========== =========================================================================== ======================
Test       Traffic                                                                     Result
========== =========================================================================== ======================
dfa-basic  16 engines, mixed payload, two generations, saved starts, epoch changes      pass
dfa-text   text payload, 24 streams per engine (more than the table holds)              pass
dfa-o1     four DFAs of one flow on one engine, 60 back-to-back packets                 pass
dfa-perf   16 engines, four ready streams each, random payload                          0.57 B/cycle, fails
dfa-zeros  16 engines, four ready streams each, all-zero payload                        0.21 B/cycle, fails
========== =========================================================================== ======================

Both throughput tests are below the 0.75 bytes per cycle target and are kept
in the known-failure list. With random payload an engine offers about 0.84
requests per cycle, 79 percent are granted and 15 percent of reads are
overflow words. With all-zero payload the looping entries of all four DFAs of
the basic image sit in bank 0, so only one of them is read per cycle.
