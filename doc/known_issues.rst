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
   * - ``test-dfa-wide``
     - Target 2 on the 256-rule set: 0.244 bytes per cycle per engine
       against 0.75. States near the start state carry close to 256 pairs,
       and the start-set copy that would fix it does not fit the
       transition-set flop budget (``doc/units/dfa.rst``, section 7).
   * - ``test-top-target1``
     - Hang under load: with 4,096 flows offered at 50 Gb/s the block stops
       making progress after about 147,700 cycles (no egress or ingress for
       100,000 cycles, the testbench watchdog). The cause is not found yet.
   * - ``test-top-target2``
     - With 16 engines loaded through the whole block, no byte is scanned in
       the 20,000-cycle measuring window, most likely the same stall as
       target 1; the unit figures are in ``doc/units/dfa.rst``.
   * - ``test-top-target2-wide``
     - Target 2 with the 256-rule set in four DFAs through the whole block:
       no byte is scanned in the 20,000-cycle measuring window (SCAN_BYTES
       does not move), the same symptom as ``test-top-target2``.

2. Missed or unmeasured targets
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Target
     - Required
     - Best measured
     - Make target
   * - Target 2 on the 256-rule set
     - 0.75 B/cycle per engine
     - 0.244
     - ``make test-dfa-wide``
   * - Target 1 at the top level
     - no tready-low cycle
     - not measured: the run stalls after about 147,700 cycles
     - ``make test-top-target1``
   * - Target 2 at the top level
     - 0.75 B/cycle per engine
     - 0.0 in the measuring window (stall)
     - ``make test-top-target2``
   * - Target 2 at the top level, 256-rule set in four DFAs
     - 0.75 B/cycle per engine
     - 0.0 in the measuring window (stall)
     - ``make test-top-target2-wide``
   * - Target 3 (reorder at 45 Gb/s)
     - 45 Gb/s
     - no test
     - none
   * - 600 MHz after placement
     - no negative slack
     - not run
     - ``make synth-unit``, ``make pnr``

3. Missing features and weaknesses
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Rule-drop mark moves forward
     - el_act writes the first sequence number of every rule-dropped frame
       into its direction's DROPSEQ, so a later rule drop in the same
       direction moves the mark past the earlier dropped bytes, and a
       retransmission of those bytes is forwarded unscanned. The reference
       model keeps the earliest mark.
   * - el_pbuf read latency
     - Reads wait for the link table as well as for their bank. The wait is
       bounded by the arbitration, but no worst-case figure is derived; the
       unit tests see at most 13 cycles from request to response.
   * - el_act pool guard
     - A match waits for a free report group when fewer than three are free.
       el_disp's slot count keeps this from happening, so no test exercises
       the wait.
   * - SYN reopening a blocked flow
     - The blocked flag in the context is owned by el_act and is not reset
       when a SYN starts a new connection on a closing blocked flow.
   * - Replace mode restart of saved states
     - A flow of the replaced generation keeps its saved DFA states; they are
       not restarted at its next job.
   * - Engine choice by load
     - el_disp binds a flow to an engine by its handle, not by engine load.
   * - Reassembly with EVASION_FWD
     - A conflicting future segment is refused, not held as section 8.5 of
       the specification says.
   * - el_fcache mutant lines
     - The split of ``el_fcache_pipe.v`` moved the lines of mutants m08 and
       m35 into ``el_fcache_tags.v`` and ``el_fcache_credit.v``; their rows
       in ``dv/mutants/table.rst`` still name the old file.
   * - Rule load read error in replace mode
     - The overwritten slot holds no generation after the error, so the
       flows that held it are scanned by no DFA until a later load fills
       the slot (specification section 10.3).
   * - el_ftbl
     - AXI error responses are ignored; the kick-out search is a random walk
       with one restart; sweep ages alias when a bucket is not visited in
       about 128 epochs; tests cover FLOWS_LOG2 = 16 only.
   * - Registers without reset in reset blocks
     - Yosys warns that 195 data registers in asynchronous-reset blocks have
       no reset value (mostly el_dfa context request fields); they hold data
       only, but the blocks should be split.
   * - File size
     - ``el_ftbl.v`` is over the 600-line guide. ``el_fcache_decide.v``
       holds 603 lines of logic (748 with ports and comments).
   * - Mutant m04
     - Waived as equivalent by inspection (``dv/mutants/table.rst``); the
       equivalence proof did not finish.
   * - Not built yet
     - Formal proofs (``make formal``), coverage (``make coverage``), the
       tshark comparison of reordered traces, the reorder target test, and
       the full-block synthesis and layout.
