.. ============================================================================
.. known_issues.rst : open problems, missed targets and missing features
.. ============================================================================

Known issues
============

1. Failing tests
----------------

The tests below fail and stay in the suite. They are listed in ``XFAIL`` in
their make fragments, so ``make test`` runs them and reports them without
failing.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Reason
   * - ``test-top-blockqueue``
     - On two flows a 1,500-byte frame ends in a block rule's pattern and a
       reply frame with a drop rule's pattern follows at once. el_dfa scans
       the reply's stream beside the longer frame's, so el_act receives the
       reply's done record about 5,100 cycles before the block frame's done
       record and before its first match. The reply gets its own drop
       verdict, is counted in DROP_RULE, its match in MATCHES, and its MATCH
       event is written first, where the reference model drops it as a frame
       of a blocked flow (DROP_BLOCKED) without a scan. MATCHES and
       DROP_RULE read 4 against 2, DROP_BLOCKED 4 against 6, and the ring
       holds two MATCH events more. The later frames of both flows are
       dropped, so the block stays set after the drop. No table in el_act
       can help while the later frame's verdict comes first. The fix needs
       el_disp to send the done records of one flow in order, a block entry
       per flow handle in el_act with MATCHES counted at the verdict, a
       signal from el_fcache when a handle takes another flow so that the
       entry is cleared, and a DROP_BLOCKED increment from el_act in el_top.
       None of it is built.

2. Missed or unmeasured targets
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Target
     - Required
     - Best measured
     - Make target
   * - 600 MHz after placement
     - no negative slack
     - not run after placement. Before placement the full block has
       -591.7 ps at the slow corner with 10,699 negative endpoints at
       commit ``9fd9138``, and -527.2 ps with 7,401 at commit ``42d4e0f``,
       before the el_disp and el_dfa path fixes (``doc/synthesis.rst``,
       section 5). The unit runs give el_rsm -60.8 ps and el_fcache
       -11.9 ps (section 4)
     - ``make synth``, ``make synth-unit``, ``make pnr``
   * - Per-landing CI time (lint, test and elab) on a shared machine
     - about 10 minutes
     - 7.2 minutes on a lightly loaded machine, 25.9 minutes beside other
       builds at a load average of 15 to 30, and the whole ``.ci/run`` with
       mutants and proofs in 10.3 minutes beside one synthesis run
       (``doc/verification.rst``, section 7)
     - ``.ci/run``
   * - Scan rate per engine through the whole block, 256-rule set in four
       DFAs (target 2)
     - at least 0.75 bytes per cycle
     - 0.824 bytes per cycle with the testbench's timing seed 1 (231 frames
       in the 20,000-cycle window), which ``make test-top-target2``
       runs, but 0.690 with seed 2 and 0.634 with seed 3
       (``TB_SEED=2`` and ``3``), so the target is not met at every
       timing. The cause is in section 3 (scan rate margin at the top
       level)
     - ``make test-top-target2``

3. Missing features and weaknesses
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - el_dfa synthesis
     - ``make synth-unit UNIT=el_dfa`` has not completed at full size: a
       flat run was stopped in the coarse passes, and a hierarchical run was
       killed while the machine ran out of memory, in ABC after 70 minutes
       (``doc/synthesis.rst``, section 6). At full size el_dfa is timed only
       inside the full-block run of section 5, where its root write
       broadcast to the 16 engines gives -517.0 ps. Each engine now
       registers the root write itself, which a run with four engines timed
       at 1,396.8 ps of slack (section 4.7), and the full-block run has not
       been repeated since. The per-engine copies survive only because each
       engine is kept as a module of its own in synthesis; a flat run
       merges identical registers and would bring the broadcast back.
   * - el_disp size
     - ``make synth-unit UNIT=el_disp`` gives 57,034 cells, about a third
       of them in the 256 packet slots, most in the per-slot job counts with
       their add and decrement decoders (``doc/synthesis.rst``, section
       4.4). The free-slot queue is replaced by a search of the used bits,
       and the slot count of 256 is not reduced.
   * - el_disp paths between ports
     - ``fc_ctx_valid`` depends on the engines' ``dfa_end_valid`` and
       ``dfa_end`` in the same cycle and arrives 629.4 ps into the cycle,
       and ``dfa_end_ready`` depends on ``dfa_ready`` (``make synth-unit
       UNIT=el_disp``, ``doc/synthesis.rst`` section 4.4). The context valid
       feeds el_fcache's port logic, and the full-block run has not been
       repeated since the pin, unpin and drain changes.
   * - First drop mark per direction
     - A direction keeps the first drop mark recorded in its context, where
       the reference model keeps the earliest in sequence order. A drop that
       el_tcp records (overlap conflict, hold timeout with the drop policy)
       before the verdict of an earlier frame's rule drop arrives keeps the
       later mark, and a retransmission of the rule-dropped bytes is then
       forwarded unscanned. When a rule drop lands after el_tcp read the
       context and el_tcp then records a drop of its own, the context keeps
       the rule drop's mark while el_tcp uses its own until its view of the
       flow leaves its history. Keeping the earlier of two marks needs a
       32-bit serial compare between the bank read and the bank write of
       el_fcache, which is not built. No test meets either order.
   * - SYN queued behind a block
     - A SYN that starts a new connection while the block verdict of a frame
       of the old connection is pending waits in el_pbuf behind that frame
       and is dropped with the later frames (sections 7.2 and 12 of the
       specification), while the reference model applies the block at once
       and starts the new connection with that SYN. The block's drop record
       is discarded for its old epoch, as ``test-top-epoch`` shows for a
       rule drop, but no top-level test runs the block case.
   * - Drop-record port mode
     - The el_fcache unit tests drive el_act's port as plain byte-masked
       writes, because their stub counts writes in the ACT byte, so they do
       not exercise the drop-record rules. ``test-act-record`` covers the
       rules through el_act and el_fcache_ctx, and the top-level tests cover
       them in el_top, where the mode input is tied high.
   * - Replace-mode load count
     - Saved states carry a two-bit load count per generation slot, so a
       flow that has no job through four replace loads of its slot could
       resume a state of an older image. A replace drain waits until the
       slot's idle streams age out of the engines (about 768 cycles), and
       ranges of the slot wait at the head of el_disp's intake meanwhile.
   * - Scan rate margin at the top level
     - In the window of ``make test-top-target2`` el_disp's oldest range
       waits for the job port of its flow's engine in 94% of the cycles,
       and every later range waits behind it. Two engines account for two
       thirds of that wait while five others are busy in less than three
       quarters of the window. el_fcache is not the limit, since a packet
       lookup waits for room in the command queue toward el_tcp in 98% of
       the cycles in which it is pending. These shares come from a
       temporary probe on a copy of that test at commit ``42d4e0f``
       (0.649 bytes per cycle), which is not in the suite.
       New bindings spread evenly over the engines, but the load counts
       jobs and not bytes, and the four jobs of a range go to one engine in
       turn, so a range behind an engine busy with long ranges holds the
       intake. A flow is bound in the cycle its first range is built, so
       any change of timing moves the figure. At that commit
       seeds 1 to 7 (``TB_SEED``) give 0.604 to 0.711 bytes per cycle per
       engine. The
       design without el_fcache's holding register for el_fkey lookups gave
       0.667 to 0.781 over the same seeds and met the target at seeds 1 and
       2 only. At commit ``545ccd1``, with el_disp's pins and unpins queued
       in front of the pin port, seeds 1 to 3 give 0.824, 0.690 and 0.634.
   * - Scan rate margin on signature text
     - With the 256-rule set in one DFA on text dense with signature
       strings, the unit measures 0.813 bytes per cycle per engine
       (``make test-dfa-wide-text``), 8% above the target; the request slot
       is the limit (architecture, section 3.3.4).
   * - Engine choice by load
     - A flow holds its engine while any of its streams is resident, up to
       about 768 cycles after its last job, so only flows idle that long
       move to a less loaded engine. With heavy and light flows the least
       busy engine holds a job in 52 percent of the cycles of
       ``make test-disp-balance``, a figure bound by the testbench's offered
       rate. The figure moves with the seed. Seeds 1 to 24 of the same
       traffic give 44 to 55 percent, and twelve of them (8, 9, 10, 12, 14,
       15, 16, 18, 19, 21, 22 and 23) fail the test's 50 percent floor. The
       spread comes from the testbench's random streams, which shift with
       the timing of the dispatcher. Before the unpin and pin queues, seeds 1 to
       24 gave 41 to 59 percent and ten failed, and with the first slot
       held back for 256 cycles, as the earlier free-slot queue did, they
       gave 46 to 58 percent and nine failed.
   * - Reassembly store list writes
     - el_rsm does not act on an error response to the write of a segment
       list record. The record in DRAM is then the old one, or its two
       beats come from two versions, so a held segment can be missing from
       the list, with its block lost to the pool, or listed twice and
       released twice, which puts its block on the free stack twice. The fix
       needs each command to wait for its list write response and to write
       the record again, at the cost of one DRAM write latency per command.
       The error itself is reported like every AXI error, with
       ERR_STATUS.AXI_WRITE, AXI_ERRORS and an AXI_ERROR event (interface
       specification, section 10.3), so software can see that held segments
       may be wrong. No test injects a list write error.
   * - Reassembly store pool after errors
     - A list record that stays unreadable through four reads leaves the
       blocks it lists out of use, and they leave the pool for good when a
       later hold of a flow that holds nothing writes the record afresh. A
       stack spill beat whose write fails four times takes its eight blocks
       out of the pool, and a failed initialization burst ends the pool
       below it (specification section 10.3). A refill read that keeps
       failing is tried again at once, so a DRAM location that always fails
       gives an AXI error about every refill latency while holds are
       refused. The pool shrinks only under repeated errors, and no block is
       ever handed out twice.
   * - Rule-generation test timing
     - ``test-top-swap`` and ``test-top-replace`` start a load 200 cycles
       after the last beat of a 1,400-byte frame and assume that its job has
       been dispatched by then, because the specification does not say which
       generation scans a frame accepted but not yet dispatched when a
       replace starts. The generation of the new connection whose SYN meets
       the replace is read from GEN_FLOWS; every run so far tracked the SYN
       before the replace ended, so the other order is not exercised.
   * - Rule load read error in replace mode
     - The overwritten slot holds no generation after the error, so the
       flows that held it are scanned by no DFA until a later load fills
       the slot (specification section 10.3).
   * - el_ftbl error outcome
     - el_ftbl marks a FULL answer caused by a DRAM error with 1 in its slot
       field (``doc/units/flow_protocol.rst``, section 5). el_tcp drops a
       FULL record whose flow field holds 1 under either policy and counts
       nothing for it (``make test-tcp-error``). el_fcache passes the cause
       in the flow field and, as section 10.3 of the specification
       requires, fails only the record whose lookup was sent, while the
       next waiting record repeats the lookup
       (``make test-fcache-error_outcome``).
   * - Refused flows
     - A later frame of a refused flow is refused from the 32 remembered
       bucket pairs without a search (3.56 cycles per frame in
       ``make test-ftbl-refused``), but the first frame of each new flow
       into a full table still searches for about 2,480 cycles, one search
       at a time. A path that opens deeper in the tree, or through a victim
       that left the cache clean, is used only when the pair is forgotten,
       up to 4 x 2^18 cycles later. Two refused flows that share a bucket
       serialize on the bucket locks and hold up the in-order request queue
       behind them: with one such pair among 24 flows the same test gave
       6.6 cycles per frame.
   * - el_fcache setup slack
     - ``make synth-unit UNIT=el_fcache`` at commit ``dcacdbe`` gives
       -11.9 ps before placement at one endpoint, the output
       ``ftbl_age_ready``, from the issue register through the issue pick,
       where an inverter drives 16 loads unbuffered for 238.8 ps of the
       path (``doc/synthesis.rst``, section 4.6). The same output had
       44.5 ps at commit ``83b12ba`` with the same issue logic. The
       hold-timer RAM is now written from a register, and the sweep's worst
       path has 148.9 ps. The L2 decision registers follow with 0.5 ps and
       more, so the unit has no margin at the slow corner before placement.
   * - el_fcache size
     - The request queue keeps 72 entries, one for every request that the
       miss, victim and delete entries can have outstanding, because el_ftbl
       holds fewer than its 36 while a locked bucket stops its queue. A
       credit check in the issue stage, with the deletes of port operations
       deferred as the delete limit already defers them, would let it
       shrink toward what el_ftbl holds. The 72 entries and the 24 victim
       entries still take 128-deep and 64-deep register-file tiles, so the
       trimming saved cells but no macro.
   * - el_ftbl double faults
     - When the block write that clears a failed insert or a failed
       kick-out move fails as well, a stale entry stays until the sweep
       ages it.
   * - el_ftbl sweep pace
     - The forced sweep pace keeps ages from wrapping only while the sweep
       can step fast enough (an IDLE_TIMEOUT above about 100 million cycles
       for 1M flows at one step per 100 cycles), and an entry left idle for
       more than 256 epochs while SWEEP_RATE is 0 is aged up to one timeout
       late. Unit tests run at FLOWS_LOG2 = 16 only; 20 and 24 are linted.
   * - File size
     - ``el_ftbl.v`` holds 221 lines of logic (729 with ports, named
       connections of its submodules and comments).
   * - Specification gaps found by the top-level tests
     - The cases in section 6 of ``doc/verification.rst`` are not decided by
       the specification; the model takes the reading listed there.
   * - tshark comparison
     - Every top-level trace without conflicting overlaps is compared with
       tshark, except in the tests listed in section 4 of
       ``doc/verification.rst``, whose expected bytes depend on a reset, a
       measurement window, the order taken in a hold race, a forged
       segment, injected errors or a rule change. The comparison applies
       the eight-segment hold limit only where a test names it
       (``test-top-loss``), and only for holds that end with one hold
       timeout after the last data segment.
   * - Hold race resolution
     - The cycle in which the block applies a hold timeout is not seen at
       the ports, so ``test-top-race-edge`` brackets it with gap fillers
       170 cycles apart instead of aiming at one cycle. Its calibration
       flow saw the timeout applied 23,769 cycles after the held frame for a
       timeout of 16,000 cycles (1,000 ticks of 16 cycles). The
       specification gives no bound on that delay.
   * - IPv6 minimum frames
     - The target 1 and target 3 traces cannot make a 64-byte TCP frame
       over IPv6, because the headers alone take 74 bytes, so the small
       frames of IPv6 flows are 75 bytes long (2,847 of the 9,335 small
       frames of the target 3 trace).
   * - Release throughput
     - In ``make test-top-reserve`` the held segments of two flows are
       released at a time, and the eight segments of each flow leave over
       44,000 to 68,000 cycles, about the time one engine takes to scan
       them with two DFAs. Meanwhile s_axis takes about two frames of the
       other flows per pair of releases. The 2,040 frames of the trace, about
       96,000 cycles of wire time, therefore take 1,180,494 cycles, and
       s_axis is stalled in 1,075,242 of them. The specification gives no
       bound on the release time, and the test checks order, content and
       counters only.
   * - Block bit and a late queued frame
     - A frame classified before a block reaches the context might enter
       el_pbuf's flow queue only after the block frame has left the queue
       empty. The queue's block bit would then be cleared already, and a
       forward verdict for that frame would send it. The case was found by
       reading el_act and el_pbuf, is not analysed further, and no test
       reaches it.
   * - Not built yet
     - The layout of the full block, and a full-block synthesis after the
       el_disp and el_dfa path fixes.
   * - Formal proof scope
     - ``make formal`` proves the FIFOs, the two arbiters, the el_evq ring
       and the el_pbuf free list at 4 and 8 cells (``doc/formal.rst``). The
       el_pbuf per-flow release order is checked only to a depth of 21
       cycles with 2 packet numbers and 2 flows, which reaches the first
       two packets of a flow and no blocked flow, and to 23 cycles with 4
       packet numbers when every verdict comes with its enqueue. ABC
       ``pdr`` did not finish it in 900 seconds. ``make formal`` took 49
       seconds with a load average near 10 and 119 seconds near 16. The
       exclusive
       ownership of el_fcache_own is not proved, because el_fcache_own and
       el_fcache have no size parameters and the property needs the whole
       lookup pipeline. The RTL changes needed are listed in section 6 of
       ``doc/formal.rst``.
   * - Coverage and sign-off run time
     - ``make coverage`` took 68 minutes with three jobs on the loaded
       8-core machine, 45 of them building the simulators, and ``make
       formal`` took 48 seconds. With ``make mutants-ci`` at about 25
       minutes, the three targets miss the half hour that CI aims at.
       CI therefore runs ``make mutants-ci`` and ``make formal`` and leaves
       ``make coverage`` out.
   * - Test plan cover points
     - Apart from the three port checker covers, the cover points of
       ``doc/verification.rst`` section 5 are reached by directed tests, not
       by cover properties or scoreboard counters, so ``make coverage``
       counts only the 13 cover properties of the bound checkers.
