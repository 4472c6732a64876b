.. ============================================================================
.. synthesis.rst : synthesis, timing and layout flow
.. ============================================================================

Synthesis and timing
====================

1. Flow
-------

The block is synthesized, timed and laid out with the stock OpenROAD flow
on the ASAP7 platform. One configuration (``syn/config.mk``) and one
constraint file (``syn/constraint.sdc``) serve ``el_top`` and every unit.
The make variable ``DESIGN_NAME`` selects the top module, and ``el_top`` is
the default. Yosys reads the RTL through its slang frontend with
``EL_ASAP7`` defined and ``rtl/include`` on the include path, so every RAM
wrapper above 2,048 bits is built from ASAP7 macros.

The file list of ``el_top`` is ``rtl/el_top.f``. A unit reads ``rtl/lib.f``
and its own list (``el_act`` reads ``rtl/act.f``). Both add
``rtl/lib/asap7/macros.f``. The simulation models of the macros are never
read, and the macros stay black boxes with the platform's LEF and Liberty
views of ``fakeram7_64x256``, ``fakeram7_256x256``, ``fakeram7_128x64``,
``fakeram7_256x32``, ``fakeram7_2048x39``, ``fakeregfile_64x64`` and
``fakeregfile_128x64``.

Synthesis maps to the slow corner (WC, SS at 0.63 V and 100 C). Timing is
checked at the slow and the fast corner (BC, FF at 0.77 V and 25 C). The
macro views have one corner only and are used at both. Every output of the
flow is written under ``build/syn``.

2. Running
----------

The targets are listed in the table below. They run outside CI and use at
most ``SYN_CORES`` threads (2 by default). ``FLOW_HOME`` must point to the
stock flow.

=====================================  ===========================================
Target                                 Action
=====================================  ===========================================
``make synth``                         Synthesize ``el_top``, check the root
                                       write flops of the el_dfa engines and
                                       time it at both corners
``make synth-unit UNIT=el_act``        Synthesize one unit and time it at both
                                       corners
``make pnr UNIT=el_evq``               Synthesize, place, route and finish one
                                       unit, time it at both corners with
                                       extracted parasitics and check the
                                       result
``make pnr``                           The same for ``el_top``, which is refused
                                       unless ``PNR_TOP=1`` is set (section 6.1)
``make test-gl-evq``                   Run the el_evq unit test on the routed
                                       netlist in Verilator
``make test-gl-evq-reset``             Start the routed el_evq netlist from
                                       unknown flops in Icarus and check its
                                       control outputs through reset
=====================================  ===========================================

Each run writes a summary of cell count, macro count, the worst setup and
hold path per corner and the worst recovery and removal path from ``rst_n``
per corner to
``build/syn/reports/asap7/<design>/base/el_summary_<stage>.txt``, and the
five worst paths per check and corner to ``el_timing_<stage>.rpt`` beside
it. The stage is ``synth`` or ``final``. ``make synth`` also writes
``el_unit_slack_synth.txt``, which counts the endpoints with negative setup
slack per unit of ``el_top`` and names the worst path ending in each unit
(``syn/unit_slack.tcl``).

``make pnr`` ends with ``syn/pnr_report.tcl``, which reads the routed
database and its extracted parasitics and writes ``el_pnr.txt`` beside the
summary. It gives the worst setup and hold slack and their total negative
slack at both corners, the worst recovery and removal slack from ``rst_n``,
the router's violation count after its last iteration, the number of
unrouted nets, the cell, macro, core and die areas, the utilization of the
core by cells and macros (fill cells left out), the run time and peak
memory of the flow's stages from their logs, and the result. The setup and
hold figures include the recovery and removal checks.

The sign-off rules of the next table decide the result. A miss is listed
under the table, and the target then exits with an error. A figure that
cannot be read stops the report at once with the reason, before the table
is written.

=========================================  ==================================
Rule                                       Fails when
=========================================  ==================================
Setup and hold at the WC and BC corners    Any worst slack is below 0
Router violations                          The count after the last
                                           iteration is above 0
Routing                                    A signal net of two or more pins
                                           has no wire
Reset port                                 ``rst_n`` has no recovery or no
                                           removal check at a corner
Figures                                    A result file, the router log or
                                           DRC report, a timed path, a slack,
                                           an area or a stage time is
                                           missing, or the DRC report and the
                                           router log disagree
=========================================  ==================================

3. Constraints
--------------

One clock ``clk`` of 1,667 ps (600 MHz) drives every flop. Every input
except ``clk`` has a maximum and a minimum input delay, and every output a
maximum and a minimum output delay. The maximum delay of a port is the time
that the logic on its far side takes at the slow corner inside the whole
block, so that a unit run sees at each port the budget that the unit has
inside ``el_top``. The ports fall into the four classes of the next table,
by what lies on their far side.

=====  ==========  ===========  ==================================================
Class  Input (ps)  Output (ps)  Far side of the port
=====  ==========  ===========  ==================================================
soc    333.4       333.4        The SoC, at a port of ``el_top``
reg    120         120          A flop of the neighbouring unit, at most a gate
                                or two from the port
logic  630         630          An arbiter, select, compare, adder or ready of
                                the neighbouring unit or of the port logic in
                                ``el_top``
reset  600         none         The reset synchronizer of ``el_top`` and its
                                buffer tree, at ``rst_n`` of a unit
=====  ==========  ===========  ==================================================

The class values come from the figures of sections 4.4 and 5. A registered
unit output arrives 117.2 ps into the cycle at the slow corner
(``fc_op_valid`` of el_disp), which is rounded to 120 ps and also given to
an output that the neighbour registers, for its setup time and wire. An
output behind logic of its unit arrives at up to 629.4 ps (``fc_ctx_valid``
of el_disp, behind the engine reports), rounded to 630 ps. A port of
``el_top`` keeps the fifth of the period that the SoC spends on its side.
The whole-block runs of section 5 show which ports carry such logic. In the
first run the chain through el_fcache's lookup ready reached el_fkey and
el_prs, and in the second run, after that ready came from a flop, neither
unit had a negative endpoint, so ``fc_ready`` of el_fkey is in the reg
class. Each port is classed from the RTL on its far side in the neighbour
or in the port logic of ``el_top``. The arrival at every unit pin of the
whole-block netlist was not extracted, because el_evq, el_fkey and the top
module of el_csr are flattened into ``el_top`` in those runs and have no
pins there.

Every port of ``el_top`` is in the soc class. The unit ports outside the reg
class are listed in the next table, and every other unit port is in the reg
class.

=========  =========  =====  ==================================================
Unit       Direction  Class  Ports
=========  =========  =====  ==================================================
el_evq     input      logic  ``axi_awready``, ``axi_wready`` (grant of the AXI
                             arbiter)
el_evq     output     logic  ``axi_aw*`` and ``axi_w*`` (arbiter request and
                             select), ``ring_head`` (register read select),
                             ``cnt_inc`` (counter adders), ``idle``
el_fkey    output     logic  ``fc_*`` (issue pick of el_fcache), ``idle``
el_csr     input      soc    ``apb_*``
el_csr     input      logic  ``evq_ready``, ``axi_arready``, ``dfa_rld_ready``,
                             ``act_ald_ready``, ``gen_busy``, ``cnt_add``,
                             ``unit_idle``
el_csr     output     soc    ``apb_pready``, ``apb_prdata``, ``apb_pslverr``,
                             ``irq``
el_csr     output     logic  ``axi_ar*``, ``evq_valid``, ``evq_event``,
                             ``cfg_*``, ``tick``, ``now``, ``init_start``,
                             ``cur_gen``, ``gen_ndfa``
el_prs     input      soc    ``s_axis_*``
el_prs     input      logic  ``pbuf_ready``
el_prs     output     soc    ``s_axis_tready``
el_prs     output     logic  ``pbuf_valid``, ``pbuf_data``, ``pbuf_keep``,
                             ``pbuf_last``, ``pbuf_port``, ``cnt_inc``,
                             ``cnt_bytes``, ``idle``
el_act     input      logic  ``evq_ready``
el_act     output     logic  ``evq_valid``, ``evq_event``, ``cnt_inc``, ``idle``
=========  =========  =====  ==================================================

The minimum input delay is 25 ps, below the 34 ps clock-to-output of a
lightly loaded ASAP7 flop at the fast corner, and the minimum output delay
of -15 ps asks the data to hold 15 ps past the edge for the receiving flop.
Both apply to every port except ``rst_n`` of a unit, so hold is checked at
every port.

Every port delay counts from the clock at the first flop of the design by
name (``-reference_pin``), not from the clock port. Before the clock tree
the two are the same. After it, the flop on the far side of a port hangs on
the same tree as the flops of the unit, so its clock comes the insertion
delay late as well. Counted from the clock port, a path from an input to a
flop lost that delay in its hold check. The first layout of el_evq found
hold slack of -64.5 ps at flops loaded from inputs, and the flow's hold
repair stopped at its buffer limit after 1,163 buffers. Counted from a flop
of the unit, the same placement has 18.9 ps of hold slack at the fast
corner before repair, and the skew between the reference flop and the
others (up to 84 ps in el_evq) is the error of the estimate.

Before placement the clock is ideal and wires have no load, so the setup
figures of section 4 are estimates and the hold figures are only
indicative, because the flow repairs hold after clock tree synthesis. The
unit figures of section 4 were taken with a fifth of the period at every
port, before these classes.

3.1 Reset
~~~~~~~~~

``rst_n`` of ``el_top`` is an SoC port in the soc class. It clears the two
flops of the reset synchronizer and gates ``s_axis_tready``,
``m_axis_tvalid`` and the three AXI valids of the master port. The
synchronizer's second flop drives ``top_rst_n``, the asynchronous reset of
the 24,983 reset flops of the units, and its release reaches a unit at the
unit's ``rst_n`` port. That port is in the reset class. Its maximum of
600 ps is the 120 ps of a registered output, 240 ps for a tree of five
levels of ``BUFx4`` at fanout eight at the slow corner, and as much again
for the wire across the block. Its minimum of 45 ps adds one buffer at the
fast corner (21 ps) to the 25 ps of the other inputs, because at least one
buffer stands between the synchronizer's flop and any unit. In a unit run
the unit's own tree is built by the flow and timed.

Recovery and removal checks are on after placement, where they count in
the setup and hold figures of every run. Before placement a reset net
driven by a cell reaches all its flops without buffers, which gives the
``top_rst_n`` net of ``el_top`` a load of nearly 25,000 pins, so the setup
and hold figures of a synthesis run time data pins only. The ``rst_n``
port itself has no driver cell, so its recovery and removal checks are
reported before placement as well, on their own lines of the summary. The
next table gives where each reset path is timed.

==================================================  ===============================  =====================================
Path                                                Checked in                       Check
==================================================  ===============================  =====================================
``rst_n`` of ``el_top`` to the synchronizer         ``make synth``                   Recovery and removal, before
                                                                                     placement
``rst_n`` of ``el_top`` to ``s_axis_tready``,       ``make synth``                   Setup and hold of a data path, before
``m_axis_tvalid`` and the AXI valids                                                 placement
Release of ``top_rst_n`` to the flops of a unit     ``make synth-unit`` and          Recovery and removal from the unit's
                                                    ``make pnr UNIT=<unit>``         ``rst_n``, before placement and
                                                                                     after routing
Release of ``top_rst_n`` across ``el_top``          No run                           None, as ``el_top`` is not laid out
                                                                                     (section 6.1)
==================================================  ===============================  =====================================

The release of ``top_rst_n`` is therefore timed after routing only in the
units that have been laid out (section 6.2), each against the reset class,
and the top-level tree that the class stands for is not built.
``make synth`` has not been run since ``rst_n`` was constrained.

4. Results
----------

The table below gives the results of ``make synth-unit UNIT=<unit>`` for the
units that were complete when it was run. Slack is the worst setup slack at
the slow corner. Cells are standard cells of the mapped netlist.

=============  ========  ======  ==========  ==========================================
Unit           Cells     Macros  Slack (ps)  Worst path (start to end)
=============  ========  ======  ==========  ==========================================
``el_act``     13,756    14      256.8       ``act_group_s2[0]`` to ``act_last_group[3]``
``el_csr``     20,959    5       368.3       Input ``apb_paddr[3]`` to
                                             ``u_counters.rd_data[23]``
``el_disp``    56,804    12      245.8       ``u_track.trk_jobs[1020]`` to
                                             ``u_track.trk_used[223]``
``el_evq``     3,549     0       330.5       Input ``cfg_ring_tail[4]`` to output
                                             ``irq_set``
``el_fcache``  328,395   782     -18,391.5   ``u_sweep.check_held0[0]`` to
                                             ``u_hold.b_word[0]``
``el_fkey``    16,062    7       293.2       Input ``cfg_hash_seed[35]`` to
                                             ``u_lane_print_high.lane_level1_s1``
``el_ftbl``    236,447   40      104.6       ``u_request.out_data[0]`` to
                                             ``u_sweep.pick_from_q[1]``
``el_pbuf``    61,087    52      207.9       ``u_rel.u_pt.g_macro.ram_read_bank_s1[0]``
                                             to ``u_rel.u_fb.out_data[25]``
``el_prs``     29,560    6       569.4       Input ``s_axis_tkeep[6]`` to
                                             ``u_eth.out_state[19]``
``el_rsm``     122,398   20      120.7       ``u_hold.wq_beats[0]`` of engine 0 to
                                             ``u_free.stack_beat[150]``
``el_tcp``     87,364    6       40.2        ``dp_flow[10]`` to
                                             ``u_park.tail_bypass``
=============  ========  ======  ==========  ==========================================

The row of ``el_disp`` was taken at commit ``fd52f9f`` (section 4.4). The row of
``el_pbuf`` was taken before its held-frame places, and the unit was not
synthesized again.
The row of ``el_fcache`` was taken at commit ``3c9fce1``, with the off-chip
hold timers. Its worst path ends in one gate that drives a read address bit
of the timer table to 512 register-file macros and to ``b_word``, 513 loads
that synthesis does not buffer, for 16.4 ns of the path. The logic ahead of
that gate takes 506 ps. The figure stands until the net is buffered or the
address is registered per group of macros (known issues).
The row of ``el_ftbl`` was taken at commit ``3c9fce1``, with 64 operations,
their lock waits, eight hold loads in flight and the lost-slot table. The
fast corner has 920.1 ps of setup slack. The hold slack before placement is
-25.0 ps at both corners, from the read tag input into the address of the
key-compare macro, as in the other units whose inputs drive a macro.
The row of ``el_tcp`` was taken at commit ``3c9fce1``, with the drop codes
of flow tracking, the count of holds queued for el_rsm and the released
segments of a blocked flow classified as in-order segments. Its worst path
runs from the flow handle of the dispatch stage to the tail bypass of the
park table, and the fast corner has 858.9 ps of setup slack.

The row of ``el_rsm`` was taken at commit ``1b213ae``, with three command
engines. The segment list of each engine registers its per-entry checks
while the scan runs, the command's end as the scan starts and the coverage
at the evaluation, and the scan reads each entry a cycle ahead. The hold
copy keeps its beats left and its burst length in flops, and the free list
registers its initialization address, so neither sum lies in front of the
write pick of ``el_rsm_axi``, whose granule compare gates the reads and
block returns of every engine. The worst path
runs from the burst length of engine 0's hold copy through the compare
with the buffer count, the write pick, that granule compare and the block
return into the spill beat of the free list. The fast corner has 920.2 ps
of setup slack. The negative path of el_fcache is listed in the known
issues.

Sections 4.5 and 4.6 describe the earlier runs of el_ftbl and el_fcache.
The row of ``el_fkey`` was taken at
commit ``15ea9aa``, where the key and the record wait beside the hash lanes
in seven ``fakeregfile_64x64`` macros. The hold figures of these runs at macro inputs (-25 ps) come from unbuffered
input ports and are repaired after clock tree synthesis.

4.1 el_act
~~~~~~~~~~

A first run gave -1,623.4 ps, with a 2,048-to-1 select of valid flops and a
forward compare in front of the entry insertion. With four reports kept for
each of the 2,048 packet ids, cleared after reset instead of a valid-bit
array, the unit gave 15,815 cells, 65 macros and -695.9 ps. That path was
one unbuffered net that drives the write address of all 64
``fakeregfile_128x64`` macros of the 397 Kbit entry RAM.

The reports sit in a pool of 260 groups behind a head table. The first run
of that design, at commit ``38d96ae``, gave 13,760 cells and 218.8 ps. The
row in the table comes from the RTL of commit ``16dc48b``, which adds the
connection epoch to the result queue and the drop record, run at commit
``78dce8f``. Its 14 macros are the head table in one ``fakeram7_2048x39``,
the pool in twelve ``fakeregfile_128x64`` and the action table in one
``fakeram7_256x256``. The worst setup path at the slow corner, 256.8 ps,
starts at the stage-2 group register and runs through the 260-way select of
the group flags, the owner check and the free-group choice to the forwarded
group register. Its last net drives the write address of the twelve pool
macros without buffers (409 ps). Placement buffers such nets, but it was
not run for this unit.
The hold figure of -25.0 ps is on the
unbuffered ``ald_data`` inputs of the action table and is repaired after
clock tree synthesis.

4.2 el_csr
~~~~~~~~~~

A first run stopped at the flow's memory check, because the read buffer of
the rule-image DMA was a flop FIFO of 32 words of 257 bits. It is now an
``el_fifo_sram``, and the unit meets timing at both corners before
placement.

4.3 el_pbuf
~~~~~~~~~~~

A first run gave 159,763 cells, 51 macros and 220.7 ps. Most of the
difference to the figure in the table was the link table, 22 Kbit of flops
in sixteen banks with a 128-to-1 read select and a write decode each. The table is now one
``fakeram7_2048x39``, which gave 56,740 cells and 261.3 ps on the path in
the table. The remaining
cells are mostly the data path of the 16 banks. Each of the three 256-bit
readers (egress and the two read ports) selects its word from 16 banks, and
each bank selects its write word from the two writers, which is about
30,000 two-input gates by count. The report's largest groups are AO21
(11,881), AND2 (7,526), OA211 (6,381), NAND2 (6,073) and buffers (6,169),
the cells of those selects. The 5,435 flops are mostly the queues of
256-bit words in front of and behind the banks. The selects are needed
because egress, payload reads and block-copy reads proceed in parallel on
different banks, which is what carries target 1's 0.95 word accesses per
cycle. The 52 macros are the 16 data banks, 32 ``fakeregfile_128x64`` for
the flow-queue and packet-state tables (2,048 entries of 13 and 17 bits in
128-entry tiles), and four ``fakeram7_2048x39`` for the link table, the free
list, the frame information and the next-packet table.

The row in the table was taken at commit ``fecf495``, where an aged read
goes ahead of ingress at the banks and at the link table. Its worst path
does not pass through the arbitration.

4.4 el_disp
~~~~~~~~~~~

A run of el_disp before its flow binding table was added gave 76,195 cells,
4 macros and 36.8 ps of setup slack from ``dfa_end`` to ``dfa_end_ready``.
Most of its gates served three selects: the per-slot counters, each with two
8-bit tag decoders and an add, the 256-way pick of finished slots with its
encoder, and the choice of one engine's 16 mirror keys for every engine
record. A second run with the flow binding gave 83,740 cells and 7 macros
(the binding table adds three ``fakeregfile_128x64``) and -1,132.1 ps of
setup slack at the slow corner, on a least-loaded engine search that
compared the 16 engine loads in a chain.

A run at commit ``0d61996``, where the search is a tree of four compare
levels with a registered result and the mirror keys sit in four
``fakeregfile_64x64`` tiles, one 224-bit row per engine, gave 66,186 cells,
11 macros and -168.6 ps of setup slack at the slow corner. All 220 negative
endpoints started at the engine report input ``dfa_end``, which arrives
333 ps into the cycle. On that path the record's packet slot named its
engine through a 256-way select, the engine's mirror valid bits and key
row were matched against the record, and the match decided the port's
ready and the updates of the mirror, the generation counts, the engine
loads and the binding table.

Engine reports now enter a two-entry queue in front of the residency
match, and the engine of each record is looked up by packet slot on the
way in, so the match starts from flops. The binding table carries the
epoch of each flow's newest range as well, which adds one
``fakeregfile_128x64``. The run of the table has no negative setup path
at either corner (214.1 ps at the slow corner, 796.9 ps at the fast
corner). Its worst path is the pick of finished packet slots, from a job
count through the ready bits and the 256-way round-robin pick to the used
bit of the released slot.

The free-slot queue of that run, 2,048 flops of slot ids in the order of
release, is now replaced by a search of the used bits of the 256 slots
(the el_disp unit document, section 2). A run at commit ``fd52f9f`` gave
56,804 cells, 12 macros and 245.8 ps of setup slack at the slow corner
(801.8 ps at the fast corner), with the same worst path as before, from a
job count through the finished-slot pick to a used bit. The change removed
10,608 cells, 1,942 of them flops, and the search has 103 flops. Its worst path, 769.2 ps at the slow corner, runs from an engine's
``dfa_ready`` through the job builder's take of a slot into the prefetched
pair, and both find-first stages have more slack than that.

The 56,804 cells contain 8,755 flops and 5,819 buffers. The next table
divides the rest by the flops whose input logic they form alone. The
input cone of every flop in the synthesized netlist was walked back to
flops, macro outputs and input ports, and a gate is counted for a group
when no other group of the table has it in its cone. A further 3,540 gates
feed more than one of these groups and are not counted in it. This count
gives the free-slot queue of the previous run 4,455 gates alone, fewer than
the cells removed, because the queue's 256-way read select fed the slot
table, the job counts and the job builder and so counts as shared.

====================================  ======  ===========  ======================================
Structure                             Flops   Gates alone  Use
====================================  ======  ===========  ======================================
free-slot search                      103     1,373        lowest free slot of each group of 16,
                                                           and a prefetched pair
job counts, used and last bits        1,536   10,368       one count per packet slot
slot engine (256 x 4)                 1,024   2,448        engine of a job end's packet slot
finished-slot pick                    256     658          round-robin pick over 256 ready bits
engine output registers (16 x 115)    1,840   6,569        one waiting job per engine, with its
                                                           leave patch
pending ranges and range intake       1,192   3,788        ranges between the read and the build
saved states of read ranges           1,232   2,591        context states with their leave
                                                           overrides
====================================  ======  ===========  ======================================

The packet slots take about a third of the cells, most of them in the job
counts. A slot holds a packet from its first range to its done record and
counts the packet's jobs, which end in any order on their engine, and the
256 slots bound the packets between the dispatcher and el_act. A slot is
handed out again as soon as it is free, not in the order of release. Done
records and match records name a packet by its packet id, so el_act does
not see the change. The engine output registers hold one job per engine,
so a busy engine never blocks the others, and each compares its job with
every leave taken.

The full-block run of section 5 found a chain through el_disp that the port
budgets of the unit runs do not show. The generation drain from el_csr
decided the context read valid in the same cycle, and the unpin operation
valid depended on the context port's ready. The unpins now wait in a
two-entry queue until their state write has been taken, pins and unpins
reach the pin port from a second two-entry queue, and the drain is
registered at the input (the el_disp unit document, sections 4 and 5). A run
of ``make synth-unit UNIT=el_disp SYN_CORES=1`` at commit ``ea8ef3c``, with
the unpin queue only, gave 56,513 cells, 12 macros and 231.7 ps of setup
slack at the slow corner. A run at commit ``ebbf2a3``, where every done
release waited while a pin was queued, gave 58,485 cells and 170.6 ps. The
run at commit ``159e1be``, where a done record waits at its output for the
pin operations queued at its release only, gave 57,034 cells, 12 macros and
185.5 ps at the slow corner (800.4 ps at the fast corner). Its worst path
runs from a job count through the finished-slot pick to a used bit.

The cut was checked on the mapped netlist of that run with OpenROAD
``report_checks -unconstrained`` between ports. It finds no path from
``dfa_ready``, ``fc_ctx_ready``, ``fc_op_ready`` or ``act_ready`` to
``fc_op_valid``, ``fc_op`` or ``fc_op_flow``, none from these readies other
than ``fc_ctx_ready`` to the outputs of the context port, none from
``gen_drain`` to ``fc_ctx_valid`` or ``fc_op_valid``, and none from any ready
or ``gen_drain`` to the engine jobs, the done records, ``gen_busy`` or
``idle``. ``fc_op_valid`` leaves a flop and arrives 117.2 ps into the cycle.
Two kinds of path between ports remain. ``fc_ctx_valid`` depends on
``dfa_end_valid`` and ``dfa_end`` (arrival 629.4 ps), since a leave offered
by the engines holds context reads back, and on ``gen_ndfa`` (563.2 ps).
``dfa_end_ready`` depends on ``dfa_ready`` (627.8 ps), since a leave is not
taken in the cycle its stream's job is taken.

4.5 el_ftbl
~~~~~~~~~~~

The first run, at commit ``01a0a0d``, gave 108,539 cells, 34 macros and
-269.7 ps from the read tag to the operation slots. A run at commit
``266a92e``, before the changes below, gave 126,435 cells, 38 macros and
-448.7 ps, with 978 endpoints below zero. The DRAM address registers were
worst (-448.7 ps), because each address was its base plus
an offset in a ripple adder behind the round-robin arbiter, the index of
its grant and the source select. The operation phases updated through the
arbiter index followed (-169.1 ps), then the read tag selecting the fields
that update the operation slots (-117.4 ps) and the answer arbiter
(-93.3 ps). The shared round-robin arbiter finds its grant with a carry
chain over its 32 requests.

The unit now has two read-data stages, so the beat is compared in the
first and the operation is updated in the second. The read, write and
answer picks find the first request with a prefix OR of doubling shifts
and work on requests registered a cycle earlier, and an issued address
updates its operation through a one-hot take. The picked source waits in a
pick register, and its base is added there by a carry-select adder of 8-bit
blocks before the address register of the port. The free operation and the
inserts waiting for the kick-out engine and for the refusal check are
picked one cycle ahead. A run at commit ``5896bfd``, with the adders after
the source select but in the same cycle as the pick, gave 134,309 cells,
40 macros and -351.6 ps, from the write pick through the slot select and
the adder. The run of the table, at commit ``1e7ff0c``, has no negative
setup path at either corner (214.7 ps at the slow corner, 908.9 ps at the
fast corner), and its worst path is now the early pick of the free
operation. The later commit ``8799c85`` adds one select on the write of the
signature copies and was not synthesized again.

4.6 el_fcache
~~~~~~~~~~~~~

The first run gave 177,897 cells, 191 macros and -1,296.9 ps, from the set
field of the operation in L3 through the forwarding of the tag word, the
way compares, the choice of the owner and the table request record to the
L2 write record. The pipeline now compares every key and fingerprint in
each of its sources before the forwarding select, registers the set match
of L2 against L3 a cycle early, completes the table requests and the packet
field of the commands in L3, selects only the list fields of the owner that
a lookup joins after the compares, looks up the successor of a replaying
list's head in L1, and finds the least recent way by pairwise compares. A
run at commit ``b6eff88`` with these changes gave 215,820 cells, 190 macros
and -249.6 ps, and no path through the L2 decision was negative. Its 790
negative endpoints came from three places: the set field of L3, which
reached 104 write-address pins of the tag and key macros through the
invalidation select; the ``now`` input, which arrives a fifth of the period
late, through the 32-bit age subtracts of the sweep into the hold-timer
RAM; and the count of free miss entries, an adder over 32 flags in front of
the issue pick and ``fkey_ready``. The write addresses now come from flops
of their own, the time and timeouts are registered, and the free-entry
counts are registers. A run at commit ``9ce571a`` gave 215,656 cells and
-154.0 ps with 513 negative endpoints: 512 write data pins of the
hold-timer RAM, reached from its own read data through the 16-to-1 row
select and the age subtract, and ``fkey_ready`` from the issue register
through the credits and the issue pick (-88.5 ps). The sweep now registers
the watch word before the subtracts, and the credits pick between two
compares by the operation in L1, which gave the run at commit ``29491ba``.

That run has one negative endpoint, ``fkey_ready`` at -30.3 ps. Its path
runs from the issue register through the credits and the issue priority
chain, and the output delay of a fifth of the period leaves it 1,333.6 ps.
The cells grew by 38,060 over the first run. The compares in every source and
the list selects of every owner a lookup can join add to them, and so does
the queue of el_rsm records that the context store gained in the same
period, so not all of the growth comes from the changes above. The 190
macros are the tags and keys (104), the hold timers (32), the context
banks (16), the fill data and victim data (8 each), the miss-entry and
victim keys (6 each), the request queue (7) and the wait-list records (3).
The request queue of 72 entries still takes 128-deep tiles, and the victim
RAMs of 24 entries 64-deep ones, so trimming them saved no macro; the
response queue moved to flops and saved one.

The run at commit ``29491ba`` gave 215,957 cells and one negative endpoint,
``fkey_ready`` at -30.3 ps, from the issue register through the credits and
the issue priority chain. ``fkey_ready`` now comes from a flop, and an
el_fkey lookup that is accepted but not issued in its cycle waits in a
holding register (the el_fcache unit document, section 3.2). The run at commit
``83b12ba`` gave 219,349 cells and 190 macros.
``fkey_ready`` has 1,075.4 ps of slack, on a path from the tag
invalidation counter. The worst setup slack is -178.7 ps, with -89,879 ps
of total negative slack over 512 endpoints, all of them write data pins of
the hold-timer RAM. The path runs from the registered time through the
32-bit age subtract and compare of the sweep and the select of the
first-seen time into the write data. Its last gate drives the same bit of
16 macro rows (80 fF) unbuffered and takes 531.6 ps of the path, so the
figure depends on how the flow buffers that net. It is the sweep age
path that an earlier trial of the credits reached at -34.8 ps. Outside the
hold-timer RAM no endpoint is negative. The next worst are the output
``ftbl_age_ready`` at 44.5 ps, from the issue register through the issue
pick, and the L2 decision at 74.7 ps. The fast corner has 717.0 ps of setup
slack, and its worst hold slack is -2.3 ps at the write data of the request
queue RAM.

The sweep now writes the hold-timer RAM from a register a cycle later
(the el_fcache unit document, section 9). The run at commit ``dcacdbe`` gave
the row in the table, 219,811 cells and 190 macros. No path of the sweep is
negative. The write data of the hold-timer RAM has 1,232.4 ps of slack from
its register, and the worst path from the registered time, through the age
subtract and compare into the timer queue, has 148.9 ps. The worst setup
slack is -11.9 ps, and it is also the total negative slack, at one
endpoint, the output ``ftbl_age_ready``. The path runs from the issue
register through the issue pick, and an inverter on it drives 16 loads
(35 fF) unbuffered for 238.8 ps. The same output had 44.5 ps at commit
``83b12ba``, and el_fcache_issue did not change between the two runs, so
the difference comes from the mapping of the unit as a whole. The next
worst endpoints are registers of the L2 decision, from 0.5 ps. The fast
corner has 713.9 ps of setup slack, and its worst hold slack is still
-2.3 ps at the write data of the request queue RAM.

4.7 el_dfa
~~~~~~~~~~

The unit was synthesized with two of its 16 engines, by the command below,
with the engines and their patch decode kept as modules. The other sizes
(four contexts, 64 rule banks) are the default ones.

.. code-block:: text

   make synth-unit UNIT=el_dfa SYN_CORES=1 SYNTH_HIERARCHICAL=1 \
        SYNTH_MINIMUM_KEEP_SIZE=20000 \
        "SYNTH_SLANG_ARGS=--unroll-limit=16384 -G ENGINES=2"

The result is given in the next table, per module of the netlist.

==========================  ========  ======  ======
Module                      Cells     Flops   Macros
==========================  ========  ======  ======
engine (each of two)        91,451    15,690  4
patch decode (each of two)  35,543    0       0
rule memory and crossbar    71,809    1,659   64
top level                   1,364     433     0
whole unit                  326,574   33,472  72
==========================  ========  ======  ======

The worst setup slack is 421.0 ps at the slow corner and 774.6 ps at the
fast corner, so no setup path is negative at this size. The worst path runs
from the job input of an engine to its output queue of match records. Hold
at the macro inputs (-25 ps) comes from unbuffered input ports, as for the
other units. An engine with its patch decode is about 127,000 cells and
15,690 flops, most of them the transition sets and start flags of its four
contexts (9,216 bits). At 16 engines the unit is therefore about two
million cells. The paths that grow with the number of engines are the bank
arbiters (16 requesters instead of two), the same-word compares between
engines and the grant back to each engine, so the reduced run does not show
whether they meet 600 MHz at full size.

The full-block run of section 5 found 1,467 negative endpoints in el_dfa,
worst -517.0 ps, from the root write register of ``el_dfa_rmem`` to the
write enables of the root macros of all 16 engines. Each engine now writes
its root store from a register of its own inside the engine
(the el_dfa unit document, section 2). A first version held a register per
group of four engines and one per engine in ``el_dfa`` itself. Its run with
four engines, at commit ``d69662f``, showed that Yosys merges equal
registers of one module, so one flop drove the write enables of every root
macro again, through an inverter of 526.2 ps (1,014.1 ps of slack at four
engines). The run at commit ``34202e4``, by the command above with ``-G
ENGINES=4``, gave the figures in the next table.

===========================  ================  ======  ======
Module                       Cells             Flops   Macros
===========================  ================  ======  ======
engine (each of four)        91,604 to 93,339  15,953  4
patch decode (each of four)  35,427 to 35,458  0       0
rule memory and crossbar     131,418           1,799   64
top level                    2,136             444     0
whole unit                   644,379           66,055  80
===========================  ================  ======  ======

The worst setup slack is 424.1 ps at the slow corner, from the job input of
an engine to its output queue, and 803.9 ps at the fast corner, and no
setup endpoint is negative. The engine's root write register reaches the
write enable of its four root macros with 1,396.8 ps of slack at the slow
corner (1,523.4 ps at the fast corner), through one inverter of 143.5 ps.
The register of ``el_dfa_rmem`` reaches the engine registers with 1,280.4
ps. The other broadcasts to the engines were timed in the same netlist. The
header flops have 828.0 ps of slack on their worst path and the payload
response register 1,179.6 ps. The 263 flops of the root write register add
1.7% to an engine's flops. The grant and the read data of the rule memory
were left as they are, because a register on either would add a cycle to
the three-stage read of every lookup. A run at 16 engines
was not made, so the paths that grow with the engine count are still timed
only in the full-block run of section 5, before this change.

The copies exist only while every engine stays a module of its own,
because Yosys merges equal registers inside one module. A Yosys run of
el_dfa with two engines, through ``proc``, ``flatten`` and ``opt_merge``,
left one driver for ``root_we_s1`` of both engines, and one per engine when
the engine modules were kept. ``syn/config.mk`` therefore names every engine
module in ``SYNTH_KEEP_MODULES`` for ``el_top`` and for el_dfa on its own
(the engine count follows ``-G ENGINES``), so the engines are kept in flat
and hierarchical runs alike, whatever their size. ``make synth`` and ``make
synth-unit UNIT=el_dfa`` then run ``syn/dfa_root_check.tcl`` on the mapped
netlist. It walks back from the write enable of every root macro through
combinational cells to the flops that drive it, and fails unless it finds
the root macros of every engine and each engine's macros are driven by
flops of that engine only. On two small netlists written for the purpose,
one with a flop per engine and one with the flops merged, it passed the
first and failed the second. It has not yet run on a synthesized el_dfa or
``el_top``.

5. Full block
-------------

``make synth`` on ``el_top`` at commit ``9fd9138`` completed in 110 minutes
on four cores, with a peak of about 6 GB. ``syn/config.mk`` keeps the modules
of ``el_top`` above 20,000 gate equivalents as modules of their own
(``SYNTH_HIERARCHICAL``), so that ABC maps one module at a time, and
flattens the rest into their parents. The run gave 3,219,386 standard cells,
466 macros and 778,030 um2 of cell and macro area. Its setup slack at the
slow corner is -591.7 ps, with 10,699 endpoints negative and a total
negative slack of -2,021,654 ps. The fast corner has no negative setup
path (581.0 ps), and its hold slack is -2.3 ps on macro write data, which
the flow repairs after clock tree synthesis.

The cells, flops and macros of each unit's kept modules are given in the
next table, with the RAM wrappers kept inside them. Modules below the keep
size (``el_act``, ``el_evq``, ``el_fkey``, the top modules of ``el_fcache``,
``el_pbuf``, ``el_rsm`` and ``el_dfa``, and the port logic of ``el_top``)
are flattened into ``el_top`` and counted in its row, apart from their
macros, which keep their unit.

==============  ==========  =======  ======  =========================================
Unit            Cells       Flops    Macros  Kept modules
==============  ==========  =======  ======  =========================================
``el_dfa``      2,526,820   253,679  128     16 engines (1,451,986 cells), their patch
                                             decodes (566,253) and ``el_dfa_rmem``
                                             (508,517)
``el_fcache``   204,749     22,986   190     context store 105,979, ownership
                                             35,543, L2 24,778, pipe 24,222, RAM
                                             wrappers 14,211
``el_ftbl``     139,902     15,258   40      top 49,465, operations 38,997, locks
                                             20,728, kick 13,658, write data 9,801,
                                             responses 7,253
``el_disp``     69,121      10,736   12      top 25,470, tracking 43,651
``el_tcp``      56,627      9,012    0
``el_rsm``      37,918      2,875    12      list 19,895, control 9,146, compare
                                             8,877
``el_pbuf``     35,635      104      52      banks 34,541 and RAM wrappers
``el_prs``      29,805      5,937    6
``el_csr``      19,935      2,947    5       counters 16,276 and the DMA read buffer
``el_act``      741         2        14      pool RAM wrapper
``el_fkey``     9           0        7       key delay RAM wrapper
``el_top``      98,590      19,098   0       flattened modules and port logic
Total           3,219,852   342,634  466
==============  ==========  =======  ======  =========================================

The 16 engines and their patch decodes take 63% of the cells, about 126,000
per engine, and 74% of the flops, most of them the transition sets and
start flags that every engine reads in parallel in each cycle
(the microarchitecture, flop arrays). The cost of the scan path is set
by the engine count.

The endpoints with negative setup slack are divided by unit in the next
table (``el_unit_slack_synth.txt`` of the same run).

==========  ==========  =========  ==================================================
Unit        Worst (ps)  Endpoints  Worst path (start to end)
==========  ==========  =========  ==================================================
el_fcache   -591.7      1,874      ``u_pipe.l3_valid`` to ``u_pipe.u_l2.w_own_we``
el_disp     -573.3      1,952      ``u_csr.u_dma.cur_gen`` to ``eng_load[59]``
el_dfa      -517.0      1,467      ``u_rmem.root_we`` to the root macros' write
                                   enables of all 16 engines
el_prs      -440.0      829        ``u_csr.u_dma.cur_gen`` to
                                   ``u_desc_fifo.out_data[100]``
el_fkey     -380.8      2,581      ``u_csr.u_dma.cur_gen`` to the read enable of the
                                   key delay RAM
el_tcp      -284.7      863        ``u_csr.u_dma.cur_gen`` to
                                   ``u_out.u_fcq.out_data[317]``
el_pbuf     -231.6      46         ``u_egress.eg_word_index[4]`` to
                                   ``pbuf_avail[11]``
el_csr      -214.3      27         ``u_dma.u_read_buffer`` output to
                                   ``u_dma.dma_bad_read``
el_rsm      -144.5      289        ``u_ctl.cmd_pkt[40]`` to ``u_ctl.refuse``
el_ftbl     -101.3      771        ``u_request.out_data[1]`` to
                                   ``u_lock.kick_bucket_q[0][13]``
==========  ==========  =========  ==================================================

The unit runs of section 4 give every port a budget of a fifth of the
period on each side, and most of the new negative paths are chains through
several units that this budget does not see. The worst of them runs from the
current generation register of ``el_csr`` through the generation drain into
el_disp's context read valid, through the port logic of el_fcache's
context store into its ready, back into el_disp, whose unpin operation
valid depends on that ready in the same cycle, and through el_fcache's
port arbitration into the lookup ready of ``el_fkey`` and ``el_prs`` and
the operation ready of ``el_tcp``. A valid that depends on another port's
ready in the same cycle is the fault, and the chain is cut in el_disp. The
root write of ``el_dfa_rmem`` drives the root macros of all 16 engines from
one flop, which the two-engine run of section 4.7 could not show.
Inside el_fcache the worst path crosses the kept modules ``el_fcache_pipe``,
``el_fcache_own`` and ``el_fcache_l2``, which ABC maps apart, so it is
longer than in the unit run.

A second run at commit ``42d4e0f``, after el_fcache's lookup ready came
from a flop and el_tcp's compares moved a cycle ahead, but before the
el_disp and el_dfa changes named above, gave 3,217,030 cells and 466
macros, -527.2 ps at the slow corner, 7,401 negative endpoints and a total
negative slack of -1,171,837 ps. el_fkey and el_prs have no negative
endpoint in it. The next table gives the units that still have one.

==========  ==========  =========  ==================================================
Unit        Worst (ps)  Endpoints  Worst path (start to end)
==========  ==========  =========  ==================================================
el_fcache   -527.2      1,418      ``u_pipe.l3_valid`` to ``u_pipe.u_l2.w_own_fp[12]``
el_dfa      -517.0      1,468      ``u_rmem.root_we`` to the root macros' write
                                   enables
el_disp     -507.2      1,950      ``u_csr.u_dma.cur_gen`` to ``eng_load[11]``
el_tcp      -293.2      862        ``u_csr.u_dma.cur_gen`` to
                                   ``u_out.u_fcq.out_data[100]``
el_pbuf     -246.2      150        ``u_egress.eg_word_index[4]`` to
                                   ``pbuf_avail[11]``
el_rsm      -194.4      732        ``u_ctl.u_hold.frame_words[1]`` to
                                   ``u_ctl.u_rel.blk_open[5]``
el_csr      -183.2      54         ``u_dma.u_read_buffer`` output to
                                   ``u_dma.dma_state[1]``
el_ftbl     -80.0       767        ``u_request.out_data[0]`` to
                                   ``u_lock.kick_bucket_q[0][13]``
==========  ==========  =========  ==================================================

The el_disp and el_tcp rows are the chain that el_disp now cuts, and the
el_dfa row is the broadcast that each engine now registers. Neither fix
has been through a full-block run.

6. Layout
---------

6.1 Whole block
~~~~~~~~~~~~~~~

The whole block cannot be placed and routed on the project's machines,
which have 24 GiB of memory shared between users, and ``make pnr`` refuses
``el_top`` for that reason. The estimate in the next table scales the flow's
own figures on ASAP7 to the 3,219,386 cells and 466 macros of section 5,
linearly, which is the most favourable assumption for the router.

====================================  ====================  =================
Flow figure                           Scaled to el_top      Limit
====================================  ====================  =================
60,000 cells take 18 GB               966 GB                24 GiB (25.8 GB)
20,000 cells take 9 GB, 60,000 take   729 GB                24 GiB (25.8 GB)
18 GB (a line through both)
About 30,000 cells route in an hour   107 hours of routing  A few hours
====================================  ====================  =================

Memory alone is 28 to 37 times the machine, so the run was not started.
The unit runs of section 6.2 agree with these figures: el_evq, 5,798 cells
after layout, peaked at 4.1 GB, el_fkey at 19,729 cells at 7.5 GB and
el_prs at 35,584 cells at 12.1 GB.
The block is laid out unit by unit instead, at full size, with the port
budgets of section 3. el_dfa, at about two million cells, cannot be laid
out whole either, and its engine would have to be laid out on its own.

6.2 Units
~~~~~~~~~

``make pnr UNIT=<unit>`` lays a unit out at full size, with two threads
by default (``SYN_CORES=2``) and the port budgets of section 3. Pins are placed on M4
and M5, two tracks apart. el_evq has about 1,800 port bits on 3,549 cells,
so its core is sized at 10% utilization (a die of 70.8 um), and the other
units use 40%. The next table gives the routed figures of ``el_pnr.txt``.
Cells include the tap, buffer and clock tree cells added by the flow but
not the fill cells, and utilization is the cell and macro area over the
core area.

The el_evq figures were taken at commit ``3580610`` and the el_csr
figures at commit ``c80d66f``, both with four threads. The el_fkey and
el_prs figures were taken at commit ``f7bac78``, with three threads each
and both runs side by side. Every run used the reset class of section 3
and the sign-off rules of section 2 on the current RTL of its unit, and
``make pnr`` passes for all four.

==================================  ============  ============  ============  ============
Figure                              ``el_evq``    ``el_csr``    ``el_fkey``   ``el_prs``
==================================  ============  ============  ============  ============
Commit                              ``3580610``   ``c80d66f``   ``f7bac78``   ``f7bac78``
Setup slack, slow corner (ps)       430.0         31.2          302.1         421.6
Hold slack, slow corner (ps)        41.9          44.2          31.4          23.1
Setup slack, fast corner (ps)       715.6         578.7         906.5         710.4
Hold slack, fast corner (ps)        28.9          14.4          21.3          19.8
Recovery slack, slow corner (ps)    829.0         598.1         932.3         656.7
Removal slack, slow corner (ps)     49.5          127.3         31.4          23.1
Recovery slack, fast corner (ps)    943.3         813.6         1,005.2       862.0
Removal slack, fast corner (ps)     36.9          79.3          30.6          30.0
Router violations                   0             0             0             0
Unrouted nets                       0             0             0             0
Standard cells                      5,798         29,211        19,729        35,584
Macros                              0             5             7             6
Cell area (um2)                     583.2         3,625.7       2,700.0       5,091.3
Macro area (um2)                    0             1,170.4       1,638.6       1,404.5
Core area (um2)                     4,422.4       10,660.1      10,115.3      15,587.0
Die area (um2)                      4,993.8       11,544.0      10,979.9      16,648.0
Utilization (%)                     13.2          45.0          42.9          41.7
Run time of the stages (min)        32.3          95.3          81.1          130.5
Peak memory (MB)                    4,075         9,865         7,493         12,074
``make pnr``                        passes        passes        passes        passes
==================================  ============  ============  ============  ============

The hold figures include the removal checks, which set the slow-corner
figure of el_fkey and el_prs. Against the area budgets of the
microarchitecture (section 3.9), el_fkey takes 4,338.6 um2 of cells and
macros for a budget of 4,264 um2, 1.7% over, el_prs 6,495.8 um2 for
5,865 um2, 10.8% over, and el_evq 583.2 um2 for 467 um2, 25% over. The
routed cell area includes the tap, hold buffer and clock tree cells, which
the budget does not count separately. el_csr takes 4,796.1 um2 for a
budget of 5,719 um2, 16% under.

el_evq has no total negative slack left at either corner. Its worst setup
path at the slow corner runs from the input ``axi_wready`` (logic class,
630 ps) to the AXI write data register, and the worst hold path at the fast
corner from ``cfg_irq_holdoff[4]`` to the holdoff counter. The worst
recovery path ends at a set pin of the source arbiter's mask and the worst
removal path at a clear pin of the holdoff counter, both behind the reset
tree that the flow built from ``rst_n``. Before placement, with the port
driving every reset flop without buffers, the removal slack at the slow
corner was 2.2 ps. The detailed router took six passes (1,320, 110, 37, 1,
1 and 0 violations) in 25.5 minutes, and detailed routing was the stage
with the peak memory. The whole run took 33 minutes on a machine at a load
average of about 18.

Two earlier runs of el_evq did not finish. The first, at 40% utilization
with pins one track apart and port delays counted from the clock port,
stopped in clock tree synthesis, where the hold repair of the inputs
reached the flow's buffer limit (section 3). The second, at 10% with pins
one track apart, was stopped in detailed routing with two spacing
violations left after five passes, both between the ``clk`` pin and a
neighbouring event pin on M5 at the top edge of the die.

el_csr (21,343 cells after synthesis, a die of 107.4 um) has its worst
setup path at the slow corner from the input ``cnt_add`` (logic class,
630 ps) into a low counter word, with 31.2 ps to spare. Its worst hold path
at the fast corner runs from the read buffer's ready flop to the write
enable of one of its ``fakeregfile_64x64`` macros. The flow inserted 1,766
hold buffers after clock tree synthesis and 604 after global routing. The
worst recovery and removal paths end at the counters. The detailed router
took eight passes (7,380, 841, 609, 30, 9, 5, 5 and 0 violations) in 62
minutes, with a peak of 9.9 GB. The whole run took 97 minutes on a machine
at a load average of about 16.

el_fkey (a die of 104.8 um) has its worst setup path at the slow corner
from the input ``cfg_hash_seed`` (reg class) into the fourth level of the
fingerprint reduction, and its worst removal path ends at the valid flags
of the key delay. Its worst data hold path at the slow corner runs from
the input ``prs_desc`` into the first key stage. The flow inserted 1,058
hold buffers after clock tree synthesis and 107 after global routing, with
the 20 ps hold margin of ``syn/config.mk`` (``HOLD_SLACK_MARGIN``), which
covers the 50 ps hold time of the key delay macros and the clock skew
toward them once the routed parasitics replace the estimates. The
detailed router took six passes (432, 183, 8, 3, 3 and 0 violations).

el_prs (a die of 129.0 um) has its worst setup path at the slow corner
from the input ``pbuf_ready`` into the output register of the beat queue,
and its worst removal path ends at the byte counter. Its worst data hold
path at the slow corner runs from the input ``cfg_ingress_open`` to the
ready flop of the input port. The flow inserted 473 hold buffers after
clock tree synthesis and 3 after global routing. The detailed router took
five passes (8,601, 803, 423, 11 and 0 violations) with a peak of 12.1 GB.

6.3 Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~~~~~

``make test-gl-evq`` builds the el_evq unit test in Verilator with the
routed netlist (``6_final.v``) and the platform's cell models of
``verilog/stdcell``, with unknown values made random
(``--x-initial unique``), and runs it at the seeds of ``test-evq-ring`` and
``test-evq-axi-err``. The unit's ring checker is bound to parameters of the
RTL module and is left out. Both runs pass on the netlist of commit
``3580610``, with the figures below.

=====================  ==============================  ============================
Seed                   Routed netlist                  RTL (``make test-evq-*``)
=====================  ==============================  ============================
11                     91 records checked, 509 lost    76 records checked, 524 lost
12 with ``+errors``    111 checked, 454 lost, 35 lost  131 checked, 431 lost, 38
                       by 14 error responses           lost by 11 error responses
=====================  ==============================  ============================

The counts differ because the testbench draws its stimulus in several
processes from one random stream, and the two builds run those processes
in another order. The netlist itself behaves as the RTL. A copy of the
testbench that drives the RTL and the routed netlist side by side from the
same stimulus found no difference at any output in any cycle at both seeds
(the ready, valid, ``irq_set``, ``idle``, ``ring_head`` and ``cnt_inc``
outputs, and the address and data while their valid is set). With the
netlist's interrupt threshold raised by one, the same comparison reported
differences from cycle 48 on. That copy of the testbench was a one-off
check and is not part of the project.

``make test-gl-evq-reset`` starts the routed netlist in Icarus Verilog with
the same cell models, where every flop begins unknown. It holds reset for
four cycles and runs eight more with every valid low, and checks at each
cycle that the 33 bits of the control outputs (the five readies,
``axi_awvalid``, ``axi_wvalid``, ``axi_wlast``, ``axi_bready``,
``ring_head``, ``irq_set``, ``cnt_inc`` and ``idle``) are known, and that
the unit is idle at ring head 0 afterwards. It passes. The address and data
outputs stay unknown, as their flops have no reset.

7. What was not run
-------------------

``make synth-unit UNIT=el_dfa SYN_CORES=1`` has not completed at full
size, so section 4.7 gives a run at reduced size only, and section 5 gives
el_dfa at full size inside ``el_top``. A flat run was stopped after 43 minutes in the
coarse optimization passes, with Yosys at 6.5 GB. A run with
``SYNTH_HIERARCHICAL=1`` and ``SYNTH_MINIMUM_KEEP_SIZE=20000`` kept
``el_dfa``, each of the 16 engines and each engine's patch decode as
modules of their own, each mapped by ABC on its own. The frontend makes a
module per instance, so ABC ran 33 times; the run was killed (signal 9)
after 70 minutes, in the 22nd, at a peak of 4.6 GB, while the machine ran
out of memory. Its cells, flops, slack and worst path are therefore not
known at full size.

Of the units, el_evq, el_csr, el_fkey and el_prs have been laid out
(section 6.2), and all four pass ``make pnr``. el_act, el_disp, el_tcp,
el_ftbl, el_rsm, el_pbuf and el_fcache were not laid out, and neither was
el_dfa, which is too large (section 6.1). ``make pnr`` was not run on ``el_top``. The unit
figures of section 4 were taken with a fifth of the period at every port
and were not repeated with the budgets of section 3. The full-block runs of
section 5 were made at commits ``9fd9138`` and ``42d4e0f``; the el_disp and
el_dfa fixes that followed them have been timed in unit runs only.

Three later ``make synth`` runs of the whole block did not complete. The
first was stopped in ABC after about three hours. The second, at commit
``efe4cb6`` with ``SYN_CORES=4``, ran beside simulations and a unit layout
at a load average of 12 to 34 and was stopped after 3 hours 17 minutes,
still in the technology mapping of Yosys's ``synth`` pass with 6.2 GB,
before ABC. A third, at commit ``e2271c1`` with ``SYN_CORES=4``, ran
beside simulations, mutant runs and the el_fkey layout at a load average of
3 to 18. The frontend took 22 minutes and Yosys's ``synth`` passes about 2
hours 10 minutes, and ABC then mapped the kept modules one at a time on one
core: ``el_act``, the counters of el_csr and the first el_dfa engine in
about 25 minutes, the engine alone about 10. With more than 50 kept
modules, 16 of them engines, ABC would have needed several more hours, and
the run was stopped after 2 hours 58 minutes in the fourth module, at a
peak of 6.7 GB. The first full-block run took 110 minutes on four cores of
a less loaded machine. A whole-block run therefore needs the machine to
itself, and no whole-block figure exists after commit ``42d4e0f``. The
root-write check of section 4.7 has not run on a whole-block netlist for
the same reason.
