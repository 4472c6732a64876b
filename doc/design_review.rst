.. ============================================================================
.. design_review.rst : review findings and the tests that cover them
.. ============================================================================

Design review
=============

1. Findings
-----------

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported the faults they could
show. Each row gives the failing case, its severity, the fix now in the
design and the test or run that covers it. Tests are make targets; a case
that no test covers says so and is listed in the known issues.

The first table covers ordinary operation.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A context switches streams and the end state of the previous job is kept nowhere, so the next job of that stream resumes from an older state.
     - critical
     - Stream-state table written at every job end; start state chosen at issue; contexts never reserved; flow pinned while a stream is resident and until its leave is written back.
     - ``test-disp-affinity``, ``test-dfa-o1``
   * - R2
     - A block read-back overtakes its own unfinished write, so stale bytes are scanned and sent.
     - critical
     - Pending-write table in el_rsm; no client reads an address it has an unacknowledged write to.
     - ``test-rsm-slowb``; assertion in el_rsm_chk and el_axi_chk
   * - R3
     - A retransmission racing the release of held segments is scanned ahead of them.
     - critical
     - A release parks the flow; packets already past the lookup go to the wait list or to el_tcp's side lane.
     - ``test-fcache-park``, ``test-tcp-cases``, ``test-top-reorder``
   * - R4
     - A block verdict arrives while later packets of the flow already hold forward verdicts.
     - major
     - Per-flow blocked bit in el_pbuf; el_act writes the flag before the verdict.
     - ``test-pbuf-block``, ``test-act-verdict``
   * - R5
     - A UDP datagram or a new connection resumes the DFA state of the previous one.
     - major
     - Restart bit on UDP, a new connection, a skipped gap and a new generation.
     - ``test-tcp-directed``, ``test-disp-affinity``

The second table covers limits, errors and mode changes.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R6
     - Two inserts on a nearly full table wait for each other's buckets.
     - critical
     - One kick-out engine; the path is searched before any move; both bucket locks taken in one step.
     - ``test-ftbl-kick-free-victims``, ``test-ftbl-kick-all-cached``; ``test-top-kickout``; ``make model``
   * - R7
     - A hold timeout lands just after the gap filler and skips or frees segments being released.
     - critical
     - Park state; pseudo-packets re-check their condition; blocks freed after their descriptor passed.
     - ``test-tcp-cases``, ``test-top-race``, ``test-top-race-drop``, ``test-top-race-many``, ``test-top-race-edge``, ``test-top-race-edge-drop``
   * - R8
     - RST on a flow with held segments leaks blocks and races a new SYN.
     - critical
     - Closing state pinned until frames left, held segments freed and the delete acknowledged.
     - ``test-fcache-close``, ``test-top-rstsyn``; ``make model``
   * - R9
     - Replace mode overwrites a generation under a running job.
     - critical
     - Generation, image number and epoch on jobs and saved states; drain before the load; replaced streams restart.
     - ``test-csr-regs`` (load refused on overlap), ``test-disp-replace``, ``test-top-replace`` (a replace under a running job with a SYN reuse), ``test-top-reload``
   * - R10
     - A reset in mid-burst pairs old write beats with new addresses, and the rest of a frame is parsed as a new one.
     - critical
     - Interconnect port reset with the block; parser discards to the first tlast; quiesce control.
     - ``test-prs-parse`` (reset discard, reset in traffic), ``test-pbuf-reset``, ``test-rsm-reset``, ``test-top-reset``
   * - R11
     - A forged far-ahead segment with the skip policy moves the expected number past all real data.
     - major
     - Hold window; segments beyond it are dropped.
     - ``test-tcp-directed``, ``test-top-forged``
   * - R12
     - Stream offsets wrap after 4 GiB.
     - minor
     - Offsets reported modulo 2^32.
     - ``test-act-verdict`` (offsets across the wrap), ``test-tcp-random``, ``test-top-wrap``

The third table covers budgets.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R13
     - Two contexts cannot cover the 3 to 4 cycle per-byte loop, so an engine scans 0.5 B/cycle.
     - critical
     - Four contexts per engine; the patch is bypassed into the next lookup.
     - ``test-dfa-perf``
   * - R14
     - Sixteen banks grant 0.64 requests per engine per cycle.
     - critical
     - 64 banks; another context offered after a refusal; requests for one word granted together.
     - ``test-dfa-perf``, ``test-dfa-zeros``
   * - R15
     - One context-store port cannot serve all accesses at one minimum frame per 8 cycles.
     - major
     - Context store banked by set; end states written per stream leave.
     - ``test-fcache-random``
   * - R16
     - One packet-buffer port carries 95% of its cycles at target 1 and 125% with two DFAs.
     - major
     - 16 banks with per-bank arbitration; beats paired into words.
     - ``test-pbuf-fast``
   * - R17
     - Loading every expired flow to delete it fills the read channel; 1M flows cannot fit 1M slots.
     - critical
     - Table of twice the flow capacity; aging deletes by one signature write.
     - ``test-ftbl-sweep``

2. Second review
----------------

A second reading of the plan found the cases below. Each is settled in the
specification and in the design.

The table gives the outcome for each case.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - A frame dropped by a rule reaches the host when TCP retransmits it, because the copy is a full retransmission and is forwarded unscanned. Same after an overlap-conflict drop.
     - critical
     - Fixed. The first dropped sequence number is kept per direction (el_tcp for its own drops, el_act for rule drops) and a retransmission at or after it is dropped (interface 8.4). A drop record never clears the action bits of the other direction (el_act unit document, section 4). The order of two drops in one direction is case U1.
     - ``test-tcp-cases``, ``test-act-verdict``, ``test-top-ruledrop``
   * - S2
     - A segment that runs past a held segment sends its tail unscanned and stalls the flow.
     - critical
     - Fixed. A frame may carry several scan ranges, scanned in stream order between the held bytes; its verdict follows its last range.
     - ``test-tcp-cases``, ``test-disp-affinity``, ``test-top-inorder-conflict``
   * - S3
     - A job starts from the live set of a context that did not run the stream's latest job, or on an engine that never saw the stream's latest state.
     - critical
     - Fixed. The live set is used only for the stream's latest job; a flow's jobs always go to one engine; a stream stays resident until its leave is taken, and leaves patch jobs still waiting.
     - ``test-disp-affinity``, ``test-dfa-o1``
   * - S4
     - Packets waiting on parked flows fill the packet buffer and the re-injection finds no cell.
     - critical
     - Fixed. Ingress starts a frame only with 96 free cells and re-injection with 32, so re-injection always finds cells.
     - ``test-pbuf-full`` (buffer filled by an egress stall); at the top level ``test-top-reserve`` (forty flows holding eight 1,500-byte segments each)
   * - S5
     - After a hold timeout skips a gap, the missing bytes are later forwarded unscanned.
     - major
     - Fixed. The skip records the first skipped byte as dropped, so its retransmission is dropped (interface 8.7).
     - ``test-tcp-cases``, ``test-top-forged``
   * - S6
     - Engines in the start state collide on the start state's banks.
     - major
     - Fixed. Requests for one word in one cycle are all granted with the data shared; the compiler spreads the start state's successors over banks and rotates the start bank per DFA and generation slot.
     - ``test-dfa-zeros``, ``test-rulec``

3. Scan path review
-------------------

The scan path was changed so that the 256-signature rule set meets the
second target: states store their predecessor or start-relative list, each
context has start flags beside its set, and each engine has a root store of
the start rows. A reviewer who had no part in the change read the
requirements, the scanning budget of the microarchitecture (section 3.3)
and the change, and worked cases through them. The findings and their fixes
are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T1
     - A replace load overwrites the slot of a live flow whose stream is resident in an engine; the next job starts from the live set or a saved state of the old image, and the set mixes entries of two images.
     - major
     - Fixed. A slot stays busy while any of its streams is resident, so a load waits until every old state is written back. The tag byte of saved states holds the slot's image number, and a state of another number is not used. A number is given again only after the slot has held no live flow, so a flow idle through any number of replaces restarts; a replace waits while all 64 numbers are used.
     - ``test-disp-replace``, ``test-disp-replace-idle``, ``test-disp-replace-full``, ``test-top-reload``
   * - T2
     - The image format section still described reserved header bits, predecessor-only pairs and a root-set load on resume, so a model written from it applies a ROOT entry's pairs to a deep predecessor's set.
     - major
     - Fixed. The section describes the ROOT and full flags, both lists and their choice, the one-cycle return to the start row and the root store loaded by the rule load.
     - ``test-rulec`` (structure check from every predecessor)
   * - T3
     - The budget used reads per byte on random bytes and claimed a 7% margin; on text with signature strings the request slot is full and the 1-DFA figure was 0.758.
     - major
     - Fixed. The budget counts request slots per byte on signature text; states whose list covers every character are stored as full records of 9 words instead of 17, which gives 0.813.
     - ``test-dfa-wide-text``, ``test-dfa-wide4-text``
   * - T4
     - Waiting contexts take the root store read from the stage-A context, which then waits in turn.
     - minor
     - Kept, because serving the stage-A context first can starve a waiting context. The cost is stated: 134 waits in 320,000 engine cycles on signature text.
     - ``test-dfa-wide-text`` (counter printed)
   * - T5
     - The plan gave no area for the root stores and did not show why each engine needs its own.
     - minor
     - Fixed. Section 3.3.5 gives the areas and the read rate that rules out sharing.
     - review of the microarchitecture, section 3.3.5

4. Dispatcher intake review
---------------------------

el_disp was changed so that a range is bound to its engine at the head of
the intake and pushed into a region of eight ranges of that engine, engine
load counts the bytes bound and not yet scanned, and the done records of one
flow leave in order. The change was reviewed against the requirements, the
dispatch budget of the microarchitecture (section 3.7), the el_disp unit
section and sections 6, 7 and 9 of the specification. The cases use the
256-rule set in four DFAs at 0.75 bytes a cycle per engine, so a
1,460-byte range takes 7,800 engine cycles, and 50 Gb/s brings one
1,460-byte segment every 148 cycles.

The cases worked through the plan are listed in the following table. A row
whose fix reads "none needed" is a case that the plan handles. The other
rows give what was built, or state that the fix is not built and where the
case is listed.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - D1
     - One flow sends a 64 KiB window as 45 segments of 1,460 bytes back to back while fifteen light flows send 64-byte frames bound to other engines. Its engine holds 11 ranges (four jobs running, four in the window, one range staged and eight in the region) and finishes one every 7,800 cycles. The 12th range reaches the head at about cycle 1,630 and waits there, and the 45th is pushed only about 34 x 7,800 = 265,200 cycles after the burst began. Every light range behind the burst waits about 258,500 cycles, s_axis stops, and fifteen engines stay idle while their work is offered and the packet buffer still has 872 free cells above its 96-cell reserve (the burst takes 1,080 of the 2,048). The engines average about 0.05 bytes a cycle over that time against the 0.75 of the target. The wait table gives 7,800 cycles behind a full region, which holds only for the range at the head.
     - major
     - Fixed. The ranges of all engines sit in one linked store of one entry per packet slot and one per open packet, with a list per engine, so a range waits only for the ranges ahead of it on its own engine (microarchitecture, section 3.7). Each slot also keeps seven bits of its flow handle, so a light flow no longer waits on a slot that the heavy flow has reused.
     - ``test-disp-burst`` (15 light flows of 300 bytes and 45 ranges of 1,460 bytes in four DFAs: 750,000 of the 748,800 light bytes offered in the window are scanned, where the regions scanned 6,000 and the store without the flow bits 561,000)
   * - D2
     - The wait budget takes 1,460 bytes as the longest range, but frames up to 2,048 bytes are tracked (specification, section 7.1), whose payload reaches 1,994 bytes over IPv4 and TCP without options. Such a range takes 4 x 1,994 / 0.75 = 10,635 cycles, so a range waits up to 10,635 cycles at the head behind a full region and up to 8 x 10,635 = 85,080 cycles in its region or for the binding of a new connection, against the 7,800 and 62,400 of the table.
     - minor
     - Built in the documents: the wait table of the microarchitecture, section 3.7, gives 10,635 cycles at the head behind a full region and 85,080 cycles in a region and for the binding of a new connection, and the known issues use 10,635. The 18-bit engine load already allows ranges of 4,095 bytes.
     - review of the microarchitecture, section 3.7
   * - D3
     - After a rule swap, all flows end up bound to one engine. A flow of the replaced generation holds nothing once the drain has ended, so each first range after the load picks the engine with the least load.
     - none
     - None needed. Equal loads are spread by the start that advances every cycle, and every pick adds ``n L`` to its engine, so even if the add lands only at the push, no more than the three picks in the binding pipeline can see the same engine as least loaded. Flows of the other slot keep their own engines.
     - ``test-disp-balance`` covers the pick, and no test checks the spread right after a drain
   * - D4
     - A replace drain of slot 0 starts while ranges of slot 0 are queued in regions and staging registers.
     - none
     - None needed. Jobs count from the push, so the slot stays busy until those ranges have been scanned with the old image and their streams have left with states saved under the old image number. The number changes before the first range released by the drain is bound, and that range ignores the older states.
     - ``test-disp-replace``, ``test-top-replace``
   * - D5
     - Slot 0 is replaced while flows of slot 1 carry traffic. The first range of slot 0 to reach the head waits there for the whole drain: until every range of slot 0 queued on any engine has been scanned (up to 11 x 7,800 = 85,800 cycles on one engine), its streams have aged out (768 cycles) and the image has been loaded (at least 8,192 cycles for a 256 KiB image). Every range of slot 1 behind it waits up to about 95,000 cycles, s_axis stops and the engines run dry. Section 6.2 of the specification and the known issues mention only the ranges of the drained slot.
     - minor
     - Not built. The stall of both slots is stated in section 6.2 of the specification and listed in the known issues, section 3 ("Replace drain holds every slot"), at about 126,000 cycles with 1,994-byte ranges (11 x 10,635 cycles of queued ranges, 768 for the streams to age out and 8,192 for the load). The marked push proposed here is named there as the fix.
     - no test measures the stall
   * - D6
     - Flow F shares engine A with busy flows, and its reverse direction is idle. F sends ``[100,400)`` while ``[200,300)`` is held. The compare answer sends the head range ``[100,200)`` without ``last`` to A, and the plain RELEASE follows. An open packet is no hold, so once the head's jobs have ended and F's streams have left (evicted by the other flows' streams, or after 768 idle cycles), F holds nothing. The re-injected ``[200,300)``, or the tail alone after a VOID answer, is then bound to the least-loaded engine B, and the tail ``[300,400)`` goes to B as well. Its four job ends name engine A through the packet slot. A loses 400 bytes of load that it never had and wraps when nearly idle, after which it is never picked, and B keeps 400 bytes for good. The job ends also add F's streams to A's mirror and pin F, and no leave from A ever removes them, so F stays pinned and bound and its generation slot stays busy. The next load into that slot then waits forever, and in replace mode the drain never ends and the intake stops.
     - critical
     - None needed in the RTL. The design as built already writes the engine into the packet slot at every push of a range with jobs, the tail's included, so the tail's job ends name the tail's engine. The tail adds the first range's length once per DFA to its own engine and each of its job ends subtracts that length from the same engine. A range without jobs adds nothing. The el_disp unit section, section 1, states the rule and why no running job is renamed, and ``el_disp_chk`` now asserts that every job end names an engine holding a job of its slot, that no job end subtracts more than its engine's load, and that every load is zero while the unit is idle.
     - ``test-disp-split-idle`` drives the flow's hold count to zero between head and tail (23 of 24 tails move at seed 7). A copy that writes the slot's engine only at the first range, as this row assumed, passes ``test-disp-affinity`` and fails ``test-disp-split-idle`` on the job-end assertion.
   * - D7
     - Packets of the two directions of one flow, and a split packet followed by its re-injected segments, send their done records.
     - none
     - None needed. Both directions share one flow handle, so the newest slot of the binding table chains them in the order in which they reach the head, which is the acceptance order of flow tracking (specification, section 7.4). A re-injected segment waits for the done record of the split packet before it, whose tail depends only on that segment's range and never on its done record, so no loop forms.
     - ``test-disp-affinity`` (a copy whose done records ignore the predecessor fails it)
   * - D8
     - A flow's engine changes while ranges of the flow are queued.
     - none
     - None needed. The tail of a split packet is the one range that can go to another engine once its flow holds nothing, and D6 gives how its slot follows it. A range adds its jobs to the hold count at the head, so a flow with a range queued, staged or running cannot be bound elsewhere, and the first range of a new connection waits until the region of the old engine is empty and its staged range has its states.
     - ``test-disp-affinity``, ``test-disp-epochs``
   * - D9
     - A reset in mid-traffic. Region pointers, loads, predecessors and staging valid bits are flops under reset. The binding table is a register file whose rows (hold count, engine, newest slot and hold bit) are read before they are written, and the plan does not say that it is cleared. A stale row would keep a reused flow handle bound with a hold count that never returns to zero, and could make its first packet wait for a slot that no packet holds. Section 5.1 of the specification forbids relying on RAM content after reset.
     - minor
     - None needed in the RTL. The design as built clears the table one row a cycle for 128 cycles after reset and requests no binding before the last row is written. The el_disp unit section, section 1.2, now states it.
     - ``test-disp-reset`` resets after 300 jobs while 23 flows hold an engine and reuses their handles, and every unit test checks each flow's hold count against its resident streams at the end. A copy without the clear fails it on those checks.
   * - D10
     - The staging registers grow to 16 x 171 = 2,736 bits of flops, above the 2 Kbit limit. Section 2 of the microarchitecture still states that el_disp keeps no flop array above 2 Kbit and lists none. The other additions stay within the limit: packet predecessors 2,048 bits, region pointers 160 and engine loads 288. In all, the change adds about 1,200 bits of flops (3,296 added, about 2,100 removed) and seven register-file macros.
     - minor
     - Built in the documents: the staging registers (16 x 172 bits as built: 99-bit range, four 16-bit states, 4 valid bits, 2-bit DFA index and 3-bit state) are listed in the flop-array table of the microarchitecture, section 2, with that reason, and section 2 no longer states that el_disp keeps no such array.
     - review of the microarchitecture, sections 2 and 3.7
   * - D11
     - The hold count of a flow reaches at most 58, which fits in six bits, yet the plan widens it to seven bits. Its 400-bit binding rows (25 bits a flow) match six-bit counts, while seven-bit counts give 416-bit rows.
     - minor
     - Kept at seven bits while the regions bounded a flow's ranges, since the count reaches 62, not 58, because the range being bound at the head adds its four jobs too. With the linked store a flow can hold up to 1,166 jobs and streams, so the count now takes 11 bits, a flow's entry 29 bits and a row of 16 flows 464 bits in eight tiles (microarchitecture, section 3.7.1).
     - review of the microarchitecture, section 3.7.1, and every el_disp unit test checks each flow's hold count against its resident streams at the end

5. Load cases
-------------

The two cases below were not found by reading the plan. They come from
top-level load tests, which check the rate at which the block drains a
burst of releases and refuses new flows. The release case is still open
and listed in the known issues.

The table gives each case and its tests.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R18
     - Forty flows each hold eight 1,500-byte segments, their gaps are filled close together and line-rate traffic follows. The held segments are released for two flows at a time at about one engine's pace, so the trace takes 8.15 times its scan time and s_axis is stalled in 91% of its cycles.
     - major
     - Partly fixed. el_tcp parks 28 flows and each plain RELEASE re-injects one segment, so the releases of many flows interleave (microarchitecture, section 3.8). The trace now ends at 2.11 times its scan bound (1.91 times before the linked range store of el_disp), still above the 1.25 times required, and el_rsm's read-back is the next limit. Listed in the known issues.
     - ``test-top-reserve`` (order, content and counters), ``test-top-reserve-rate`` (bound)
   * - R19
     - New flows arrive at one 64-byte SYN every 8 cycles into a full table beside established flows. Each refusal searches for about 2,400 cycles, one at a time, so the refusals back up into s_axis and the established flows' frames wait with them.
     - major
     - Fixed. The kick-out engine has eight seats, a new flow that finds them taken is refused at once, waiting inserts hold no bucket the head respects, and a search gives way to the head (specification, section 8.3). s_axis tready stays high through the flood under both policies.
     - ``test-top-flood``, ``test-top-flood-drop``

6. Unscanned-byte cases
-----------------------

The cases below were found by top-level tests and by reading the units
while the paths by which a byte could leave unscanned, or a frame could
leave behind a block, were closed. They were not found by reading the plan.
The release of many held flows and a flood of new flows into a full table
are cases R18 and R19 of section 5.

The table gives each case, what was built and the tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - U1
     - el_tcp records a drop of its own (an overlap conflict, or a hold timeout under POLICY.HOLD_DROP) at a later byte of a direction before the rule-drop verdict of an earlier frame of that direction lands in the context. The direction kept the first mark recorded, the later one, so a retransmission of the rule-dropped bytes was forwarded unscanned.
     - critical
     - Fixed. The context keeps the earliest mark of each direction whatever order the drops arrive in, compared between the bank read and write (el_act unit document, section 4). An own mark whose write is still on its way while the rule drop of a later frame has landed is compared with that drop in el_tcp's merge stage, and the earlier mark is taken (el_tcp unit document, section 4).
     - ``test-act-record``, ``test-tcp-marks``, ``test-top-dropmark``, ``test-top-dropmark-hold``
   * - U2
     - Data over a held FIN. Future segments over or beyond the FIN were held and sent at the release, and in-order segments over it were scanned and forwarded, without an EVASION count. Bytes after the end of the stream reached the host, and a FIN held without payload never left.
     - major
     - Fixed. A payload byte at or beyond a held FIN of its direction is a conflict, and its segment is dropped with the EVASION event under both values of POLICY.EVASION_FWD (specification, section 8.5).
     - ``test-rsm-findata``, ``test-tcp-findata``, ``test-top-findata``, ``test-top-findata-fwd``
   * - U3
     - Under POLICY.EVASION_FWD a conflicting future segment that reaches past two held segments kept only its bytes up to the second one. Its later bytes were never scanned or sent, ``N`` stopped there, and the flow's next data and FIN were held until the hold timeout.
     - major
     - Fixed. A conflicting segment is held only when the bytes it keeps form one range. One that reaches past a later held segment writes the EVASION event and is refused as HOLD_REFUSED (specification, section 8.5), and el_rsm_chk asserts that no kept conflicting segment reaches past a later held one.
     - ``test-rsm-split``, ``test-top-keepfwd``
   * - U4
     - A frame classified before a block reaches the context enters el_pbuf's flow queue after the block frame has left the queue empty. The queue's block bit was cleared with the empty queue, so a forward verdict sent the frame. Frames right behind a block frame were scanned and reported, and on a flow blocked by a short frame the frames after the burst were forwarded.
     - critical
     - Fixed. el_pbuf keeps the block bit of a flow handle past an empty queue until a flow end, a new connection or a handle fill (el_pbuf unit document, section 3.1), and el_act keeps a block entry per flow handle and counts MATCHES at the verdict (el_act unit document, sections 4 and 7).
     - ``test-pbuf-late`` (fails with the kept bit ignored), ``test-top-blockburst``, ``test-top-blockqueue``
   * - U5
     - A SYN of a new connection arrives on a blocked flow, or while the block verdict of the old connection is still pending and the SYN waits in el_pbuf behind the block frame. The block held for the new connection too, so the SYN's retransmission, the handshake, the data and the FINs of the new connection were dropped as DROP_BLOCKED.
     - major
     - Fixed. The SYN is dropped as DROP_BLOCKED and starts a new connection that is not blocked, and the block's drop record is discarded for its old epoch (specification, sections 7.2 and 12). A SYN classified while the block verdict is still pending carries the START bit, and el_act drops it as blocked, without a match event or MATCHES, and marks its bytes dropped (el_act unit document, section 7).
     - ``test-top-synblock``, ``test-top-epoch``, ``test-act-verdict`` (START directed case), ``test-top-synpending``
   * - U6
     - The block write that clears a failed flow-table insert or a failed kick-out move fails as well. A valid entry stays whose slot write failed: a stale copy of a moved flow, or an entry that refuses its own flow as a fingerprint collision.
     - major
     - Partly fixed. The clearing write is tried again, up to four attempts. After four failures the entry stays until the sweep ages it, within 191 epochs of its age (el_ftbl unit document, section 5), and the case is listed in the known issues ("el_ftbl double faults").
     - ``test-ftbl-clear-retry``
   * - U7
     - A SYN starts a new connection while el_tcp's context write of the new epoch waits in its queue, behind an operation or a busy bank, and the SYN's payload, or the next frame of the new connection, is scanned and dropped at once. The drop record reaches the bank ahead of the write, is discarded for the old epoch there, and a retransmission of the dropped bytes is forwarded unscanned. The range queue waited only for the frame's packet-buffer record.
     - critical
     - Fixed. A range leaves el_tcp only after every context write queued at or before its record has been granted on el_fcache's context port, and a grant puts the write in the bank ahead of every later access (el_tcp unit document, section 4.1). el_tcp_chk asserts the order at the port, and el_fcache_epoch_chk asserts that no drop record finds the epoch before its own in the bank.
     - ``test-tcp-epoch`` (both records discarded and both retransmissions forwarded without the wait), ``test-top-epoch``, ``test-top-synpending``, ``test-top-retxdrop``

7. Faults found at the ports
----------------------------

The cases below were found by driving legal input at the ports of el_top at
FLOWS_LOG2 = 16 and 20 and comparing the outcome with the specification.
Each row names the unit test that fails without the fix and the top-level
test that reproduces the input at the ports.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P1
     - Three or four DFAs per flow and many flows on one engine. The window, the job on the port and three contexts pin all eight stream-table entries, the lowest done context waits for a victim that cannot appear, and the other done contexts, whose streams are in the table, are never tried. The engine stops for good and s_axis with it.
     - critical
     - Fixed. Every done context with its own entry or a free one may finish, picked round robin, and a victim leaves for any done context without an entry (el_dfa unit document). el_dfa_chk asserts progress of a done context or a waiting job.
     - ``test-dfa-pinned``, ``test-dfa-pinned1``, ``test-top-dfa3-roundrobin``, ``test-top-dfa3-mix``
   * - P2
     - Records of a flow that el_fcache delivered before it took the flow's PARK reach el_tcp after it and are diverted into the side lane of eight entries without bound. With the lane full the dispatch stage waits, and the el_rsm record that would end the park cannot enter.
     - critical
     - Fixed. el_tcp takes a record from el_fcache only while the lane and the records in its three stages leave room for it, so a diverted record always finds a lane entry and the re-injection port always drains (el_tcp unit document, section 5.4). el_tcp_chk asserts the bound.
     - ``test-tcp-sidelane``, ``test-top-sidelane-a``, ``test-top-sidelane-b``, ``test-top-sidelane-c``
   * - P3
     - An in-order segment covers two or more held segments. The paced release re-injects only the lowest, the tail of the compared frame then moves ``N`` past the others, and their re-injected copies are dropped as covered without a count.
     - critical
     - Fixed. The tail waits until the release chain has passed every held segment that starts before its end, and the bytes between held segments are scanned from the compared frame (el_tcp unit document).
     - ``test-tcp-covered``, ``test-top-covered``
   * - P4
     - A RST at ``N`` with payload is forwarded and ends the flow without a scan range, so its bytes leave unscanned.
     - critical
     - Fixed. The in-order bytes of a RST are scanned, the frame takes the rules' verdict, and the flow is closed in the same record.
     - ``test-tcp-rstdata``, ``test-top-rstdata``
   * - P5
     - The last-seen time is refreshed only for TCP segments of unblocked flows, so UDP flows and blocked flows are aged out while they send, and a blocked flow's later frames are forwarded after it is created again.
     - major
     - Fixed. Every packet record of a tracked flow refreshes the last-seen time.
     - ``test-tcp-aging``, ``test-top-active-block``
   * - P6
     - An IPv6 frame with a routing header that has segments left is checked and keyed with the header's destination, so its transport checksum fails and the two directions of the flow would not meet.
     - major
     - Fixed. The parser takes the final destination from the last type 2 or type 4 routing header with segments left for both the pseudo-header and the key, and other types with segments left are malformed (specification, section 7.1).
     - ``test-prs-route``, ``test-top-ipv6-route``
   * - P7
     - Hold timeouts are found only by the resident sweep, which steps every SWEEP_RATE cycles, so a timeout is late by up to two passes and never comes at SWEEP_RATE 0.
     - major
     - Fixed. The resident sweep steps at a fixed pace whatever SWEEP_RATE is, and the specification states the bound (section 8.7). Idle timeouts still follow SWEEP_RATE.
     - ``test-fcache-hold_rate0``, ``test-fcache-hold_rate256``, ``test-top-hold-sweep0``, ``test-top-hold-sweep256``
   * - P8
     - The aging sweeps keep issuing reads and timer records after CTRL.QUIESCE, so STATUS.IDLE is 1 only between sweep steps.
     - minor
     - Fixed. Both sweeps start no new step while ingress is closed, finish the step in flight, and resume where they stopped (specification, section 5.3).
     - ``test-fcache-quiesce``, ``test-ftbl-quiesce``, ``test-top-quiesce-sweep1``, ``test-top-quiesce-sweep256``
   * - P9
     - One cache miss per minimum frame at 60 cycles of DRAM latency, every miss evicting a dirty context. The miss entries are held far beyond the two dependent reads of the budget, and s_axis is held back.
     - major
     - Fixed. A write-back writes its own signature entry under a byte strobe and no longer reads the block, write bursts leave back to back, and the answer builder takes one answer every 2 cycles. An insert writes only the key half of its slot and a NEW fill installs dirty, so a new flow costs 6 write beats and the write channel is 74% busy. el_ftbl has 64 operations, and a request whose bucket an earlier operation holds waits in a lock wait while the requests behind it pass (section 8), so the miss entries stay at 23 or fewer and s_axis is not held back.
     - ``test-fcache-line_table``, ``test-fcache-line_table_ready``, ``test-fcache-unwritten_new``, ``test-ftbl-writeback-retry``, ``test-ftbl-lock-wait``, ``test-top-missrate``, ``test-top-missrate-seeds``
   * - P10
     - The rule DMA accepts a header whose action count does not match its rule count, and every rule word lands one word off.
     - major
     - Fixed. The rule count must be 1 to 4,096 and the action count exactly ceil(rules / 64), or the load ends with RULE_STATUS.ERROR.
     - ``test-csr-header``, ``test-top-rulecount``
   * - P11
     - A frame beyond the window, or a RST far ahead, right behind a block frame whose verdict is pending is dropped as OUT_OF_WINDOW, where every later frame of a blocked flow counts DROP_BLOCKED.
     - minor
     - Fixed. el_tcp hands OUT_OF_WINDOW and RETRANS frames to el_pbuf with a forward verdict and a code, and el_pbuf drops them as DROP_BLOCKED behind a block and otherwise counts their own counter (el_pbuf unit document).
     - ``test-pbuf-block``, ``test-pbuf-late``, ``test-top-blockwindow``
   * - P12
     - A partial retransmission that flow tracking classifies before the drop verdict of the frame it repeats has its new bytes scanned before el_pbuf drops it.
     - minor
     - Fixed. Flow tracking parks the flow of a partial retransmission and holds the record in the side lane until every frame sent ahead of it without a verdict has its el_act verdict, counted in two phases over packet ids, and classifies it again against the rule drops seen on el_act's context port (el_tcp unit document, section 5.7).
     - ``test-tcp-retxwait``, ``test-top-retxdrop-partial``, ``test-top-retxdrop-partial-mix``, ``-many``, ``-held``, ``-chain``, ``-end``, ``-synless``
   * - P13
     - The reset port has no input delay in any constraint, and recovery and removal checks are off, so the release of the reset is timed in no run.
     - major
     - Fixed. rst_n has minimum and maximum input delays in every unit and whole-block constraint, and recovery and removal are checked after placement (Synthesis and timing).
     - ``make pnr UNIT=el_evq``
   * - P14
     - ``make pnr`` passes a layout with negative hold slack, router violations or unrouted nets.
     - major
     - Fixed. The report step fails on negative setup or hold slack at either corner, on any router violation, on any unrouted net and on any figure it cannot read.
     - ``make pnr UNIT=el_evq``
   * - P15
     - el_pbuf's release checker holds while the release engine sits busy with a due packet for ever, so a stalled release is caught only by a test's time limit.
     - minor
     - Fixed. el_pbuf_rel_chk asserts a release within 9 counted cycles of a due packet, derived from the release path, and a bounded proof checks it to depth 20 (Formal Proofs).
     - ``test-pbuf-random``, ``test-pbuf-block``, ``make formal`` (``el_pbuf_rel`` progress task)
   * - P16
     - An IPv4 frame with protocol 0, 43 or 60 is walked as if it carried IPv6 extension headers, so a frame whose payload looks like an extension header and a TCP or UDP header could be tracked, where every IPv4 protocol but 6 and 17 is uninspected.
     - minor
     - Fixed. The extension-header walk runs only for IPv6 frames.
     - ``test-prs-v4-ext``
   * - P17
     - A TCP flow holds a segment and is evicted from the flow cache by a stream of new flows, and sends nothing more. Its hold timer was kept per cache entry only, so no hold timeout comes at SWEEP_RATE 0 or 256, and the held frame never leaves.
     - major
     - Fixed. An eviction of a way that holds segments writes an off-chip hold timer with the slot, direction, lowest held sequence and start time, one entry per flow among 32,768. A due timer sends a hold load to el_ftbl, which reads the slot and sends the flow to el_fcache as a HOLD_TMO lookup that fills the flow like any miss. Every way stays a victim candidate (el_fcache unit document, section 9.2).
     - ``test-fcache-hold_evict_rate0``, ``-hold_evict_rate256``, ``-hold_evict_return``, ``-hold_evict_many``, ``test-ftbl-hold-load``, ``test-top-holdevict``, ``test-top-holdevict-sweep``, ``test-top-holdrate``, ``test-top-holdrate-many``
   * - P18
     - A block frame whose verdict waits for its scan is followed by a held segment and a conflicting overlap, or by a copy of the held segment. The later frames count EVASION or HOLD_REFUSED, where a frame behind a block counts DROP_BLOCKED alone.
     - minor
     - Fixed. el_tcp hands a dropped conflict to el_pbuf with a forward verdict and a drop code, and el_pbuf counts EVASION at the release, or DROP_BLOCKED behind a block. A frame sent to el_rsm keeps its place in its flow's queue from that moment, and its refusal answers the place, so a refusal that returns after a later block frame is counted by its own counter (el_pbuf unit document, section 3.4). A conflicting segment kept under EVASION_FWD is marked in el_rsm's free of its frame and counts EVASION where its place leaves the flow queue, unless the place is behind a block, whatever then happens to the held segment.
     - ``test-tcp-refused``, ``-evfwd``, ``-findata``, ``-ninth``, ``-arrival``, ``test-rsm-full``, ``-random``, ``-keep``, ``test-pbuf-block``, ``test-pbuf-late``, ``test-pbuf-order``, ``test-top-blockevasion``, ``test-top-blockrefused``, ``test-top-blockorder-repeat``, ``-conflict``, ``-ninth``, ``-evfwd``, ``test-top-keptrst``, ``test-top-keptdrop``
   * - P19
     - 4,400 TCP flows each hold one segment behind a gap, followed by new UDP flows. With 2,047 off-chip timers in use no way that holds segments may be evicted, the cache fills with holding flows, every miss entry waits for a fill and s_axis stops until a hold timeout falls due.
     - major
     - Fixed. The off-chip timer table has 32,768 entries of slot and timer, one per flow: its index travels in spare context bits of the flow's table copy and is kept per way while the flow is cached. A due entry is loaded through el_ftbl by its slot, and every way is a victim candidate again (el_fcache unit document, section 9.2).
     - ``test-fcache-hold_evict_many``, ``test-ftbl-hold-load``, ``test-top-holdevict``, ``test-top-holdevict-sweep``, ``test-top-holdmany``
   * - P20
     - 32,768 flows are evicted while they hold segments, and their hold timers fall due. The off-chip scan reads one entry per cycle and gives way to every eviction, so a pass over 32,768 entries takes 32,768 cycles or more, and with the start of the resident timer up to one sweep pass late a timeout comes up to 65,536 cycles and one tick after it falls due, past the bound of 32,768 cycles and one tick.
     - major
     - Fixed. The off-chip timers are kept eight to a word in eight lane RAMs, so a scan pass reads at most 4,096 words and takes at most 12,288 cycles while evictions and sweep steps take four cycles in six (el_fcache unit document, section 9.2).
     - ``test-fcache-hold_full``, ``test-top-holdevict``, ``test-top-holdevict-sweep``
   * - P21
     - A flow is evicted while it holds a segment, returns to the cache, ends its hold there and stays. Its off-chip timer entry is kept until it falls due, so enough such flows take all 32,768 entries, and a holding flow evicted then keeps no off-chip timer.
     - major
     - Fixed for flows that stay on chip. A resident sweep step reads the way's timer index and frees the flow's own entry when the way holds nothing. An entry of a flow closed, deleted or aged before a sweep step sees it is freed when it falls due (Known issues).
     - ``test-fcache-hold_evict_end``
   * - P22
     - A new flow's first write-back fails four times, and so does the clear of its entry. The entry stays over a context half that holds an earlier flow's data, and the next lookup answers HIT with it.
     - critical
     - Fixed. Bit 57 of the signature entry says that the context half was written for the flow: an insert writes it clear, and a write-back's entry write sets it. A lookup that meets the bit clear answers NEW in place with a zero context and the lost marks, and a failed write-back writes the entry with the bit clear instead of clearing it. A write-back whose writes leave the bit set over such data, or leave an earlier entry, keeps its slot in a lost-slot table of eight, which answers the flow as lost (el_ftbl unit document, section 3.4).
     - ``test-ftbl-writeback-lost``, ``test-ftbl-writeback-retry``, ``test-ftbl-writeback-patterns``, ``test-ftbl-lost-table``, ``make model``, ``test-top-wbfail-reuse``, ``test-top-wbentry-reuse``
   * - P23
     - A flow is taken back from the victim buffer while its write-back fails four times, and the table clears its entry. A later insert into the bucket takes the slot, and two flows own it.
     - critical
     - Fixed. A failed write-back keeps the flow's entry and slot, and the take-back installs dirty, so its next eviction writes the context again. Both models check the rules.
     - ``test-ftbl-writeback-takeback``, ``make model``, ``test-top-wbfail-reuse``
   * - P24
     - A flow with held segments is removed by failed write-backs, and its blocks never return to the pool, so holds of other flows are refused.
     - major
     - Fixed. A lost flow whose entry says that it holds segments is loaded through the age port, and el_tcp frees both directions of its segment list when it meets the lost marks, then closes it. When every entry write fails as well, the held bit and generation slot of the write-back are kept in the lost-slot table, which loads and answers the flow in the same way.
     - ``test-ftbl-writeback-lost``, ``test-ftbl-writeback-patterns``, ``test-tcp-lostctx``, ``test-rsm-tcp-lost``, ``test-top-wbfail-blocks``, ``test-top-wbentry-blocks``

8. Flow table lock wait review
------------------------------

el_ftbl was changed so that a request whose buckets are held by earlier
operations is accepted into one of 64 operations and waits there, in one of
eight lock waits, until those operations have released their locks, while
the requests behind it are taken (el_ftbl unit document, section 3.3). The
cases in the following table were worked through the change against the
flow protocol (section 3), the kick-out claim and give-way rules and the
message model when it was made. No reviewer outside the change has checked
it yet (known issues).

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L1
     - A request waits for a lookup that later turns into an insert waiting for the kick-out engine. The insert claims its buckets, the claim waits for the waiting request's lock, and the request waits for the insert.
     - critical
     - Fixed. A lock wait drops an operation from its set when it enters the kick-out wait, as the head's compare leaves such an insert out, and a head that meets the claiming insert, the insert being searched for or the search tree stays in the queue, so no lock wait waits for the engine.
     - ``test-ftbl-kick-fill``, ``test-ftbl-flood``, ``test-ftbl-refused`` with ``el_ftbl_chk``
   * - L2
     - An operation in a set ends and its slot is given to a later request on the same bucket, which the set then names, so the earlier request waits for the later one while the later one waits for it.
     - critical
     - Fixed. A slot leaves the lock table for at least one cycle between two operations, and every set drops the slots without a lock in every cycle, so a set names only operations older than its own.
     - ``test-fcache-line_table``, ``test-fcache-line_table_ready``, every el_ftbl unit test with ``el_ftbl_chk``
   * - L3
     - A delete queued behind a write-back of the same slot passes it while the write-back waits for another operation on that bucket.
     - major
     - None needed. The waiting write-back holds its lock, so the delete meets it and waits in turn. ``el_ftbl_chk`` asserts that no two started operations hold one bucket.
     - ``test-ftbl-writeback-delete-order``, ``make model`` (rule 2 of the flow protocol)
   * - L4
     - Nine requests on held buckets arrive in a row, so the eight lock waits are full.
     - minor
     - None needed. The ninth stays at the head of the queue until a wait is free, as a head that meets the kick-out engine does, and the operations it waits for progress without it.
     - ``test-ftbl-lock-wait``


9. Lost-slot table review
-------------------------

el_ftbl keeps on chip, in a table of eight lost slots, the slots whose
write-backs could record neither the flow nor its loss in DRAM (el_ftbl unit
document, sections 3.1 and 3.4), and el_pbuf counts EVASION for a
conflicting segment held under POLICY.EVASION_FWD where its place in arrival
order settles (el_pbuf unit document, section 3.4). Both changes were
reviewed from the requirements and the documents alone, by working concrete
cases of operations that meet on one slot or bucket, failed writes in every
order and number, a full table and resets. The faults found are listed in
the following table. The review found none in a lookup, insert, kick-out or
sweep step that meets a lost slot, in the classification of failed-write
patterns, in a take-back, or in the two orders of a held frame's place and
answer.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T1
     - Eight slots are in the lost-slot table, and a later write-back of one of them fails as well. It asks for a free place, writes its entry again until a write passes, and under a persistent fault holds its bucket for good.
     - major
     - Fixed. The table finds room for a slot that it already holds, and every write-back of a held slot either removes it (the flow or its loss is recorded in DRAM) or replaces its generation slot and held bit with its own.
     - ``test-ftbl-writeback-patterns``, ``test-ftbl-lost-table``
   * - T2
     - A delete of a lost slot is answered SLVERR although its write landed. A kick-out move into the freed entry leaves the moved flow answered as lost, with the lost flow's marks.
     - major
     - Fixed. An insert or a kick-out move whose writes pass takes its slot out of the table, and the signature clear empties it.
     - ``test-ftbl-lost-reuse``
   * - T3
     - The table is full and a signature page fails every write. A write-back in that state holds its bucket, the eight lock waits fill, and the queue head stops every flow-table request, not only those of the bucket.
     - major
     - None in the RTL. The specification (section 10.3) states that every flow-table request waits while such errors last, as commands of el_rsm wait behind a kept record, and the block goes on once a write passes (known issues).
     - ``test-ftbl-lost-table`` (a full table whose errors stop)
   * - T4
     - A load operation holds its bucket lock while it waits for the age-port register, whose load waits for a miss entry of el_fcache. When every miss entry belongs to a lookup that waits behind that lock or the blocked queue head, nothing drains.
     - critical
     - Fixed. A load gives its bucket lock back once its key read has returned, before it waits for the age port. The pseudo-packet reads the table again under its own locks.
     - ``test-ftbl-load-lock``
   * - T5
     - A hold load reads the held bit from DRAM and ignores the table. With SWEEP_RATE 0 and a failed key read after the write-back, a lost flow's held segments are never freed.
     - minor
     - Fixed. A hold load takes the held bit from the table when its slot is there.
     - ``test-ftbl-lost-hold``
   * - T6
     - A conflicting segment held under EVASION_FWD counts EVASION at its arrival place, and a block frame that fills the gap after it drops its release as DROP_BLOCKED, so the segment counts both.
     - minor
     - None needed. The specification (section 11) counts the conflict at the segment's arrival place, whatever then happens to it, and the dropped release as any frame behind a block.
     - ``test-top-keptblock``, ``test-top-heldblock``
