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
   * - ``test-top-reserve-rate``
     - The reserve trace ends 327,943 cycles after its first beat at
       testbench seed 1, 2.25 times its scan bound of 145,254 cycles
       (Elster-DPI microarchitecture, section 3.8), where 1.25 times is
       allowed, and s_axis is stalled in 166,042 cycles. It ended after
       312,958 cycles (2.15 times) before el_rsm ran three command engines
       and el_fcache held new packets back while a hold waits for engine 0,
       and after 278,838 cycles at commit ``c9b3ef0`` (1.91 times), before
       the linked range store of el_disp; neither change has been
       analysed for this trace. With two park entries in el_tcp and the
       earlier el_disp intake it took 1,183,898 cycles (8.15 times).
   * - ``test-fcache-line_table_stall``
     - The line-rate loads of el_fcache over el_ftbl keep 8.06 cycles a
       frame, but the lookup port holds lookups back in 56, 49 and 46
       cycles of the known-flow phase at seeds 36, 1 and 7, and in 20, 31
       and 20 over the DRAM that is ready in 80% of the cycles (seeds 1, 2
       and 3), where 16 are allowed; the new-flow phase stays at 11 to 20.
       The stalls appeared when every eviction began to wait for the
       decision of the off-chip hold timers before its victim is ready for
       its write-back, even a victim that holds nothing; the cause was not
       analysed further. The head of el_ftbl's request queue never waited,
       and at most 26 miss entries were busy. ``test-top-missrate`` and
       ``test-top-missrate-seeds`` still see no s_axis backpressure.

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
     - el_evq, el_csr, el_fkey and el_prs are routed at the current RTL
       with ``rst_n`` timed, and ``make pnr`` passes for all four: no
       negative setup, hold, recovery or removal slack at either corner, no
       router violation and no unrouted net (Synthesis and timing, section
       6.2). el_tcp, el_pbuf, el_fcache, el_ftbl, el_dfa and the AXI
       arbiter changed after their last timing runs and are not laid out,
       el_act, el_disp and el_rsm have never been, and the whole block cannot be
       on a 24 GiB machine (section 6.1). Before placement the full block
       has -591.7 ps at the slow corner with 10,699 negative endpoints at
       commit ``9fd9138``, and -527.2 ps with 7,401 at commit ``42d4e0f``,
       before the el_disp and el_dfa path fixes (Synthesis and timing,
       section 5). The unit runs give el_fcache -11.9 ps (section 4)
     - ``make synth``, ``make synth-unit``, ``make pnr``
   * - Per-landing CI time (lint, test and elab) on a shared machine
     - about 10 minutes
     - 7.2 minutes on a lightly loaded machine, 25.9 minutes beside other
       builds at a load average of 15 to 30, and the whole ``.ci/run`` with
       mutants and proofs in 10.3 minutes beside one synthesis run at an
       earlier commit, and 27 minutes with 230 tests beside a full-block
       synthesis at a load average of 11 to 14. At commit ``c9b3ef0``, with
       255 tests and 60 mutant rows beside a full-block synthesis and a unit
       layout at a load average of 7 to 12, lint, elab and test took 28
       minutes and the whole run 45, and at commit ``1d2c3d6``, with 287
       tests beside two unit layouts at a load average of 14 to 21, 28 and
       44, at commit ``a00d6e1``, with 327 tests and no other build
       after its first minutes, 19 and 30, and at commit ``753cf56``, with
       329 tests (test-top-regs-asap7 on a simulator of its own, el_top
       with the ASAP7 RAM macro models) and no other build, 27 and 39, and at
       commit ``2a77ca4``, with 343 tests beside other simulator builds at a
       load average of 8 to 25, 46 and 73, and at commit ``954b64b``, with
       345 tests beside unit syntheses and simulator builds at a load
       average of 1 to 11, 38 and 67 (Verification, section 7)
     - ``.ci/run``

3. Missing features and weaknesses
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Lost-slot table full
     - el_ftbl keeps on chip up to eight slots whose write-backs could record
       neither the context nor its loss in DRAM (specification section
       10.3). While eight are kept, a write-back of a ninth such slot writes
       its entry until a write passes or a place frees, and holds its bucket.
       Requests on that bucket, and requests that share a bucket with them,
       take the eight lock waits, after which every flow-table request waits
       and ingress stops. When the errors persist, for example on one 4 KiB
       page of the signature array (128 buckets), no place can free, and the
       block waits for as long as the errors last. Answering the lookups of
       that bucket at once would not keep the block going, because an insert
       that claims the bucket for the kick-out engine and the aging sweep
       wait for it too. ``test-ftbl-lost-table`` covers a full table whose
       errors stop.
   * - el_dfa synthesis
     - ``make synth-unit UNIT=el_dfa`` has not completed at full size: a
       flat run was stopped in the coarse passes, and a hierarchical run was
       killed while the machine ran out of memory, in ABC after 70 minutes
       (Synthesis and timing, section 6). At full size el_dfa is timed only
       inside the full-block run of section 5, where its root write
       broadcast to the 16 engines gives -517.0 ps. Each engine now
       registers the root write itself, which a run with four engines timed
       at 1,396.8 ps of slack (section 4.7), and the full-block run has not
       been repeated since. The per-engine copies survive only while each
       engine is a module of its own, because Yosys merges equal registers
       inside one module. The synthesis configuration now keeps every
       engine module by name in flat and hierarchical runs, and ``make
       synth`` and ``make synth-unit UNIT=el_dfa`` fail if any engine's
       root macros are driven by a flop outside that engine
       (Synthesis and timing, section 4.7).
       That check has not yet run on a synthesized el_dfa or el_top.
   * - el_disp size
     - ``make synth-unit UNIT=el_disp`` gives 57,034 cells, about a third
       of them in the 256 packet slots, most in the per-slot job counts with
       their add and decrement decoders (Synthesis and timing, section
       4.4). The free-slot queue is replaced by a search of the used bits,
       and the slot count of 256 is not reduced. That run predates the
       range queues, staging registers, byte loads and packet predecessors
       (architecture, section 3.7), which have not been synthesized. The
       least-loaded search now compares 22-bit keys in four levels, and
       the staging registers and the 2,048-bit predecessor array add flops.
   * - el_disp paths between ports
     - ``fc_ctx_valid`` depends on the engines' ``dfa_end_valid`` and
       ``dfa_end`` in the same cycle and arrives 629.4 ps into the cycle,
       and ``dfa_end_ready`` depends on ``dfa_ready`` (``make synth-unit
       UNIT=el_disp``, Synthesis and timing section 4.4). The context valid
       feeds el_fcache's port logic, and the full-block run has not been
       repeated since the pin, unpin and drain changes.
   * - Drop-record port mode
     - The el_fcache unit tests drive el_act's port as plain byte-masked
       writes, because their stub counts writes in the ACT byte, so they do
       not exercise the drop-record rules. ``test-act-record`` covers the
       rules through el_act and el_fcache_ctx, and the top-level tests cover
       them in el_top, where the mode input is tied high.
   * - Replace loads with every image number used
     - A slot has 64 image numbers, and a number is given again only after
       the slot has held no live flow (specification section 6.2). Once all
       64 have been used, a replace load into the slot waits until the
       slot's flows have ended, which one long-lived flow can delay without
       bound. ``test-disp-replace-full`` checks the wait in the unit, and no
       test measures how soon a deployment reaches it.
   * - Scan rate margin on signature text
     - With the 256-rule set in one DFA on text dense with signature
       strings, the unit measures 0.813 bytes per cycle per engine
       (``make test-dfa-wide-text``), 8% above the target; the request slot
       is the limit (architecture, section 3.3.4).
   * - Engine wait at the intake head
     - el_disp keeps the ranges of all engines in one linked store, so a
       range waits only for the ranges ahead of it on its own engine
       (architecture, section 3.7), and ``make test-disp-burst`` checks
       that one flow with 45 ranges of 1,460 bytes no longer holds fifteen
       light flows. An idle engine can still wait for a busy one in three
       cases. The first range of a new connection on a reused flow handle
       waits at the head until its engine's list is empty. A frame that
       opens a packet waits while the tail ranges of all 28 open packets
       are listed. Packets that wait for busy engines can hold all 256
       packet slots. ``make test-top-target2-seeds`` gave 0.913 to 0.921
       bytes per cycle per engine at seeds 1 to 8 at commit ``c9b3ef0``,
       before the store, and ``make test-disp-balance-seeds`` 73 to 83
       percent for the least busy engine at seeds 1 to 24 before it. With
       the store only seed 1 of target 2 has been run on its branch (0.919)
       besides the seeds of CI, and the single-flow burst has no top-level
       test.
   * - Replace drain holds every slot
     - A range of a slot that is being drained for a replace load waits at
       the head of el_disp's intake, and every range of the other slot waits
       behind it until the drain ends and the image is loaded: until the
       ranges of the drained slot queued on any engine have been scanned
       (up to 11 ranges on one engine, 11 x 10,635 cycles at 1,994 bytes in
       four DFAs), their streams have aged out (about 768 cycles) and the
       image has been loaded (at least 8,192 cycles for 256 KiB), about
       126,000 cycles in all. s_axis stops once the buffers fill, and the
       engines run dry. The specification states the stall (section 6.2).
       The proposed fix pushes a range of a draining slot into its engine's
       region with a mark that keeps it out of the slot's busy count and out
       of staging until the slot's image number has changed. It is not built,
       and no test measures the stall.
   * - Done records held across flows
     - A packet waits for the done record of the slot that the binding
       table names as its flow's newest, if that slot is still held and
       its seven stored bits of the flow handle match. A slot that has
       passed to a packet of another flow whose handle matches in those
       bits makes the packet wait for that older packet too (the el_disp
       unit document, section 1.1). The wait delays a verdict but cannot
       form a loop. No test measures how often it happens.
   * - Reassembly store list writes
     - el_rsm writes a segment list record up to four times and keeps the
       slot of a record whose four writes all fail in a table of four stale
       slots, so that its undefined content is never read (interface
       specification, section 10.3). While the four slots are kept, holds
       of every other flow are refused and counted in HOLD_REFUSED, and a
       release, skip or FREE of another flow writes its record until a write
       succeeds. A slot is freed only by a later hold of its own flow while
       that flow holds nothing, so after persistent write errors on four
       records, holding can stay off for other flows until the next
       initialization, and a fifth record whose writes always fail keeps
       its el_rsm engine on that command, with the later commands of its
       flow, and when it is engine 0, the holds of every flow. No block is
       handed out twice in either case
       (``test-rsm-stale``). ERR_STATUS.AXI_WRITE, AXI_ERRORS and the
       AXI_ERROR event report each error.
   * - Reassembly store initialization error at another seed
     - ``test-rsm-initerr`` passes at its committed seed. Run once at
       testbench seed 1001 with the same arguments, the pool ends with all
       400 blocks although the testbench fails the third initialization
       burst, where section 10.3 of the specification ends the pool at 256
       blocks. Whether the error response reached el_rsm_free, and so
       whether the fault lies in the unit or in the testbench's DRAM model,
       has not been found yet.
   * - Reassembly store pool after errors
     - A list record that stays unreadable through four reads leaves the
       blocks it lists out of use, and they leave the pool for good when a
       later hold of a flow that holds nothing writes the record afresh. A
       list record whose four writes fail takes the blocks it may list, and
       the block of a failed hold, out of the pool until the next
       initialization (``test-rsm-listwr``). A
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
       field (the flow-context ownership protocol document, section 5). el_tcp drops a
       FULL record whose flow field holds 1 under either policy and counts
       nothing for it (``make test-tcp-error``). el_fcache passes the cause
       in the flow field and, as section 10.3 of the specification
       requires, fails only the record whose lookup was sent, while the
       next waiting record repeats the lookup
       (``make test-fcache-error_outcome``).
   * - Refused flows
     - A new flow into a full table costs one lookup when the eight seats
       of the kick-out engine are taken, and no request waits behind a
       search (``make test-ftbl-flood``). The seat bound also refuses new
       flows for which a path exists: at the insert rate of
       ``make test-ftbl-kick-fill`` the first refusal comes at 50.6% to
       52.9% of the slots (seeds 1, 7 and 2), where unbounded waiting
       reached 81.9%. A seated insert in a full table can wait about 55,000
       cycles for its answer, holding an operation and a miss entry of
       el_fcache. A path that opens deeper in the tree, or through a victim
       that left the cache clean, is used only when the pair is forgotten,
       up to 4 x 2^18 cycles later. Two refused flows that share a bucket
       serialize their lookups on the bucket lock, which was not measured
       with the seat bound. The claim phase of an insert that waits for the
       engine is not in the Murphi models. At the top level
       ``make test-top-flood`` and ``make test-top-flood-drop`` keep s_axis
       ready through a flood of 512 new flows at one SYN every 8 cycles
       into a full table at FLOWS_LOG2 = 16, and the scoreboard accepts
       fewer TABLE_FULL records than refusals, as section 8.3 of the
       specification allows.
   * - el_fcache setup slack
     - ``make synth-unit UNIT=el_fcache`` at commit ``3c9fce1`` gives
       -18,391.5 ps before placement (-5,697.2 ps at the fast corner) on
       the read address of the off-chip hold timers in ``el_fcache_hold``.
       One gate drives the address bit to 512 register-file macros and
       ``b_word``, 513 loads that synthesis leaves unbuffered, for 16.4 ns
       of the path; the logic ahead of it takes 506 ps. The buffer tree and
       the wires across the 592 timer macros that placement adds were not
       measured. Registering the address once per group of macros would
       shorten the net at the cost of a cycle of the scan
       (Synthesis and timing, section 4).
   * - el_fcache size
     - The request queue keeps 72 entries, one for every request that the
       miss, victim and delete entries can have outstanding, because el_ftbl
       holds fewer than its 66 (64 operations and a queue of two) while the
       kick-out engine or eight lock waits stop its queue. A
       credit check in the issue stage, with the deletes of port operations
       deferred as the delete limit already defers them, would let it
       shrink toward what el_ftbl holds. The 72 entries and the 24 victim
       entries still take 128-deep and 64-deep register-file tiles, so the
       trimming saved cells but no macro.
   * - el_ftbl lock waits
     - The lock waits of el_ftbl change its architecture and have been
       worked through only by the change itself (Design review, section 8),
       not by reviewers outside it. The Murphi message model checks the
       order they keep, but not the claim of the kick-out engine, which it
       does not model.
   * - el_ftbl double faults
     - The block write that clears a failed insert or a failed kick-out
       move is written again when it fails, up to four attempts
       (``make test-ftbl-clear-retry``). When all four fail, a valid entry
       stays whose slot write failed: a stale copy of a moved flow, or an
       entry that refuses its own flow as a fingerprint collision. It is
       exposed until the sweep ages it, within 191 epochs of the age it
       carries (el_ftbl unit document, section 5).
   * - el_ftbl sweep pace
     - The forced sweep pace keeps ages from wrapping only while the sweep
       can step fast enough (an IDLE_TIMEOUT above about 100 million cycles
       for 1M flows at one step per 100 cycles), and an entry left idle for
       more than 256 epochs while SWEEP_RATE is 0 is aged up to one timeout
       late. Unit tests run at FLOWS_LOG2 = 16 only; 20 and 24 are linted.
   * - File size
     - ``el_ftbl.v`` holds about 233 lines of logic (821 with ports, named
       connections of its submodules and comments).
   * - Specification gaps found by the top-level tests
     - The cases in section 6 of the Verification document are not decided by
       the specification; the model takes the reading listed there.
   * - tshark comparison
     - Every top-level trace without conflicting overlaps is compared with
       tshark, except in the tests listed in section 4 of
       the Verification document, whose expected bytes depend on a reset, a
       measurement window, the order taken in a hold race, a forged
       segment, injected errors or a rule change. The comparison applies
       the eight-segment hold limit only where a test names it
       (``test-top-loss``), and only for holds that end with one hold
       timeout after the last data segment.
   * - Hold race resolution
     - The cycle in which the block applies a hold timeout is not seen at
       the ports, so ``test-top-race-edge`` brackets it with gap fillers
       170 cycles apart instead of aiming at one cycle. Its calibration
       flow saw the timeout applied 22,664 cycles after the held frame for a
       timeout of 16,000 cycles (1,000 ticks of 16 cycles), within the bound
       of section 8.7 of the specification, which leaves a window of about
       32,768 cycles in which the timeout may fall.
   * - IPv6 minimum frames
     - The target 1 and target 3 traces cannot make a 64-byte TCP frame
       over IPv6, because the headers alone take 74 bytes, so the small
       frames of IPv6 flows are 75 bytes long (2,847 of the 9,335 small
       frames of the target 3 trace).
   * - Release throughput
     - ``make test-top-reserve-rate`` ends 278,838 cycles after the first
       beat at testbench seed 1 at commit ``5db2ea0``, with s_axis stalled
       in 182,492 of them (327,943 at the current design, section 1),
       against the release bound of 145,254 cycles and
       the limit of 1.25 times the bound, 181,567 cycles (Elster-DPI
       microarchitecture, section 3.8). With two park entries the trace
       took 1,184,099 cycles. el_tcp now parks 28 flows and el_rsm
       re-injects one segment per paced RELEASE, so the releases of parked
       flows interleave. Before el_disp's range queues were merged, seeds 1,
       2 and 3 took 270,814, 275,644 and 291,774 cycles, and a probe run
       found the range port from el_tcp stalled in about 98% of the cycles
       after the gaps were filled while the range at the head of el_disp
       waited for its engine. el_rsm now reads back on three engines
       (about 32 byte scans a cycle with two DFAs by the microarchitecture's
       estimate, section 3.8), so its read-back is no longer the first
       limit, and the trace did not end sooner; no probe has looked for the
       limit since. Seeds 2 and 3 were not measured after the range queues.
   * - Epoch order at the top level
     - el_tcp hands a range to el_disp only after the context writes
       queued ahead of it have been granted (el_tcp unit document, section
       4.1). ``test-tcp-epoch`` holds the context port long enough for a
       drop record to overtake the write, and fails without the wait. No
       top-level test delays the write that long. Without the wait,
       ``test-top-epoch``, ``test-top-synpending`` and ``test-top-retxdrop``
       pass with ``el_fcache_epoch_chk`` bound and silent, so the checker
       has not been seen to fire at the top level.
   * - Verdict wait of a partial retransmission
     - A partial retransmission holds a park entry and a side-lane entry
       until the frames sent ahead of it without a verdict have theirs,
       which is two drains of the scan path. While two such entries divert
       records, a packet that may start a park waits at the el_fcache port
       and holds back the records behind it, so two flows that each send a
       segment and a partial copy of it can hold the port for that long.
       The admission check at the port now also compares the packet's
       sequence number with ``N`` of the delivered context and of the
       history view, two 32-bit subtractions in front of ``fc_ready``.
       el_tcp meets the clock before placement with them (Synthesis and
       timing, section 4).
   * - Retransmission drop state in el_pbuf
     - The retransmission table (2,048 x 7), the drop bits (2,048 x 2) and
       the held frame table (2,048 x 3) of el_pbuf's release dispatch are
       1R1W RAMs that map to 16 register-file macros each at the default
       sizes, because the register-file macro is 128 words deep. Packing
       them into the packet state and flow queue entries of ``el_pbuf_rel``
       would cost no macro, but changes the module whose release order is
       proved, and was not done. No synthesis was run after the change.
   * - Mutants m15 and m48
     - The line of mutant m15 in el_disp.v was removed when the intake was
       rebuilt around per-engine range queues, and that of m48 when the
       queues gave way to the linked range store. ``make mutants-ci``
       reports both rows as gone and does not count them. The draw only
       adds rows, so they stay in the table, and 58 of its 60 rows are
       counted.
   * - Match count per frame
     - el_act counts a frame's matches in a 16-bit field that saturates, and
       adds the field to MATCHES at the verdict, so a frame with more than
       65,535 matches is counted as 65,535. A rule set that matches many
       rules at every offset of a 2,048-byte frame can reach that number.
   * - Off-chip hold timers at the top level
     - ``test-top-holdevict`` and ``test-top-holdevict-sweep`` cover one
       flow whose hold timeout loads it from the table,
       ``test-top-holdmany`` keeps 4,400 holding flows off chip, whose
       timers do not fall due in the test, and ``test-top-holdrate`` and
       ``test-top-holdrate-many`` let 300 and 2,000 off-chip and resident
       timeouts fall due at the rate of holds. No top-level test, and no
       formal proof, covers an off-chip HOLD_TMO of a flow deleted, aged or
       reopened meanwhile, which only the el_fcache unit testbenches drive,
       with a stub el_tcp over a table model and over el_ftbl
       (``test-fcache-hold_table``).
   * - Off-chip timer entries of closed flows
     - An off-chip timer entry is freed when it falls due, when its flow is
       evicted again without held segments, or when a sweep step finds the
       flow on chip holding nothing. The entry of a flow that is closed,
       deleted or aged on chip before a sweep step has seen it hold nothing
       is freed only when it falls due, because closing and deleting ways
       are not swept. The 32,768 entries can run out only if such flows and
       the flows that hold off chip take more than 32,768 entries within one
       HOLD_TIMEOUT. A holding flow evicted then keeps no off-chip timer
       until it returns to the cache. No test reaches it.
   * - Hold store rate
     - el_rsm stores holds and compares on engine 0 alone, about 150 cycles
       each at 60 cycles of DRAM latency, and el_fcache issues no new packet
       while one waits for that engine, so traffic that holds a segment more
       often than about once every 150 cycles is held back at s_axis
       (``test-top-holdrate`` takes its 300 held segments one every 140
       cycles, ``test-top-holdrate-many`` its 2,000 one every 154). No
       target of the requirements is set for that load. The skips of hold
       timeouts run on the other two engines, so the timeouts keep up.
   * - Resident sweep pace under load
     - A pass of the resident sweep takes 16,384 cycles while its steps wait
       to issue for no more than the catch-up credit of 32 cycles at a
       time. A temporary monitor on ``test-top-holdrate-many`` measured most
       passes at 16,384 cycles and the longest at 19,407. A resident hold
       timeout comes out within two passes and one tick of falling due, so
       under such a load it can come out up to about 6,000 cycles past the
       32,768 cycles of specification section 8.7. The top-level tests
       allow 4,024 cycles more for storing the hold and seeing the timeout,
       and none has found a late one.
   * - FIN stored late behind held segments
     - In ``test-top-loss-drop`` a FIN behind held segments is stored in the
       reassembly store thousands of cycles after it arrives, in the design
       before the 64 operations of el_ftbl as well. The cause was not
       looked for.
   * - UNTRACKED under policy 0 in the reference model
     - The reference model counts UNTRACKED for a frame of an unknown flow
       under POLICY.UNTRACKED 0 and UNINSPECTED under policy 1, where the
       register table counts UNTRACKED under policies 1 and 2 only and does
       not count a frame forwarded under policy 1 in UNINSPECTED. Section
       8.3 of the specification says that both policies count UNTRACKED
       after listing three. No top-level test meets the difference, and
       neither the model nor the specification was changed.
   * - RST with payload ahead of ``N``
     - A RST inside ``(N, N + W]`` ends the flow and is forwarded, and its
       payload, which holds no in-order byte, is neither held nor scanned.
       Section 8.4 of the specification says both that such a RST ends the
       flow and that bytes of a RST are tracked like any data, and the
       reference model holds the segment instead. No test sends such a
       segment.
   * - Side-lane admission
     - el_tcp takes a record from el_fcache only while its side lane and
       the records in its three stages leave room (el_tcp unit document,
       section 5.4). It counts every record in the stages, so a record of
       an unrelated flow can wait while the lane holds five or more
       records. No test measured a throughput loss from it.
   * - Stream-table bookkeeping in el_dfa
     - While a LEAVE record waits for the end port, another victim can
       leave the stream table each cycle, and the per-entry count of
       pending LEAVE records is two bits wide with no check that it cannot
       overflow. The scheduler checker bounds the progress of an engine as
       a whole, not of each context.
   * - Not built yet
     - A layout of every unit but el_evq, el_csr, el_fkey and el_prs, a full-block
       synthesis after the el_disp and el_dfa path fixes, and a unit
       synthesis of el_pbuf after its held-frame places, so the timing of
       that change is not known. el_fcache was synthesized with its
       off-chip hold timers, but the figure is dominated by an unbuffered
       net (el_fcache setup slack, above).
       The whole block, about 3.2 million cells, would need 730 to 970 GB in
       the flow and is laid out unit by unit instead (Synthesis and timing,
       section 6.1).
   * - Unit port budgets
     - The port delays of a unit run come from three classes set by the
       logic on the far side of each port, with values taken from measured
       port arrivals of el_disp and the budget of ``el_top``
       (Synthesis and timing, section 3). The arrival at each unit pin of
       the whole-block netlist was not extracted, because el_evq, el_fkey
       and the top module of el_csr are flattened into ``el_top`` there, so
       a port whose far side is slower than its class is not caught by a
       unit run.
   * - Formal proof scope
     - ``make formal`` proves the FIFOs, the two arbiters, the el_evq ring
       and the el_pbuf free list at 4 and 8 cells (Formal Proofs). The
       el_pbuf per-flow release order and block rules are proved unbounded
       with at most 4 packet numbers and 2 flows, so no flow holds more than
       four packets in the proof, and longer queues of one flow are checked
       only in simulation. The proof with 4 flows took 10 minutes and is not
       part of the target. The el_pbuf release bound (a release offered
       within 9 counted cycles of a packet becoming due) is checked formally
       only to 20 cycles from reset with 2 packet numbers, and cycles in
       which the release pipeline takes el_tcp or el_act operations are not
       counted, so a wait behind them (23 cycles in ``test-pbuf-block``) has
       no bound. The exclusive ownership of el_fcache is checked
       by ``make formal`` only to a depth of 24 cycles, on 2 ways per set, 3
       miss entries and 2 victim entries with the context store cut out,
       which reaches installs, refusals and held fills but no eviction,
       take-back, write-back or delete. The ``deep`` task outside ``make
       formal`` passes 28 cycles in 48 minutes, which reaches the first
       delete and the first eviction, and no take-back or write-back is
       known to lie within that depth. ABC ``pdr`` did not finish the check,
       and its properties do not run in the Verilator unit tests
       (Formal Proofs, section 6).
   * - Coverage and sign-off run time
     - ``make coverage`` took 67 minutes with three jobs at commit
       ``c2f0084`` on the shared 8-core machine (Coverage, section 3).
       ``make mutants-ci`` took 15 minutes and ``make formal`` 2.5 in the
       CI run at commit ``c9b3ef0``. The three targets miss the half hour
       that CI aims at, so CI runs ``make mutants-ci`` and ``make formal``
       and leaves ``make coverage`` out.
   * - Test plan cover points
     - ``make coverage`` at commit ``c2f0084`` ran all 247 required tests,
       which passed and contribute, with 99.4% of lines, 98.4% of branches
       and all 152 bins of the test plan hit (Coverage, section 3). It
       fails because 3 of the 23 cover properties are not hit, all in the
       el_pbuf checkers: every cell fresh with the free-list RAM empty at an
       egress beat, the free-list RAM holding every cell, and a flow that has
       used every packet number. No el_pbuf unit test drives the buffer to
       those states. Matches across segments have no bin. The number of
       busy scan engines and victim buffer take-backs are not visible at
       the ports and have no bin.
