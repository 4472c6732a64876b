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

The figures below were measured with ``make coverage COVERAGE_JOBS=3`` at
commit ``c2f0084``, in one run of 67 minutes on the 8-core machine beside a
unit layout and other simulations. All 247 required tests passed under
coverage and contribute. The target fails on three cover properties only.

Lines and branches of the RTL as a whole meet the 90 percent target, and
all 152 covergroup bins of the test plan were hit. 20 of the 23 cover
properties were hit. The three that were not belong to the el_pbuf
checkers: ``el_pbuf_free_chk.sv`` lines 203 and 206 (every cell fresh with
the free-list RAM empty at an egress beat, and the free-list RAM holding
every cell) and ``el_pbuf_rel_chk.sv`` line 272 (a flow that has used every
packet number). No el_pbuf unit test drives the buffer to those states. The
figures per unit are given in the following table.

========== ==================== ========= ==================== =========
Unit       Lines covered        Percent   Branches covered     Percent
========== ==================== ========= ==================== =========
el_act     156 of 157           99.4      92 of 94             97.9
el_csr     314 of 314           100.0     93 of 96             96.9
el_dfa     695 of 695           100.0     231 of 232           99.6
el_disp    350 of 350           100.0     190 of 190           100.0
el_evq     68 of 69             98.6      25 of 26             96.2
el_fcache  1,215 of 1,221       99.5      373 of 376           99.2
el_fkey    77 of 77             100.0     24 of 24             100.0
el_ftbl    1,017 of 1,027       99.0      394 of 408           96.6
lib        127 of 127           100.0     60 of 60             100.0
el_pbuf    501 of 501           100.0     184 of 184           100.0
el_prs     444 of 444           100.0     152 of 154           98.7
el_rsm     809 of 809           100.0     389 of 394           98.7
el_tcp     969 of 991           97.8      271 of 280           96.8
el_top     3 of 3               100.0     0 of 0               \-
total      6,745 of 6,785       99.4      2,478 of 2,518       98.4
========== ==================== ========= ==================== =========

The previous run, at commit ``8b1905e`` with two jobs, did not end whole
and was finished in a second part (section 6). 205 of its 222 required
tests contributed, ``test-pbuf-block`` and ``test-pbuf-late`` failed under
coverage from a testbench race that has been fixed since, and 150 of the
152 bins were hit.

Most of the uncovered points are error and corner paths that no required
test reaches, such as the ring size clamp of ``el_evq`` for RING_SIZE_LOG2
outside 4 to 20, and 22 lines and 9 branches of ``el_tcp``. Logic that
Verilator removes as constant or unused carries no point and is not
counted. The uncovered lines and branches are listed in
``$(BUILD)/coverage/missed.txt`` by ``make coverage-report``.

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
``el_pbuf_chk``         aged read of the scan path granted, aged block-copy read
                        granted
``el_pbuf_free_chk``    parser and reassembly cells taken in one cycle, every cell
                        fresh with an empty free RAM at an egress, free RAM full
``el_pbuf_rel_chk``     release and enqueue of one flow in one cycle, second
                        packet of a flow, every packet number of a flow used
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

Every bin of the test plan was hit in the run of section 3, so no bin is
listed here. A bin that no required test reaches is listed in this section
with its reason, and ``make coverage`` fails on any other bin not hit.

In the run at commit ``8b1905e`` the bin
``reset_group.traffic_point.under_traffic`` was not hit, although
``test-top-reset`` lowers rst_n while the MAC is inside a frame. In reset
m_axis_tvalid is low, and the clock process of ``el_tb_cover.svh`` cleared
the in-frame flag in the time step in which rst_n fell, ahead of the sample
on the falling edge. The sample now also counts the traffic seen at the
last clock edge out of reset, and the bin was hit in the run of section 3.

The two bins formerly listed here were hit: a conflicting segment refused
under POLICY.EVASION_FWD (``conflicting_refused_forward``, by
``test-top-keepfwd``) and a flow-table write error
(``flow_table_write``, by ``test-top-writeerr``). Their lines were
removed, and so was the reassembly write error
(``reassembly_write``), hit in the run of section 3 by
``test-top-writeerr-block`` and ``test-top-writeerr-rst``. Every bin of the
closure tests given below was hit. The following table gives the closure
tests and the bins each was written for.

============================ ======================================================
Test                         Bins reached
============================ ======================================================
test-top-encap               frame lengths of 1,523 to 2,048 bytes, non-IP, IPv4
                             options, IPv6 extension headers (one, two or three,
                             four, five), other transport, uninspected
test-top-errors              frame above 2,048 bytes, MAC error, checksum error,
                             malformed
test-top-errors-fwd          the same with POLICY.PARSE_ERR_FWD
test-top-overlap-kinds       consistent held and partial scanned segments with
                             POLICY.EVASION_FWD 0
test-top-overlap-kinds-fwd   the same with POLICY.EVASION_FWD 1
test-top-overflow            three, four and more matches in a frame, MATCH
                             overflow flag
test-top-kickout-one         one or two kick-outs
test-top-ruleerr             AXI_ERROR record of the rule DMA, rule DMA read error
test-top-dfa3                a generation of three DFAs
test-top-ringerr             ring write error
test-top-irq                 interrupt above IRQ_THRESHOLD 1, interrupt by
                             IRQ_HOLDOFF
test-top-writeerr            flow-table write error
test-top-writeerr-block      reassembly write error
test-top-writeerr-rst        reassembly write error
============================ ======================================================

6. Merging a partial run
------------------------

``scripts/coverage.sh`` takes the list of tests as its first argument and
deletes the data files of its build directory before it runs them, so the
data of an earlier run is copied away first. The simulators are up to date
and are not built again. The run of section 3 was stopped after 151 tests,
its data files were copied to ``build/coverage-part1``, and the remaining
tests were run and merged as follows.

.. code-block:: sh

   scripts/coverage.sh "<remaining tests>" build/coverage 2 \
     "verilator -MAKEFLAGS OPT_FAST=-O1"
   verilator_coverage --write merged.dat build/coverage-part1/*.dat \
     build/coverage/dat/*.dat
   build/venv/bin/python scripts/coverage_report.py merged.dat \
     --exclude scripts/coverage_exclusions.txt --holes doc/coverage.rst

7. Run time
-----------

Building the 84 simulators and inputs with two jobs took 41 minutes of wall
time on the shared 8-core machine, at a load average between 10 and 25
from other work. The first 151 tests then took 27 minutes with two jobs,
``test-top-cache`` and ``test-top-target1`` among them at about 10 minutes
each. The second part ran 56 tests in 27 minutes. An earlier run with
three jobs took 68 minutes, 45 of them building. The target does not meet
the half hour that CI aims at for coverage, formal proofs and mutants
together (Known issues, section 3).

8. Not covered
--------------

The known failures of ``XFAIL`` do not contribute. In the run of section 3
they included ``test-top-writeerr-block``, so the reassembly write error
paths that only the top-level traces reach were counted from the unit tests
alone. The testbench and the checkers themselves are not measured. Toggle
and expression coverage are not collected. Matches across two and three
segments and the UDP pattern split over two datagrams have no bin, because
the model does not know where a match begins. They are checked by the
directed tests named in the test plan.
