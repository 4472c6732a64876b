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
``make mutants-ci`` runs the rows whose unit tests pass on the unmutated tree
and leaves the table alone. Both take the committed tree (``git archive`` of
``HEAD``) and never touch the working tree.

Every run first executes the unit test targets named by the rows on an
unmutated copy in ``build/mutants/base/``. A row takes part only when all of
its targets pass there. Each mutant is then copied to ``build/mutants/<id>/``,
its line is replaced, the unit test binaries are built, and the targets run in
order until one fails. At most four mutants run at a time. The possible results
are given in the following table.

=========== ===================================================================
Result      Meaning
=========== ===================================================================
killed      a target failed: non-zero exit status, or a FAIL line, a failed
            assertion or a watchdog message in its output
survived    every target passed
timeout     a target ran past ten times its unmutated time plus two minutes,
            which is not a kill
no-build    the copy did not build, which is not a kill
gone        the line is no longer in the file
not run     a target of the row fails or is missing on the unmutated tree
=========== ===================================================================

A FAIL line counts even at exit status 0, because some testbenches end with
``$finish`` after printing FAIL. The run prints ``mutants: N killed, N
survived``, where survived includes time-outs. It exits non-zero when a
survivor is not waived or more than two are waived, and ``make mutants`` also
when a row could not be judged. A waiver is a note starting with ``waived:`` and
a reason.

``make mutants-draw`` removes the rows whose last result was no-build or gone
and draws replacements of the same half from the current ``HEAD``. The new rows
are committed before they are run. Rows are never removed for any other
reason, and ids are not reused.

3. Results
----------

The table below holds the results of ``make mutants``. Rows m01 to m33 were
run at commit ``fb72014`` and m35 at ``3883b60``, each with the unit tests as
committed there. Every unit test target named by the rows passed on the
unmutated tree, so every row took part.

.. include:: ../dv/mutants/table.rst

Of the 30 rows, 24 are killed and 6 survive, and none is waived. Four of the
survivors are equivalent by inspection but not yet proved, and two show gaps
in the unit tests. An eqy run on m04 (strategy ``sat``, depth 5, over the whole
of el_ftbl) did not finish in 15 minutes.

The survivors are listed in the following table with the reason the tests
missed them.

===== =========================================== ==============================
Row   Reason                                      Action
===== =========================================== ==============================
m04   r_hit_entry is read only when r_hit is set, prove with eqy on the entry
      and the loop then overwrites the default    compare alone
m05   init_beat is cleared on the step from F_OFF prove sequential equivalence,
      to F_INIT_REQ before any state reads it     or waive
m06   ext_valid_s1 loses its reset. prs-parse     add a reset with a beat in the
      resets once, before traffic, from one seed, extension stage, and an
      so the random power-up value was 0          assertion that every stage
                                                  valid is low in the first
                                                  cycle after reset
m15   the leave patch of a waiting job compares   add a job that waits on a
      the DFA index. disp-affinity never checks   stalled engine while leaves of
      a leave of another DFA of the same flow and its flow and direction arrive
      direction against a waiting job             for its own and another DFA
m16   bit 0 of flag_new is EL_CTXF_VALID, which   prove with eqy, or waive
      the next line sets to 1
m33   at init_left equal to BURST_BEATS both      prove with eqy, or waive
      branches give 16 (EL_RSM_BURST)
===== =========================================== ==============================

4. Removed Rows
---------------

Five rows left the table, and each was replaced by a new draw of the same half
before it was run. They are listed in the following table.

===== ================================ ========== =================================
Row   Line                             Result     Cause
===== ================================ ========== =================================
m20   rtl/pbuf/el_pbuf_dispatch.v:57   no-build   rsm_fin_valid unused (lint)
m21   rtl/lib/el_axi_arb.v:383         no-build   loop bound past the array (lint)
m23   rtl/act/el_act.v:156             no-build   act_last_pkt unused (lint)
m27   rtl/fcache/el_fcache_pipe.v:1155 gone       the text now occurs three times
m34   rtl/rsm/el_rsm_axi.v:228         no-build   ctl_hit unused (lint)
===== ================================ ========== =================================

5. Testbench Findings
---------------------

The first run counted only the exit status. The rsm, prs and fcache
testbenches end with ``$finish`` after some FAIL messages (too many errors, and
the rsm watchdog), so those tests exit with status 0 on failure. The run now
counts a FAIL line as a failure. The fcache tests park, sweep and victim printed
FAIL on the unmutated tree at the commit before ``fb72014`` and passed at
``fb72014``.
