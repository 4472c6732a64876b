.. ============================================================================
.. coverage.rst : line, branch and cover point coverage of the RTL
.. ============================================================================

Coverage
========

1. Method
---------

``make coverage`` rebuilds the simulator of every required test with
Verilator ``--coverage-line --coverage-user`` under ``$(BUILD)/coverage/work``
and runs the tests with their usual arguments and seeds. The required tests
are the ``TESTS`` of the make fragments less the known failures (``XFAIL``),
the testbench self-tests (``tb-*``) and the rule compiler test, which hold no
RTL. Every simulator writes ``coverage.dat`` into its working directory, so
each test runs in a directory of its own made of links to the repository.
``verilator_coverage`` merges the files into ``merged.dat`` and writes
``merged.info``, and ``scripts/coverage_report.py`` counts the points of the
files under ``rtl/`` per unit.

A line is a statement line that carries a Verilator line point. A branch is
one arm of an ``if``, a ``case`` item or a conditional operator, as
Verilator lists them for the line. A line or branch counts as covered when
any test reaches it in any instance. The cover points are the SVA ``cover
property`` statements of the bound checkers, read from the merged data.

The target fails when a test fails, when no coverage data is written, when
lines or branches of the RTL as a whole are below 90 percent, or when a cover
property is never hit. The uncovered lines and branches are written to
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

The figures below were measured with ``make coverage`` on the committed
tree, over 137 required tests, all of which passed under coverage. Every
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

The other cover points of the test plan (``doc/verification.rst``, section
5) are reached by the directed tests named there and are checked by those
tests. They are not yet cover properties or scoreboard counters, so
``make coverage`` does not count them.

5. Run time
-----------

The run took 68 minutes of wall time with ``COVERAGE_JOBS`` of 3 on the
shared 8-core machine, with a load average between 15 and 33 from other
work. The simulator builds took about 45 minutes, most of it the C++
compile of the two top-level simulators. The longest tests were
``test-top-cache`` at 20 minutes and ``test-top-evict`` at 18 minutes,
including their tshark comparison. The target does not meet the half hour
that CI aims at for coverage, formal proofs and mutants together
(``doc/known_issues.rst``).

6. Not covered
--------------

The known failures of ``XFAIL`` do not contribute, so the reassembly paths
reached only by the failing top-level traces are counted from the unit tests
alone. The testbench and the checkers themselves are not measured. Toggle
and expression coverage are not collected.
