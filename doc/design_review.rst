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
that no test covers says so and is listed in ``doc/known_issues.rst``.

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
     - Generation, load count and epoch on jobs and saved states; drain before the load; replaced streams restart.
     - ``test-csr-regs`` (load refused on overlap), ``test-disp-replace``, ``test-top-replace`` (a replace under a running job with a SYN reuse)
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
     - Fixed. The first dropped sequence number is kept per direction (el_tcp for its own drops, el_act for rule drops) and a retransmission at or after it is dropped (interface 8.4). A rule drop in one direction can clear the other direction's record (known issue).
     - ``test-tcp-cases``, ``test-act-verdict``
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
requirements, the scanning budget of ``doc/architecture.rst`` (section 3.3)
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
     - Fixed. A slot stays busy while any of its streams is resident, so a load waits until every old state is written back; saved states carry a two-bit load count per slot, and a state of an older count is not used. The count wraps after four replaces of one slot (``doc/known_issues.rst``).
     - ``test-disp-replace``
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
     - review of ``doc/architecture.rst``

4. Load cases
-------------

The two cases below were not found by reading the plan. They come from
top-level load tests, which check the rate at which the block drains a
burst of releases and refuses new flows. Both are open and listed in the
known issues.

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
     - Open. The release rate is to be raised. The trace must end within 1.25 times its scan bound (Verification, section 4.1), which is a listed known failure.
     - ``test-top-reserve`` (order, content and counters), ``test-top-reserve-rate`` (bound)
   * - R19
     - New flows arrive at one 64-byte SYN every 8 cycles into a full table beside established flows. Each refusal searches for about 2,400 cycles, one at a time, so the refusals back up into s_axis and the established flows' frames wait with them.
     - major
     - Open. The refusal work is to be bounded. s_axis tready must stay high through the flood, which is a listed known failure under both table-full policies.
     - ``test-top-flood``, ``test-top-flood-drop``
