.. ============================================================================
.. mutants.rst : mutation check of the unit tests
.. ============================================================================

Mutation Check
==============

1. Method
---------

The mutation check measures whether the unit tests notice small faults in the
RTL. Thirty lines of the units' RTL are drawn once with GNU ``shuf``, half in
control logic and half in the datapath, and each line is given one fault from a
fixed list of operators. The faults are deliberate test bugs. They are applied
only to copies of the repository in ``build/mutants/<id>/`` and are never a
switch, parameter or mode of the product. The rows are kept in
``dv/mutants/table.rst``, which is committed before any of its rows is run.

The draw reads the committed RTL under ``rtl/``. The top level, the include
files and the ASAP7 macro models are left out. A line is a candidate when it
holds logic after comments are removed, and when at least one operator changes
it. Declarations without an assignment, port connections, ``case`` and loop
headers and the reset condition itself are never candidates. ``shuf`` reads its
random source from a stream expanded with SHAKE-256 from the committed file
``dv/mutants/seed``, so the draw can be repeated. The operator of each row is
picked from the operators that apply to its line by a hash of the seed, the
file and the line number.

A line is control logic when it is an ``if`` condition, an assignment inside a
reset branch, or an assignment to a signal whose name marks it as state, a
handshake, an enable, a counter, a pointer or a decision (state, valid, ready,
count, ptr, grant, done, hit, and similar). Every other line is datapath. The
split is made by name, so a few rows land in the datapath half although they
drive control (m19 ``scan_on`` and m29 ``fifo_read_index``).

The operators are listed in the following table.

================== ==============================================================
Operator           Fault
================== ==============================================================
invert-condition   the condition of an ``if`` is negated
eq-to-ne           the first ``==`` becomes ``!=``, or ``!=`` becomes ``==``
compare-bound      ``<`` and ``<=`` are exchanged, or ``>`` and ``>=``
plus-to-minus      the first binary ``+`` becomes ``-``, or ``-`` becomes ``+``
drop-term          the last operand of a ``&&`` or ``||`` is removed
swap-bit           the first ``1'b0`` becomes ``1'b1``, or the reverse
off-by-one         the first sized constant is incremented (decremented at its
                   maximum)
stuck-handshake    a valid or ready assignment is tied to ``1'b1``
drop-reset         an assignment of a reset branch is removed
================== ==============================================================

Zero padding at the head of a concatenation (``{7'd0, x}``) is not mutated.

2. Running
----------

``make mutants`` runs every row and writes the results into the table.
``make mutants-ci`` runs the same rows and leaves the table alone, and
``make mutants-record`` writes the results of the last run into the table.
Every run takes the committed tree (``git archive`` of ``HEAD``) and never
touches the working tree.

The line of a row is first mapped through ``git diff`` from the commit that
last changed the table to ``HEAD``, and is then compared with the old text
without regard to spacing. When the mapped line does not hold the old text, the
text is searched in the whole file and must occur exactly once. Otherwise the
row is gone. A recorded run writes the line numbers it used back into the
table.

A row that has a proof script ``dv/mutants/<id>.ys`` is proved first. The
unmutated and mutated RTL are copied to ``build/eqy/<id>/gold`` and
``build/eqy/<id>/gate``, and the script is run there by Yosys. A script that
ends in ``equiv_status -assert`` proves the row when Yosys exits without an
error. A script that writes ``miter.aig`` proves the row when ABC's ``dprove``
reports the networks equivalent. A proved row is not simulated, and a row whose
proof fails is simulated like any other.

Every other row is copied to ``build/mutants/<id>/``, its line is replaced, and
its unit test targets run one after another until one fails, starting with the
target that killed it last time. The test binaries are built before each target
runs. Each target also runs once on an unmutated copy in
``build/mutants/base/``, and a row counts only when the targets it ran pass
there. At most four mutants run at a time, and the unmutated targets run in two
further jobs. The rows and units that took longest in the last run start first.
A waived row passes whatever its tests do, so ``make mutants-ci`` does not run
it. The possible results are given in the following table.

=========== ===================================================================
Result      Meaning
=========== ===================================================================
killed      a target failed: non-zero exit status, or a FAIL line, a failed
            assertion or a watchdog message in its output
survived    every target passed
proved      the proof script showed the mutant equivalent to the original
timeout     a target ran past ten times its unmutated time plus two minutes,
            which is not a kill
no-build    the copy did not build, which is not a kill
gone        the line is no longer in the file, or its text is ambiguous
not run     a target of the row fails or is missing on the unmutated tree
=========== ===================================================================

A FAIL line counts even at exit status 0, because some testbenches end with
``$finish`` after printing FAIL, and a target is stopped at its first such
line. The run prints the summary ``mutants: N
killed, N survived, N proved, N waived``, where survived counts the time-outs
and the survivors that are not waived. A waiver is a note starting with
``waived:`` and a reason. A survivor may also stand in section 3 of the known
issues list, which is read from the committed tree. The run exits non-zero when
a survivor is neither waived nor listed there, or when more than two rows are
waived. ``make mutants`` also fails when a row could not be judged, while
``make mutants-ci`` leaves such rows out.

``make mutants-draw`` removes the rows that are gone at ``HEAD`` or whose last
result was no-build or gone, and draws replacements of the same half from
``HEAD``. The new rows are committed before they are run. Rows are never
removed for any other reason, and ids are not reused.

3. Equivalence Proofs
---------------------

Four rows survived every run of their unit tests. Three are proved
equivalent, as listed in the following table, and the fourth (m04) was
waived until its line left the table. Each proof takes the smallest module
that holds the line.

===== ================ ===================================== ======================
Row   Module           Method                                Result
===== ================ ===================================== ======================
m05   el_rsm_free      miter of both copies, reset in the    proved, unbounded
                       first cycle, ABC ``dprove``
m16   el_tcp_class     ``equiv_make``, ``equiv_simple``,     proved, every state
                       ``equiv_induct``
m33   el_rsm_free      ``equiv_make``, ``equiv_simple``,     proved, every state
                       ``equiv_induct``
===== ================ ===================================== ======================

The ``equiv_*`` proofs match every register and output by name and show that
equal state and equal inputs give equal next state and outputs, so they hold
for every reachable state. The m05 mutant differs in a register's reset value,
so its proof starts from reset. Both copies start with every other register at
zero, the mutant's ``init_beat`` starts at any value, and reset is asserted in
the first cycle and free afterwards. ABC's ``dprove`` proves the miter output
constant by signal correspondence and induction, which holds for every depth.

Each proof was checked against a mutant that is not equivalent. ``flag_new =
8'h80`` for m16, a compare against 15 for m33, and m05 with the second clear of
``init_beat`` also removed all fail, the last one at the second cycle after
reset.

Row m04 sat in the 1,300-line top module of el_ftbl, so its proof took
the whole unit with its RAMs. At ``6525aff`` the ``equiv_*`` flow found
110,335 ``$equiv`` cells and proved about 5,500 of them in six minutes, and
``equiv_struct`` did not finish either. The miter for ``dprove`` (154,334
latches, 1.36 million AND gates) took seven minutes to build. ABC found no
difference in the first 16 cycles from reset but had not finished the proof
after ten minutes. The row was waived with that reason. The split of
el_ftbl renamed its signal, so the line is gone and the row has left the
table (section 5). No row is waived now.

4. Results
----------

The table below holds the results of ``make mutants-ci`` at commit
``e64ad45``, run by ``.ci/run`` on a clean clone. Every unit test target that
a row ran passed on the unmutated tree, so every row took part.

.. include:: ../dv/mutants/table.rst

Of the 30 rows, 27 are killed and 3 are proved equivalent. No row survives
and none is waived. The run printed ``mutants: 27 killed, 0 survived, 3
proved, 0 waived`` and exited with status 0.

The whole ``.ci/run`` at ``e64ad45``, lint, elaboration, the 144 tests and
the mutants, took 25 minutes 18 seconds of wall time on 8 cores. The
longest rows were the three simulated rsm rows, at about eight minutes
each, most of it the build of their testbench.

5. Removed Rows
---------------

Eight rows left the table, and each was replaced by a new draw of the same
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
===== ================================ ========== =================================

Row m36 (``rtl/tcp/el_tcp_park.v``, an inverted ``if`` in the side pick) was
drawn for m14 at ``443d52a`` and committed before its first run. Rows m37
(control, ``rtl/fkey/el_fkey.v``) and m38 (data, ``rtl/tcp/el_tcp_out.v``)
were drawn for m04 and m32 at ``33e522d`` and committed before their first
run, which killed both. The splits of el_fcache and el_ftbl moved the
unchanged lines of m08, m35 and m17 into new files, and their rows now name
those files. Row m16 kept
its place because its line is now found through the diff, although its text
occurs three times in the file.

6. Testbench Findings
---------------------

The first run counted only the exit status. The rsm, prs and fcache
testbenches end with ``$finish`` after some FAIL messages (too many errors, and
the rsm watchdog), so those tests exit with status 0 on failure. The run counts
a FAIL line as a failure, and stops a target at its first such line. The fcache
tests park, sweep and victim printed FAIL on the unmutated tree at the commit
before ``fb72014`` and passed at ``fb72014``.

Rows m06 and m15 survived the first run and are now killed by tests added
since (a stage-valid assertion in reset for prs, and ``test-disp-hot``).
