.. ============================================================================
.. rsm.rst : reassembly store
.. ============================================================================

Reassembly store (el_rsm)
=========================

1. Design
---------

``el_rsm`` keeps the TCP segments that arrive ahead of a gap in DRAM and
hands them back to ``el_tcp`` once the gap is filled. A held segment is the
whole frame, copied from ``el_pbuf`` into one 2 KiB block. Each flow has a
64-byte segment list in DRAM, indexed by its slot, with up to eight entries
sorted by sequence number within each direction. Free blocks live on a stack
in DRAM with a 32-entry cache on chip.

The unit has four parts. ``el_rsm_ctl`` runs one command at a time and holds
a 32-word data buffer (``el_fifo_sram``) that carries block data in either
direction. ``el_rsm_list`` holds the list record of the current command and
does the insert and the release scan. ``el_rsm_free`` owns the free-block
cache, the stack top and the stack initialization. ``el_rsm_axi`` merges the
DRAM requests onto the client port and keeps the pending-write table.

Commands are processed in arrival order and one at a time, since the hold
path is off the line-rate path. The block transfers inside a command are
pipelined in bursts of up to 16 beats.

2. Ports
--------

The ports are those of the ``u_rsm`` instance in ``el_top``. They are listed
by group in the following table.

=============================  =========  =====================================================
Group                          Direction  Use
=============================  =========  =====================================================
``tcp_*``                      in         commands (op, packet record, flow, slot, sequence)
``fc_valid``, ``fc_pkt``,      out        re-injected and refused records to ``el_fcache``
``fc_flow``
``fc_op_*``                    out        PIN and UNPIN of the flow during a release
``pbuf_rd_*``, ``pbuf_rsp_*``  out/in     reads of a held frame's words and cell chain
``pbuf_wr_*``, ``pbuf_id*``    out/in     re-injected frame words and the new packet id
``pbuf_vd_*``                  out        free of a held or refused frame's cells
``axi_*``                      out/in     client 1 of ``el_axi_arb``
``evq_*``                      out        unused, ``evq_valid`` stays low
``cfg_*``, ``init_*``          in/out     base addresses, block count, stack build
``cnt_inc[2:0]``               out        HELD, HOLD_REFUSED, RELEASED strobes
``idle``                       out        no command, no DRAM transaction open
=============================  =========  =====================================================

3. Commands
-----------

3.1 HOLD
~~~~~~~~

The segment is described by the packet record (id, length, port, direction,
payload offset and length, flags) and by ``tcp_seq``. The list record is
read, or taken as empty when the record's aux count is zero (section 3.5).
The segment is then handled as follows, in this order of checks.

==================================================  ============================================
Condition                                           Handling
==================================================  ============================================
same direction, sequence and payload length as a    dropped silently, the first copy stays; the
held entry                                          cells are freed
eight entries held, frame above 2,016 bytes, or no  refused: the cells are freed, HOLD_REFUSED is
free block                                          counted and a HOLD_NAK record is sent
otherwise                                           stored: block written, entry inserted, cells
                                                    freed, HELD counted
==================================================  ============================================

A stored segment pops a block from the cache (waiting for a refill when the
cache is empty and the stack is not), writes the segment header and the
frame words to the block, frees the frame's cells with ``pbuf_vd``, and then
writes the whole list record with the new entry in place. The HOLD_NAK
record is the command's packet record with ptype HOLD_NAK and aux set to the
held count and lowest held sequence number of the direction.

3.2 RELEASE and SKIP
~~~~~~~~~~~~~~~~~~~~

RELEASE carries the new expected sequence number of the direction given by
the record's dir bit. The entries of that direction are taken in list order
while each starts at or before the expected number, which then moves to the
end of the entry when that lies further on. SKIP takes every entry of the
direction. The new list record is written first. When entries were taken,
``fc_op`` PIN is sent, then each taken entry is read back from DRAM, written
into ``el_pbuf``, and re-injected as a REINJECT record with the id that
``el_pbuf`` returned. A block goes back to the free cache only after its
record has been accepted on ``fc_*``, and RELEASED is counted at the same
time. UNPIN follows the last record.

3.3 FREE
~~~~~~~~

FREE drops every entry of the record's direction, returns their blocks to
the cache and writes the list record without them. No record is sent. A
command with nothing to release or free only rewrites the list record.

3.4 Re-injected record
~~~~~~~~~~~~~~~~~~~~~~

The record is rebuilt from the segment header, as listed in the following
table. Fields that are not listed are zero.

================  ==============================================================
Field             Value
================  ==============================================================
id                packet id returned by ``el_pbuf``
len, port, dir    from the segment header
poff, plen, seq   from the segment header
flags             from the segment header
ack               zero, because the segment header has no field for it
ptype             REINJECT
aux               last record of the command: last flag, count and lowest
                  sequence number of the entries of the direction still held;
                  other records: zero
================  ==============================================================

3.5 Contract with el_tcp
~~~~~~~~~~~~~~~~~~~~~~~~

List records are never cleared by the hardware. The unit therefore relies on
these rules from ``el_tcp``:

* a HOLD carries in its aux count field the number of segments the flow
  holds in both directions before this one, and zero only when the flow
  holds none, in which case the list record is written whole without being
  read;
* RELEASE, SKIP and FREE are sent only for a flow that holds segments;
* a RELEASE names an expected number that reaches at least one held entry,
  because a RELEASE that takes nothing sends no record and so cannot clear
  the flow's park state;
* the flow handle stays valid while a command is queued; ``el_rsm`` pins it
  only from the start of a release.

4. DRAM use
-----------

4.1 Layouts and requests
~~~~~~~~~~~~~~~~~~~~~~~~

The block, list and stack layouts are those of the interface specification,
section 3.3. Block ``b`` is at ``BLOCK_BASE + 2048b``, the list of slot
``s`` at ``LIST_BASE + 64s`` and stack entry ``k`` at ``STACK_BASE + 4k``.
The list entry has a 15-bit block field, so BLOCKS must not exceed 32,768.
The requests of the unit are listed in the following table.

================  ===========  =====================================================
Request           Tag          Bursts
================  ===========  =====================================================
block write       0            header and frame words, up to 16 beats each
block read        2            first burst sized from the payload length plus 96
                               header bytes, the rest after the header arrives;
                               beats past the frame are discarded
list read         0            2 beats
list write        0            2 beats
stack build       0            up to 16 beats at 512-byte boundaries
stack spill       0            1 beat of eight entries
stack refill      1            1 beat of up to eight entries
================  ===========  =====================================================

Every burst stays within one 2 KiB block, list record or stack beat, so no
burst crosses 4 KiB. A read is issued only when the data buffer has room for
all its beats, so ``axi_rready`` is always high and the shared response
queue of ``el_axi_arb`` never waits on this unit. The copy from ``el_pbuf``
issues a word read only when the buffer has room for its response, and a
block write burst starts only when all its beats are in the buffer.

4.2 Pending-write table
~~~~~~~~~~~~~~~~~~~~~~~

All writes use one tag, so their responses return in issue order. The table
is a queue of 16 entries, each holding the 2 KiB granule of one write from
its address handshake to its response. A read whose granule matches a queued
write, the write being presented, or the write being loaded in the same
cycle, waits. The compare is coarse: a list read can wait for the write of
another list record in the same granule, which costs time only. A write is
held back while the table is full.

5. Free-block cache and initialization
--------------------------------------

On ``init_start`` the unit writes index ``k`` at stack position ``k`` for
every block, eight entries per beat, in bursts of up to 16 beats. The last
beat may carry indices past BLOCKS, which are never read. When every write
response has returned, ``init_done`` pulses and commands are accepted. The
stack top is then BLOCKS and the cache is empty.

The cache is a last-in first-out array of 32 block indices in flops. Below
eight entries it refills one stack beat. The first refill takes only the
entries below the top when BLOCKS is not a multiple of eight, so the top
stays aligned to a beat afterwards. Above 24 entries it spills eight entries
as one beat. Refill and spill never overlap. The pool is empty when the
cache and the stack are both empty and no refill is running.

6. Reset
--------

Every control register is reset. A command in progress is lost with its
segment and its blocks, since the stack is rebuilt by the next
initialization. After reset the unit accepts no command until
``init_done``.

7. Not built and limits
-----------------------

The following items of the architecture are not built in this version:

* overlap compare with held bytes other than the exact duplicate of
  section 3.1, and so no EVASION detection in this unit; the compare-only
  RELEASE that ``el_tcp`` marks with aux bit 37 is treated as a plain
  RELEASE and gets no compare answer;
* AXI error responses are not acted on here (``el_axi_arb`` reports them);
* no event records;
* one command at a time.

A silently dropped duplicate leaves the held count of ``el_tcp`` one too
high until the last record of the next release carries the corrected count.

8. Verification
---------------

The testbench ``dv/unit/rsm/tb_el_rsm.sv`` drives commands from a reference
model of the lists and the block pool. It contains a sparse DRAM model with
random latency and backpressure, reads of different tags returned out of
order and writes applied only when their response is sent, a packet-buffer
model with scattered cell chains, and flow-cache and ``el_tcp`` stubs with
random ready. It checks the order and every field of each record, the bytes
of every re-injected frame, every freed packet id, pin order, the counter
strobes, and at the end that every block is on the stack or in the cache
exactly once. ``dv/checkers/el_rsm_chk.sv`` checks every handshake, burst
size, alignment and 4 KiB rule, write-data order, reads that overlap a write
without response, pin balance, byte counts and idle. The tests are listed in
the following table and run with ``make test-rsm-<name>``.

==========  ==============================================================
Test        Content
==========  ==============================================================
``order``   three and four segments held out of order, then released
``full``    list full, a duplicate, an oversize frame, SKIP of both sides
``pool``    12 blocks: pool empty, FREE, holds again
``free``    FREE of each direction
``skip``    SKIP over gaps
``slowb``   write responses after 300 to 700 cycles, release right after
            hold, so reads wait on unacknowledged writes
``random``  1,500 random commands, 61 blocks, 8 flows
``small``   1,500 random commands with small frames, 24 flows
``fast``    full-rate valid and ready
``reset``   three resets in mid-command, each followed by initialization
``rate``    DRAM latency 60 cycles, segments up to 1,400 bytes
==========  ==============================================================

The read-overlap assertion was checked to fire by running ``slowb`` with the
pending check removed. With a DRAM latency of 60 cycles and full readiness,
``rate`` measures 2.18 frame bytes per busy cycle in each direction. Frames
of about 100 bytes reach about 0.5 bytes per cycle, because each command
waits on its own list read and write. Formal proofs, coverage and synthesis
of this unit have not been run.
