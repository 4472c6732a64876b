.. ============================================================================
.. coverage.rst : line, branch and cover point coverage of the RTL
.. ============================================================================

Coverage
========

1. Method
---------

``make coverage`` rebuilds the simulator of every required test with
Verilator ``--coverage-line --coverage-user`` and the define
``EL_COVERAGE`` under ``$(BUILD)/coverage/work``, and runs the tests with
their usual arguments and seeds. The define compiles the covergroups of the
test plan (section 4.2) and their sampling calls into the testbench, so the
simulators of ``make test`` carry none of them and keep their run times. The
required tests are the ``TESTS`` of the make fragments less the known
failures (``XFAIL``), the testbench self-tests (``tb-*``) and the rule
compiler test, which hold no RTL. Every simulator writes ``coverage.dat``
into its working directory, so each test runs in a directory of its own made
of links to the repository. ``verilator_coverage`` merges the files into
``merged.dat``, and ``scripts/coverage_report.py`` counts the points of the
files under ``rtl/`` per unit and lists every covergroup bin with its hit
count.

A line is a statement line that carries a Verilator line point. A branch is
one arm of an ``if``, a ``case`` item or a conditional operator, as
Verilator lists them for the line. A line or branch counts as covered when
any test reaches it in any instance. The cover properties are the SVA
``cover property`` statements of the bound checkers, read from the merged
data. A covergroup bin is named by its covergroup, coverpoint or cross and
bin (``segment_group.segment_point.new_held``), and counts as hit when any
test samples it.

Verilator 5.052 returns 0 from ``get_coverage()`` and ignores ``binsof``, so
the figures come from the data file alone, and a cross counts every pair of
its coverpoints' bins. Where the specification rules pairs out, the
covergroup has one coverpoint whose bins are the allowed combinations
instead of a cross.

The target fails when a test fails, when no coverage data is written, when
lines or branches of the RTL as a whole are below 90 percent, when a cover
property is never hit, or when a covergroup bin is never hit and is not
listed in section 5. A listed bin that is hit is reported, so that its line
can be removed. The uncovered lines and branches are written to
``$(BUILD)/coverage/missed.txt``.

2. Exclusions
-------------

The RTL left out of the figures is listed in
``scripts/coverage_exclusions.txt``, each pattern with its reason on the same
line. The exclusions are given in the following table.

=================================== ==============================================
Files                               Reason
=================================== ==============================================
``rtl/lib/asap7/fake*.v``           Simulation models of the ASAP7 macros, never
                                    synthesized
=================================== ==============================================

3. Results
----------

The figures below were measured with ``make coverage`` before the
covergroups were added, over 137 required tests, all of which passed under coverage. Every
figure meets the 90 percent target, and all 13 cover properties were hit.
The figures per unit are given in the following table.

========== ==================== ========= ==================== =========
Unit       Lines covered        Percent   Branches covered     Percent
========== ==================== ========= ==================== =========
el_act     133 of 134           99.3      70 of 72             97.2
el_csr     311 of 314           99.0      91 of 96             94.8
el_dfa     685 of 685           100.0     227 of 228           99.6
el_disp    262 of 262           100.0     147 of 148           99.3
el_evq     66 of 67             98.5      25 of 26             96.2
el_fcache  1,108 of 1,114       99.5      323 of 326           99.1
el_fkey    73 of 73             100.0     22 of 22             100.0
el_ftbl    858 of 865           99.2      349 of 360           96.9
lib        122 of 127           96.1      59 of 60             98.3
el_pbuf    465 of 465           100.0     160 of 160           100.0
el_prs     444 of 444           100.0     152 of 154           98.7
el_rsm     606 of 606           100.0     312 of 318           98.1
el_tcp     793 of 828           95.8      221 of 234           94.4
el_top     3 of 3               100.0     0 of 0               \-
total      5,929 of 5,987       99.0      2,158 of 2,204       97.9
========== ==================== ========= ==================== =========

Most of the uncovered points are error and corner paths that no required
test reaches. Examples are the error report of ``el_axi_arb`` (no required
test drives an error response through it, and ``test-top-axierr`` is a known
failure), the ring size clamp of ``el_evq`` for RING_SIZE_LOG2 outside 4 to
20, and 46 lines and branches of ``el_tcp_class``. Logic that Verilator removes as constant
or unused carries no point and is not counted.

4. Cover points
---------------

4.1 Cover properties
~~~~~~~~~~~~~~~~~~~~

The cover properties are listed in the following table. Their hit counts are
summed over every instance of the checker.

======================= ================================================================
Checker                 Cover property
======================= ================================================================
``el_fifo_order_chk``   FIFO full, push and pop in one cycle
``el_rr_arb_chk``       requester 0 passed over ``N`` - 1 times, the bound
``el_axi_order_chk``    write order queue full, a write beat that is not the last,
                        a write response and a read beat leaving in one cycle
``el_evq_ring_chk``     record dropped on a full ring, failed write, discarded
                        response, four records unanswered
``el_top_chk``          ingress stall, egress backpressure, interrupt raised
======================= ================================================================

4.2 Covergroups
~~~~~~~~~~~~~~~

The covergroups of the test plan (Verification, section 5) are
sampled on what the ports and the reference model see, never on RTL
signals. Those of ``dv/model/el_cover.svh`` are sampled by the reference
model for every ingress frame, flow ending, hold timeout and rule
generation, by the scoreboard for every event record read from the ring,
and by the testbench for the order each hold race took, every rule load
and the counters read at the end of a run. Those of ``dv/tb/el_tb_cover.svh``
watch the ports of el_top. They are listed in the following table.

====================== =============================== ====================================
Covergroup             Sampled on                      Bins
====================== =============================== ====================================
``frame_group``        every frame the model takes     length from 64 bytes to above
                                                       2,048, VLAN tags by IP version,
                                                       IPv4 options, one to five IPv6
                                                       extension headers, TCP, UDP and
                                                       other transports, frame classes
``flags_group``        every tracked TCP segment       SYN, SYN-ACK, ACK, FIN-ACK, RST,
                                                       RST-ACK, and ACK and FIN-ACK
                                                       with payload
``segment_group``      every TCP segment of a known    overlap kind (none, consistent,
                       flow with payload or a FIN      conflicting, full or partial
                                                       retransmission) by outcome
                                                       (scanned, held, refused, dropped,
                                                       forwarded unscanned) by
                                                       POLICY.EVASION_FWD
``fin_group``          FIN segments, held FINs         in order, held, refused,
                       released by a gap filler,       released, retransmission, data
                       segments over a held FIN        over a held FIN by
                                                       POLICY.EVASION_FWD
``stream_group``       every tracked frame             sequence wrap, gap filled, block
                                                       verdict, one to four matches and
                                                       more (report overflow), more live
                                                       flows than cache entries
``hold_timeout_group`` every direction that times out  POLICY.HOLD_DROP by held segments
                                                       (one, two to seven, eight)
``race_group``         every gap filler of a race      order by policy by spread or
                                                       deadline race
``teardown_group``     every flow ending and restart   FIN, RST, RST with held segments,
                                                       SYN restart with held segments
``counter_group``      counters at the end of a run    cache hits, misses, evictions,
                                                       kick-outs (one or two, three or
                                                       more), aged flows, refused flows
                                                       by POLICY.TABLE_FULL_DROP
``record_group``       every event ring record         each record type, MATCH with
                                                       overflow or dropped, EVASION and
                                                       HOLD_TIMEOUT by their dropped
                                                       flag, AXI_ERROR by client
``generation_group``   every rule generation loaded    one to four DFAs
``load_group``         every RULE_CTRL.START           normal load without frames in
                                                       flight, normal and replace load
                                                       with frames in flight
``axi_error_group``    DRAM responses other than OKAY  client by read or write
``interrupt_group``    every rising edge of irq        threshold of one, threshold above
                       without an error pending        one, holdoff
``read_order_group``   every last read beat            in request order, ahead of an
                                                       older burst
``reset_group``        every falling edge of rst_n     idle, under traffic
====================== =============================== ====================================

The overlap kind is taken from the model's state before the segment: a
conflict or a consistent overlap with held bytes of the direction first,
then a segment that lies behind ``N`` (retransmission) or starts behind it
(partial). The outcome is read from the model's counters around the
segment. A frame that releases held segments counts as a filled gap. A
segment with a payload byte at or beyond a FIN that the model holds in its
direction is binned as data over a held FIN.

Some cover points are not visible at the ports or in the counters and are
therefore sampled as far as they are. The kick-out depth of one insertion
is not visible, so ``counter_group`` bins the run's FLOW_KICKOUT total. The
number of busy scan engines is not visible at the ports or in any register,
so it has no bin, and ``make test-top-target2`` shows it only through
SCAN_BYTES. A lookup that takes a context back from the victim buffer counts
as a cache miss and differs from other misses at the ports only by the DRAM
read it saves, so it has no bin either. The el_fcache testbench counts
take-backs, and ``make test-fcache-victim`` fails when there are none. A
running scan job is not visible either, so ``load_group`` takes a load with
frames the model still expects at egress as a load under a running job. The
interrupt cause counts ring records from their writes at the DRAM port, so
a holdoff interrupt raised while a write that reaches IRQ_THRESHOLD is in
flight counts as a threshold interrupt. A rising edge of irq while an error
response is not yet cleared is not counted, because irq also carries
IRQ_STATUS.ERROR.

5. Bins not hit
---------------

The bins below are not reached by any required test. Each is listed with
the test that should reach it. The list comes from the stimuli of the
required tests, from the subset run of section 6 and from a coverage run of
the tests named below, not from a full run, so a full ``make coverage`` may
find other bins unhit and then fails until a test reaches them or they are
listed here.

============================================================ ============================================
Bin                                                          Reason and test that should reach it
============================================================ ============================================
``segment_group.segment_point.conflicting_refused_forward``  test-top-overlap-full-fwd runs the
                                                             full-list trace with POLICY.EVASION_FWD
                                                             and passes, but its conflicting segment
                                                             did not reach this bin under coverage
``axi_error_group.client_point.flow_table_write``            test-top-writeerr injects the error and
                                                             passes, but the bin was not measured
                                                             under coverage
============================================================ ============================================

The coverage build of ``scripts/coverage.sh`` was run on the closure tests
with two jobs. Every bin formerly listed here and now removed was hit by at
least one of them. The following table gives the tests and the bins each
was written for.

=========================== ======================================================
Test                        Bins reached
=========================== ======================================================
test-top-encap              frame lengths of 1,523 to 2,048 bytes, non-IP, IPv4
                            options, IPv6 extension headers (one, two or three,
                            four, five), other transport, uninspected
test-top-errors             frame above 2,048 bytes, MAC error, checksum error,
                            malformed
test-top-errors-fwd         the same with POLICY.PARSE_ERR_FWD
test-top-overlap-kinds      consistent held and partial scanned segments with
                            POLICY.EVASION_FWD 0
test-top-overlap-kinds-fwd  the same with POLICY.EVASION_FWD 1
test-top-overflow           three, four and more matches in a frame, MATCH
                            overflow flag
test-top-kickout-one        one or two kick-outs
test-top-ruleerr            AXI_ERROR record of the rule DMA, rule DMA read error
test-top-dfa3               a generation of three DFAs
test-top-writeerr-block     reassembly write error
test-top-ringerr            ring write error
test-top-irq                interrupt above IRQ_THRESHOLD 1, interrupt by
                            IRQ_HOLDOFF
=========================== ======================================================

6. Subset run
-------------

``make coverage`` has not been run whole since the covergroups were added.
The mechanics were checked on four top-level tests run through the same
script and report, with the following command and then
``scripts/coverage_report.py`` on the merged file.

.. code-block:: sh

   scripts/coverage.sh "top-inorder top-reorder top-overlap top-swap" \
     build/coverage 2 "verilator -MAKEFLAGS OPT_FAST=-O1"

Building the top-level simulator with coverage took about 6.5 minutes at a
load average near 17, and the four tests passed in 99 to 122 seconds each
with two jobs. Over these four tests 56 of the 150 bins were
hit, as given per covergroup in the following table. The groups with no bin
hit are sampled by tests outside the subset (hold timeouts, races, AXI
errors).

====================== ==========
Covergroup             Bins hit
====================== ==========
``axi_error_group``    0 of 6
``counter_group``      3 of 11
``fin_group``          3 of 5
``flags_group``        5 of 8
``frame_group``        20 of 34
``generation_group``   1 of 4
``hold_timeout_group`` 0 of 11
``interrupt_group``    1 of 3
``load_group``         2 of 3
``race_group``         0 of 14
``read_order_group``   2 of 2
``record_group``       6 of 16
``reset_group``        1 of 2
``segment_group``      8 of 18
``stream_group``       3 of 9
``teardown_group``     1 of 4
total                  56 of 150
====================== ==========

The report listed every bin with its count, named the 23 bins then listed in
section 5 as listed and the other 71 unhit bins as missed, and failed. With
every one of those 71 bins listed in a copy of this document except
``teardown_group.cause_point.rst_with_held``, it named that bin alone as
missed and failed. With all of them listed, it reported no missed bin. In
each case it also failed on the RTL figures of the subset (90.2 percent of
lines and 86.8 percent of branches) and on a cover property of the el_pbuf
checker that these tests do not reach, as it must for four tests. The
figures of section 3 were not measured again.

Two more tests, ``top-overlap-fwd`` and ``top-axierr``, were then run with
the same simulator and merged with the four. They passed in 86 and 66
seconds and raised the bins hit to 67 of 150. They reached every forward
policy bin of ``segment_group`` except a held consistent overlap, a partial
retransmission and a refused conflicting segment, and the AXI_ERROR bins of
the two read errors. From these six tests and the stimuli of the others,
nine more bins were judged unreachable and added to section 5: frames of
1,523 to 2,048 bytes, held consistent overlaps, partial retransmissions, and
three or more matches in a frame.

The simulator of ``make test``, built without ``EL_COVERAGE``, was rebuilt
with the sampling calls in place, and ``make test-top-inorder`` passed on it,
tshark comparison included, with 21 CPU seconds in the simulator. Its run
time before the change was not measured on the same machine load.

7. Run time
-----------

The run took 68 minutes of wall time with ``COVERAGE_JOBS`` of 3 on the
shared 8-core machine, with a load average between 15 and 33 from other
work. The simulator builds took about 45 minutes, most of it the C++
compile of the two top-level simulators. The longest tests were
``test-top-cache`` at 20 minutes and ``test-top-evict`` at 18 minutes,
including their tshark comparison. The target does not meet the half hour
that CI aims at for coverage, formal proofs and mutants together
(``doc/known_issues.rst``).

8. Not covered
--------------

The known failures of ``XFAIL`` do not contribute, so the reassembly paths
reached only by the failing top-level traces are counted from the unit tests
alone. The testbench and the checkers themselves are not measured. Toggle
and expression coverage are not collected. Matches across two and three
segments and the UDP pattern split over two datagrams have no bin, because
the model does not know where a match begins. They are checked by the
directed tests named in the test plan.
