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
     - ``test-fcache-park``, ``test-tcp-cases``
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
     - ``test-ftbl-kick-free-victims``, ``test-ftbl-kick-all-cached``; ``make model``
   * - R7
     - A hold timeout lands just after the gap filler and skips or frees segments being released.
     - critical
     - Park state; pseudo-packets re-check their condition; blocks freed after their descriptor passed.
     - ``test-tcp-cases``
   * - R8
     - RST on a flow with held segments leaks blocks and races a new SYN.
     - critical
     - Closing state pinned until frames left, held segments freed and the delete acknowledged.
     - ``test-fcache-close``; ``make model``
   * - R9
     - Replace mode overwrites a generation under a running job.
     - critical
     - Generation and epoch on jobs and saved states; drain before the load.
     - ``test-csr-regs`` (load refused on overlap); the state restart of replaced flows is not covered (known issue)
   * - R10
     - A reset in mid-burst pairs old write beats with new addresses, and the rest of a frame is parsed as a new one.
     - critical
     - Interconnect port reset with the block; parser discards to the first tlast; quiesce control.
     - ``test-prs-parse`` (reset discard, reset in traffic), ``test-pbuf-reset``, ``test-rsm-reset``, ``test-top-reset``
   * - R11
     - A forged far-ahead segment with the skip policy moves the expected number past all real data.
     - major
     - Hold window; segments beyond it are dropped.
     - ``test-tcp-directed``
   * - R12
     - Stream offsets wrap after 4 GiB.
     - minor
     - Offsets reported modulo 2^32.
     - ``test-act-verdict`` (offsets across the wrap), ``test-tcp-random``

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
     - ``test-tcp-cases``, ``test-disp-affinity``
   * - S3
     - A job starts from the live set of a context that did not run the stream's latest job, or on an engine that never saw the stream's latest state.
     - critical
     - Fixed. The live set is used only for the stream's latest job; a flow's jobs always go to one engine; a stream stays resident until its leave is taken, and leaves patch jobs still waiting.
     - ``test-disp-affinity``, ``test-dfa-o1``
   * - S4
     - Packets waiting on parked flows fill the packet buffer and the re-injection finds no cell.
     - critical
     - Fixed. Ingress starts a frame only with 96 free cells and re-injection with 32, so re-injection always finds cells.
     - ``test-pbuf-full`` (buffer filled by an egress stall); re-injection under a full buffer is not covered at the top level
   * - S5
     - After a hold timeout skips a gap, the missing bytes are later forwarded unscanned.
     - major
     - Fixed. The skip records the first skipped byte as dropped, so its retransmission is dropped (interface 8.7).
     - ``test-tcp-cases``
   * - S6
     - Engines in the start state collide on the start state's banks.
     - major
     - Fixed. Requests for one word in one cycle are all granted with the data shared; the compiler spreads the start state's successors over banks and rotates the start bank per DFA and generation slot.
     - ``test-dfa-zeros``, ``test-rulec``
