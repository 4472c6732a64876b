.. ============================================================================
.. architecture.rst : microarchitecture and budgets
.. ============================================================================

Elster-DPI microarchitecture
============================

1. Design
---------

Every frame is written into the on-chip packet buffer as it arrives and is
parsed in the same pass. Tracked TCP and UDP frames are classified to a
bidirectional flow, whose 64-byte context is held in a 2,048-entry cache over
a cuckoo hash table in DRAM. Flow tracking classifies each segment against
the direction's next expected sequence number and cuts the new in-order bytes
into scan ranges. The dispatcher turns each range into one job per DFA of the
flow's rule generation and sends all jobs of a flow to one of 16 delta-DFA
engines. The action unit collects the matches of a frame and returns its
verdict to the packet buffer, which releases each flow's frames in order.
Segments ahead of a gap move to the reassembly store in DRAM and come back
through the cache when the gap is filled.

The units and the records that pass between them are shown below. Every
arrow is a valid/ready channel of a record defined in
``rtl/include/el_defs.vh``. Frame bytes stay in the packet buffer and are
named by packet id, the index of the frame's first cell.

.. code-block:: text

    s_axis -> el_prs -> el_fkey -> el_fcache -> el_tcp -+-> el_disp -> el_dfa -> el_act -+
                 |                   |   ^              |                                |
                 v                   v   |              +-> el_rsm                       v
              el_pbuf <-----------el_ftbl |                   |                        el_pbuf -> m_axis
                 ^                        +---- re-injection -+
                 +-------------------- held frames ----------+
    el_evq  el_csr (APB, irq, rule DMA)      el_ftbl, el_rsm, el_evq, el_csr -> el_axi_arb -> m_axi

2. Units
--------

The units and their storage are listed in the following table. Every
storage above 2 Kbit sits behind the RAM wrappers ``el_ram_sp`` and
``el_ram_1r1w``, which map onto the ASAP7 fakeram and fakeregfile macros.

========== ================================================ =====================================
Unit       Function                                         Main storage
========== ================================================ =====================================
el_prs     parser, checksums, reset discard                 pipeline registers
el_fkey    canonical key, bucket hash, fingerprint          pipeline registers
el_fcache  context cache, miss entries, wait lists, pins    tag, key and context SRAMs
el_ftbl    DRAM cuckoo table, locks, kick-out, aging        lock table
el_tcp     sequence tracking and classification             pipeline registers, bypass
el_rsm     held segments, lists, free-block stack           free-block cache
el_pbuf    packet buffer, release queues, egress            data, link and packet-table SRAMs
el_disp    jobs, engine affinity, state write-back          slot SRAM, residency mirror
el_dfa     16 engines of 4 contexts, 64-bank rule memory    rule SRAM, transition-set flops
el_act     match collection, actions, verdicts              action SRAM, entry SRAM
el_evq     event ring writer, interrupt moderation          record stage
el_csr     registers, counters, timers, rule DMA            counter flops, read buffer
========== ================================================ =====================================

The sections of each unit are in ``doc/units/``.

3. Budgets
----------

3.1 Line rate
~~~~~~~~~~~~~

At 600 MHz the 128-bit port carries 16 bytes a cycle, 76.8 Gb/s. 50 Gb/s is
10.42 bytes a cycle. A 64-byte frame takes 84 bytes of line time with its
preamble and gap, so at 50 Gb/s one arrives every 8.1 cycles. Back-to-back
60-byte frames on s_axis arrive every 4 cycles, and every unit on the frame
path accepts one record per cycle.

3.2 Target traffic
~~~~~~~~~~~~~~~~~~

The first target mix of 7, 4 and 1 frames of 64, 576 and 1,500 bytes carries
4,252 bytes in 12 frames. At 10.42 bytes a cycle that is 408 cycles, one
frame every 34 cycles. With 54 bytes of headers per frame, 3,604 bytes are
payload, 8.83 bytes a cycle to scan with one DFA. The frames take 266 beats
of the 408 cycles, 65% of the ingress port.

3.3 Scan capacity and rule memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each engine issues at most one rule-memory read a cycle and scans at most
one byte a cycle. The per-byte loop (set lookup, entry address, bank
arbitration, SRAM read, patch) takes three to four cycles, and four contexts
per engine cover it when four streams are ready. Sixteen engines at the
target of 0.75 bytes a cycle scan 12 bytes a cycle, 1.36 times the 8.83 of
the first target.

With 16 requests spread at random over 64 banks, the expected number of
banks asked is ``64 (1 - (63/64)^16) = 14.25``, so 0.89 of the requests are
granted each cycle. Requests for the same word in one cycle are all granted
and share the read data, so engines that sit in the start state on bytes of
one group cost one bank access. Extra record words, match lists and resume
lists add reads, which the margin between 0.89 and 0.75 covers when records
are mostly one word.

3.4 DRAM
~~~~~~~~

A flow miss reads two 32-byte signature blocks and one 128-byte slot, six
beats, in two dependent reads of about 60 cycles each. A dirty victim writes
its 64-byte context half, two beats. The worst case of one miss per minimum
frame, every 8 cycles, loads the read channel to 75% with about 18 misses in
flight, within the 32 miss entries. At the first target 4,096 flows share
2,048 entries, about one miss every 70 cycles, 9% of the read channel.

Held segments at 5% displacement by up to four places hold about 20% of the
data segments, about 2 bytes a cycle written and read back, 6% of each
channel. The event ring and the rule DMA add little.

3.5 Packet buffer
~~~~~~~~~~~~~~~~~

In a 408-cycle period of the first target the buffer takes about 133 word
writes, 133 egress word reads and 121 payload word reads, 387 accesses or
95% of one port. Spread over 16 banks each bank is about 6% busy, which
leaves room for reassembly traffic and bank conflicts.

Frames stay in the buffer from their first beat to the last egress beat. At
the first target, with about 3,200 cycles of mean residence, about 35 KB of
the 128 KiB are in use.

3.6 Context store
~~~~~~~~~~~~~~~~~

Per minimum frame the context store serves a read with the lookup, a write
by flow tracking, a state read by the dispatcher and, on misses, a fill and a
victim read. State write-backs happen when a stream leaves an engine, not
after every job. The store is banked by set, so these accesses spread over
its banks.

4. Ordering and ownership
-------------------------

The ownership protocol of flow contexts is described with its Murphi models
in ``doc/units/flow_protocol.rst``. The rules that cross units are the
following:

* A flow context has one owner at a time: its DRAM slot, a miss entry, a
  cache way or the victim buffer.
* el_fcache delivers the packets of one flow to el_tcp in arrival order, with
  re-injected segments ahead of newer packets of a parked flow.
* A write accepted on a context port is seen by every read and every packet
  delivery that el_fcache starts after it.
* A flow stays pinned in the cache while any of its packets is in flight,
  any of its scan streams is resident in an engine, or its held segments are
  being released, so its flow handle is valid wherever it is used.
* el_dfa reports a job's end only after all its matches, and el_disp reports
  a packet done only after all its jobs' ends, so el_act has every match of
  a packet before it gives the verdict.
* A stream counts as resident in its engine until its leave record has been
  taken by el_disp. el_disp takes a leave only while no context read is in
  flight, and patches the start state of every job it still holds for that
  stream, so no job starts from a state older than the leave.
* No DRAM client reads an address while its own write to that address is
  unacknowledged.
