.. ============================================================================
.. mutants.rst : mutation check of the unit tests
.. ============================================================================

Mutation Check
==============

1. Method
---------

The mutation check measures whether the unit tests notice small faults in the
RTL. Each row of ``dv/mutants/table.rst`` names one line of the committed RTL,
its old text, the new text of one fault and the unit test targets that must
catch it. The faults are deliberate test bugs. They are applied only to copies
of the repository under ``build/mutants/``, which ``git archive`` writes from
the commit under test, and are never a switch, parameter or mode of the
product. Rows are drawn with GNU ``shuf`` and committed before any of them is
run. A row leaves the table only if it does not build or its line is gone, and
later draws only add rows.

Make runs the check. Every row is one make target with a stamp file, so rows
run in parallel under ``make -j`` and a second run at the same commit repeats
only the rows that did not finish. Two small scripts do the rest:
``scripts/mutants.py`` reads and extends the table and changes the row's line
in its copy, and ``scripts/mutant_tests.sh`` runs the row's existing make test
targets in that copy.

2. Running
----------

The make targets are listed in the following table.

======================== ========================================================
Target                   Action
======================== ========================================================
``make mutants-ci``      every row of the table in ``MUTANT_JOBS`` parallel make
                         jobs (4 by default), then the summary
``make -j N mutants``    the rows named in ``MUTANT_IDS``, or every row
``make mutants-record``  results and line numbers of the last run written into
                         the table
``make mutants-draw``    ``N`` new rows spread over ``UNITS``, appended to the
                         table (section 3)
======================== ========================================================

The commit under test is ``HEAD``, and its table decides which rows run, so a
row that is not committed is never run. Each row passes through three stages,
each of which leaves a file in ``build/mutants/``:

1. ``<id>.line``: the tree is copied to ``build/mutants/<id>/`` and the row's
   line is replaced there. A row whose new text is empty has its line blanked.
2. ``<id>.proof``: a row with a proof script ``dv/mutants/<id>.ys`` is run by
   Yosys in ``build/mutants/<id>.eq/``, where ``gold`` is the unmutated copy
   and ``gate`` the row's copy. A script that ends in ``equiv_status
   -assert`` proves the row when Yosys exits without an error. A script that
   writes ``miter.aig`` proves the row when ABC's ``dprove`` reports the
   networks equivalent. A failed proof, and one that Yosys or ABC does not
   finish in 10 minutes, does not prove the row, which is then simulated.
3. ``<id>.result``: the row's test targets run in its copy, one after
   another, until one fails. The prerequisites of each target (simulator and
   input files) are built before it runs, so that a build failure is never a
   kill. The first line of the output that holds ``FAIL``, ``%Error`` or
   ``%Fatal`` ends the run and kills the row, and so does a non-zero exit
   status. The cycle watchdogs of the testbenches print FAIL, so a watchdog
   is a kill.

The line of a row is found at the commit under test as follows. The row's
line number holds at the commit that last wrote the row in the table, and
``git blame`` from that commit carries it to the commit under test when the
line itself is unchanged. Otherwise the old text is searched in the whole file
without regard to spacing, and must occur exactly once. A row whose line is
found neither way is gone.

Before the rows of a unit are judged, every test target of that unit that a
row names runs once on an unmutated copy in ``build/mutants/base/`` (stamp
``base-<unit>.result``). A kill counts only when these targets pass there.
Targets listed in ``XFAIL`` are left out of every row. The possible results
are given in the following table.

=========== ===================================================================
Result      Meaning
=========== ===================================================================
killed      a target failed, as in stage 3
proved      the proof script showed the mutant equivalent to the original
survived    every target passed
waived      survived, with a note starting with ``waived:`` and a reason
timeout     a target ran past ``MUTANT_TIMEOUT`` (900 s), which is not a kill
no-build    a prerequisite did not build within ``MUTANT_BUILD_TIMEOUT``
            (1,800 s), which is not a kill
gone        the line is no longer in the file, or its text is ambiguous
not-run     a target of the unit fails on the unmutated copy, or the row
            names no target
=========== ===================================================================

The run prints one line a row and the summary ``mutants: N killed, N proved,
N waived, N gone, N no-build, N survived, N timeout, N not-run``. Gone and
no-build rows are not counted. The run fails when a row survived, timed out
or was not run, or when more than two rows are waived. A copy whose row was
killed is removed, and the other copies are kept for inspection.

3. Draw
-------

``make mutants-draw N=30 UNITS="tcp=3 rsm=2 fcache=2 lib"`` appends N rows.
The N slots are dealt in turn from the list of units, in which each unit
stands as often as its weight (1 when none is given). The slots are sorted by
unit and given the control and data classes alternately, so half of the rows
are control faults and half data faults, and the two classes of a unit differ
by at most one row. For each slot the candidates are every pair of a line of
``rtl/<unit>/*.v`` at ``HEAD`` and an operator of the slot's class that changes
it. ``shuf -n 1`` picks one candidate, reading its random source from a stream
expanded with SHAKE-256 from the committed file ``dv/mutants/seed`` and the
slot number, so the draw can be repeated. Lines already in the table are never
drawn again, and ids continue from the highest in the table. The targets of a
new row are the unit's test targets outside ``XFAIL``, and every
``test-lib-*`` target for a row in ``rtl/lib``. The table is then committed
before any run.

Comments are removed before a line is matched. Module, port and parameter
headers, ``for`` headers, lines with two statements, the reset condition,
system tasks and preprocessor lines are never candidates. The operators are
listed in the following table.

================== ======= =======================================================
Operator           Class   Fault
================== ======= =======================================================
invert-condition   control the condition of an ``if`` is negated
eq-to-ne           control the first ``==`` becomes ``!=``, or ``!=`` becomes ``==``
compare-bound      control the first ``<`` becomes ``<=``, or ``>`` becomes ``>=``
drop-term          control the last operand of a ``&&`` or ``||`` chain is removed
                           where it is a plain signal
stuck-handshake    control a valid or ready assignment is tied to ``1'b1``
plus-to-minus      data    the first binary ``+`` becomes ``-``, or ``-`` becomes
                           ``+``, outside replication counts
and-to-or          data    the first binary ``&`` becomes ``|``, or the reverse
swap-bit           data    the first ``1'b0`` becomes ``1'b1``, or the reverse,
                           unless it follows a brace
off-by-one         data    the first sized decimal constant of two or more bits
                           is incremented, modulo its width
================== ======= =======================================================

Rows m39 to m68 were drawn from the RTL of ``19ecc0a`` with ``UNITS="disp=5
dfa=5 rsm=4 tcp=4 ftbl=4 fcache=4 act=4"``, weighted toward the units that
changed most since the first draw, and committed at ``35172ed``. The draw gave
15 control and 15 data rows. The seed file
was changed from ``elster-dpi mutants draw 1`` to ``elster-dpi mutants draw
2`` before that draw, so its slots do not reuse the random streams of the
first draw.

Rows m01 to m38 were drawn before the class was taken from the operator. Their
class was set by the line (an ``if`` condition, an assignment in a reset
branch or to a signal named as state, handshake, counter or pointer is
control), and their operators include ``drop-reset``, which removed an
assignment of a reset branch. Their operator and class columns are kept as
drawn.

4. Equivalence Proofs
---------------------

Five rows survived every run of their unit tests. Four are proved
equivalent, as listed in the following table, and m04 was waived until its
line left the table. Each proof takes the smallest module that holds the
line.

===== ================ ===================================== ======================
Row   Module           Method                                Result
===== ================ ===================================== ======================
m05   el_rsm_free      miter of both copies, reset in the    proved, unbounded
                       first cycle, ABC ``dprove``
m16   el_tcp_class     ``equiv_make``, ``equiv_simple``,     proved, every state
                       ``equiv_induct``
m33   el_rsm_free      ``equiv_make``, ``equiv_simple``,     proved, every state
                       ``equiv_induct``
m61   el_rsm_free      ``equiv_make``, ``equiv_simple``,     proved, every state
                       ``equiv_induct``
===== ================ ===================================== ======================

The ``equiv_*`` proofs match every register and output by name and show that
equal state and equal inputs give equal next state and outputs, so they hold
for every reachable state. The m05 mutant differs in a register's reset value,
so its proof starts from reset. Both copies start with every other register at
zero, the mutant's ``init_beat`` starts at any value, and reset is asserted in
the first cycle and free afterwards (``dv/mutants/eq_reset.sv``). ABC's
``dprove`` proves the miter output constant by signal correspondence and
induction, which holds for every depth.

Row m61 widens the compare that chooses the stack top after a failed
initialization from ``init_cut < blocks_wide`` to ``<=``. The two differ only
when ``init_cut`` equals ``blocks_wide``, and there both arms of the choice
give ``cfg_blocks``, because ``blocks_wide`` is ``cfg_blocks`` extended with
zeros.

Each proof was checked against a mutant that is not equivalent. ``flag_new =
8'h80`` for m16, a compare against 15 for m33, ``init_cut != blocks_wide``
for m61 (20 unproven ``$equiv`` cells), and m05 with the second clear of
``init_beat`` also removed all fail, the last one at the second cycle after
reset. The m16 check was repeated in the copies of the make flow, where
Yosys exits with status 1.

Row m04 sat in the 1,300-line top module of el_ftbl, so its proof took
the whole unit with its RAMs. At ``6525aff`` the ``equiv_*`` flow found
110,335 ``$equiv`` cells and proved about 5,500 of them in six minutes, and
``equiv_struct`` did not finish either. The miter for ``dprove`` (154,334
latches, 1.36 million AND gates) took seven minutes to build. ABC found no
difference in the first 16 cycles from reset but had not finished the proof
after ten minutes. The row was waived with that reason. The split of
el_ftbl renamed its signal, so the line is gone and the row has left the
table (section 6). No row is waived now.

5. Results
----------

The table below holds the results of ``make mutants-ci`` at commit
``e70cb83``, written into it by ``make mutants-record``. Every unit test
target that a row names passed on the unmutated copy, so every row was judged.
The run printed ``mutants: 54 killed, 4 proved, 0 waived, 1 gone, 0 no-build,
1 survived, 0 timeout, 0 not-run`` and exited with status 2, because m67
survived.

Row m67 inverts ``flow_gen != cur_gen`` in the SYN reuse branch of
el_tcp_class. The el_tcp testbench model already expects a reused open flow to
move from its old rule-set generation to the current one, but no el_tcp unit
test changed ``cur_gen``, so none reached the branch with two generations.
``make test-tcp-gen`` opens a flow, sends data, moves ``cur_gen`` to 1 and
sends a SYN with a new ISN on the open flow, and the model expects the live
count of generation 0 to fall to zero and that of generation 1 to rise to
one. It passes on the unmutated RTL, and ``make mutants MUTANT_IDS=m67``
then killed the row (``FAIL tb_el_tcp gen: 2 errors``). Of the 60 rows, 55
are killed, 4 are proved equivalent and m15 is gone (section 6). None is
waived.

Rows m39 to m68 were first run at ``35172ed`` with the same results, apart
from m51, which did not build and left the table (section 6), and m61, whose
proof script was written after that run found it surviving. Row m69 was drawn
after that run. Each row's target list now begins with the test that killed it
in its last run, so a killed row runs one test. The other targets still run
once on the unmutated copy.

The run took 26.0 minutes of wall time with ``MUTANT_JOBS=2`` on the shared
8-core machine, beside a synthesis and a layout at a load average of 9 to 19.
At most 14.4 GB of the machine's 23 GB were in use during the run, counting
the synthesis and layout. The unit simulator builds of the 60 copies took most
of the time. Fifteen rows are killed by a testbench watchdog, which ends a run
that stops making progress.

.. include:: ../dv/mutants/table.rst

6. Removed Rows
---------------

Nine rows left the table, and each was replaced by a new draw of the same
half before it was run. They are listed in the following table.

===== ================================ ========== =================================
Row   Line                             Result     Cause
===== ================================ ========== =================================
m20   rtl/pbuf/el_pbuf_dispatch.v:57   no-build   rsm_fin_valid unused (lint)
m21   rtl/lib/el_axi_arb.v:383         no-build   loop bound past the array (lint)
m23   rtl/act/el_act.v:156             no-build   act_last_pkt unused (lint)
m27   rtl/fcache/el_fcache_pipe.v:1155 gone       the text now occurs three times
m34   rtl/rsm/el_rsm_axi.v:228         no-build   ctl_hit unused (lint)
m14   rtl/rsm/el_rsm_ctl.v:494         gone       the el_rsm rework removed drop_dup
m04   rtl/ftbl/el_ftbl.v:708           gone       the el_ftbl split renamed r_hit_entry
m32   rtl/ftbl/el_ftbl.v:727           gone       the el_ftbl split renamed r_expired
m51   rtl/disp/el_disp_track.v:590     no-build   done_ready unused (lint)
===== ================================ ========== =================================

Row m36 (``rtl/tcp/el_tcp_park.v``, an inverted ``if`` in the side pick) was
drawn for m14 at ``443d52a`` and committed before its first run. Rows m37
(control, ``rtl/fkey/el_fkey.v``) and m38 (data, ``rtl/tcp/el_tcp_out.v``)
were drawn for m04 and m32 at ``33e522d`` and committed before their first
run, which killed both. The splits of el_fcache and el_ftbl moved the
unchanged lines of m08, m35 and m17 into new files, and their rows now name
those files.

Row m69 (control, ``rtl/disp/el_disp_track.v``) was drawn for m51 and
committed with its removal at ``9286325``, before its first run.

The draw no longer removes rows. Row m15 lost its line when the el_disp
intake was rebuilt around per-engine range queues, and it stays in the table
as gone, so 59 of the 60 rows are counted.

7. Testbench Findings
---------------------

The first run counted only the exit status. The rsm, prs and fcache
testbenches end with ``$finish`` after some FAIL messages (too many errors, and
the rsm watchdog), so those tests exit with status 0 on failure. The run counts
a FAIL line as a failure, and stops a target at its first such line. The fcache
tests park, sweep and victim printed FAIL on the unmutated tree at the commit
before ``fb72014`` and passed at ``fb72014``.

Rows m06, m15 and m67 survived their first run and were then killed by
tests added since (a stage-valid assertion in reset for prs,
``test-disp-hot`` and ``test-tcp-gen``).
