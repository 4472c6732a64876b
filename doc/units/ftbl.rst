.. ============================================================================
.. ftbl.rst : DRAM flow table
.. ============================================================================

el_ftbl: DRAM flow table
========================

1. Design
---------

el_ftbl keeps the two-choice cuckoo table of the interface specification
(section 3.2) in DRAM and serves the lookups, write-backs and deletes of
el_fcache under the ownership protocol of the flow-protocol section. It has
32 operation slots, so up to 32 requests are in flight, and every DRAM access
of an operation carries the slot index as its AXI tag. A request is accepted
in arrival order once its buckets are unlocked and a slot is free. The bucket
locks are held in a table of flops next to the slots. One kick-out engine,
one aging sweep and the table clear share the DRAM port with the operations.

The unit is split into five modules, listed in the following table.

=====================  ========================================================
Module                 Content
=====================  ========================================================
``el_ftbl``            request queue, operation slots, read and write address
                       issue, read data, probe, sweep, clear
``el_ftbl_respond``    answers, aged-flow loads, events and counters
``el_ftbl_lock``       lock table of the operations and of the kick-out path
``el_ftbl_kick``       kick-out path search and moves
``el_ftbl_wdata``      write-data sequencer and the data the writes need
=====================  ========================================================

Storage above 2 Kbit is in ``el_ram_1r1w`` wrappers: the keys of the
operations (twice, one copy for the key compare and one for the insert data),
the write-back contexts, the signature blocks read by the operations, the
contexts read for responses and the blocks of the kick-out path. Per-slot
control fields are separate flop arrays of at most 1.5 Kbit each.

2. Ports
--------

The ports toward el_fcache are defined in the flow-protocol section (section
5) with the ``fc_`` prefix on el_ftbl's side. The other ports are listed in
the following table.

=======================  ===  ============  ===============================================
Port                     Dir  Width         Meaning
=======================  ===  ============  ===============================================
``axi_aw*``, ``axi_w*``  out  lib client    write channels of el_axi_arb client 0
``axi_b*``               in   lib client    write responses, always accepted
``axi_ar*``              out  lib client    read addresses
``axi_r*``               in   lib client    read data, always accepted
``evq_valid``            out  1             TABLE_FULL event valid
``evq_ready``            in   1             event accepted
``evq_event``            out  256           event record, aux holds the first bucket
``cfg_sig_base``         in   40            signature array base
``cfg_slot_base``        in   40            slot array base
``cfg_untracked``        in   2             POLICY.UNTRACKED
``cfg_idle_timeout``     in   32            IDLE_TIMEOUT in ticks
``cfg_sweep_rate``       in   16            cycles between sweep steps, 0 stops the sweep
``tick``                 in   1             unused, ages come from ``now``
``now``                  in   32            current time in ticks
``init_start``           in   1             pulse: clear the signature array
``init_done``            out  1             pulse: clear finished
``gen_dec_valid``        out  1             pulse: an aged flow left the table
``gen_dec_gen``          out  1             its generation slot
``cnt_inc``              out  5             FLOW_INSERT, FLOW_KICKOUT, TABLE_FULL,
                                            FLOW_DELETE, FLOW_AGED
``idle``                 out  1             no request, operation or DRAM access pending
=======================  ===  ============  ===============================================

3. Operations
-------------

3.1 Lookup and insert
~~~~~~~~~~~~~~~~~~~~~

A lookup locks both buckets and reads their signature blocks with two
one-beat reads. An entry matches when it is valid and holds the request's
fingerprint; the first bucket is searched before the second and entries in
increasing order. On a match the slot (4 beats) is read, the key half is
compared with the request key, and the answer is HIT with the context half,
or FULL when the key differs. Without a match, a request whose ``create`` bit
is clear under POLICY.UNTRACKED 1 or 2 is answered ABSENT. Otherwise the new
flow takes the lowest free entry of the first bucket, or else of the second:
the slot is written with the key and a zero context (4 beats), the block is
written with the new entry (valid, age of now, generation 0, fingerprint),
and NEW is answered after both write responses. When both buckets are full
the operation waits for the kick-out engine with its locks held.

3.2 Write-back and delete
~~~~~~~~~~~~~~~~~~~~~~~~~

A write-back locks the bucket of its slot and reads its signature block, then
writes the context half (2 beats) and the block with the entry's age taken
from the context's last-seen time, its generation slot from the context, and
the held bit set when either direction counts held segments. A delete reads
the block and writes it with the entry cleared. Both are acknowledged after
their write responses.

3.3 Locks and order
~~~~~~~~~~~~~~~~~~~

The head of the request queue is accepted only when none of its buckets is
held by an operation or by the kick-out path, so requests that share a bucket
are served in arrival order and requests on other buckets pass freely once
accepted. An operation releases its locks in the cycle its response enters
the response queue, which is after its last write response. The sweep
allocates an operation slot of its own and locks one bucket.

4. Kick-out engine
------------------

The engine takes the lowest operation that waits for it. It starts from one
of the insert's buckets, picked at random, and walks at most eight moves.
At each step it reads the current bucket's block and tries its entries from
a random one: a victim is usable when it is valid, its held bit is clear, its
other bucket (``b ^ d(fp)``) is neither on the path nor locked. The engine
then locks that bucket and probes el_fcache. A victim on chip is skipped and
its lock is dropped. When the first bucket has no usable victim, the search
restarts once from the other bucket. The walk ends at a block with a free
entry, or fails after eight moves or when a bucket has no usable victim, in
which case the insert is answered FULL.

The moves run backwards from the free entry. Each move reads the victim's
slot, writes it to its new slot and writes the new bucket's block with the
victim's entry, and waits for both write responses before the next move. The
entry left behind is overwritten by the next move, and the new flow takes the
first victim's entry in the insert's bucket. The path locks are released when
the engine finishes. Each move counts FLOW_KICKOUT.

5. Aging sweep
--------------

Ages are 8-bit epochs. The epoch length is chosen from IDLE_TIMEOUT so that
the timeout spans 64 to 127 epochs: with ``m`` the index of its highest set
bit, the shift is ``m - 6`` for ``m >= 7`` and 0 otherwise, the epoch of a
time ``t`` is ``(t >> shift) mod 256``, and an entry is expired when
``(epoch(now) - age) mod 256`` exceeds ``IDLE_TIMEOUT >> shift``. An entry
that is not written back for 256 epochs or more aliases to a young age, so
the sweep must visit every bucket at least once per ``256 - 128`` epochs.

Every SWEEP_RATE cycles the sweep takes the next bucket when it is unlocked
and reads its block under its lock. For the first expired entry it probes
el_fcache. An entry on chip is skipped and the block is read again for the
next expired entry. An off-chip entry with the held bit clear is deleted by a
block write (FLOW_AGED, and ``gen_dec`` with its generation slot); one with
the held bit set has its key half read and is sent to el_fcache on the age
port as an AGE_LOAD pseudo-packet, with its bucket and the other bucket of
its fingerprint. One entry is removed or loaded per visit.

6. Table clear
--------------

``init_start`` starts the clear: the signature array is written with zeros
in 512-byte bursts of 16 beats, and ``init_done`` pulses after the last write
response. Requests are refused (``fc_req_ready`` low) from reset until the
clear has finished, and the sweep stays off.

7. Throughput
-------------

One read address and one write address can be issued per cycle. The write
data sequencer takes one cycle to load the data of a burst and then sends a
beat per cycle. The response builder answers one operation every three
cycles. A lookup miss needs 6 read beats, an insert 5 write beats and a
write-back 1 read and 3 write beats, which the budget of one miss per 8
cycles leaves room for.

8. Verification
---------------

The testbench (``dv/unit/ftbl/tb_el_ftbl.sv``) holds a DRAM model that
reorders read data and write responses across tags, keeps the order within a
tag and applies random backpressure on every channel, a model of el_fcache
that follows the flow protocol and answers probes from its own state, and a
reference table updated in request order. ``el_axi_chk`` watches the DRAM
port and ``el_ftbl_chk`` is bound into el_ftbl: no two operations or path
entries hold one bucket, locks are held exactly while an operation is
active, write responses and read data belong to a waiting operation, nothing
is accepted before the clear ends, one probe at a time, and the handshakes of
the response, probe, age and event ports. The tests are listed in the
following table and run with ``make test-ftbl-<name>``.

==========================  ======================================================
Test                        Coverage
==========================  ======================================================
``random``                  4,000 random steps over 48 flows in 8 buckets: hits,
                            inserts, full table, ABSENT under both policies,
                            write-backs and deletes followed at once by a lookup
                            of the same flow, relocated inserts checked against
                            the previous table, DRAM contents at the end
``delete-then-lookup``      a lookup right behind a delete of its flow is served
                            after it and creates a new flow
``writeback-delete-order``  a lookup behind a write-back returns the written
                            context, and a delete behind a write-back removes
                            the flow
``sweep``                   idle flow aged out, cached flow and a flow whose
                            answer is held back kept, flow with held segments
                            loaded through the age port, generation count
``kick-cached-victim``      seven cached victims are never moved and the one off
                            chip makes room
``kick-all-cached``         an insert whose victims are all cached is refused
``kick-free-victims``       an insert into two full buckets relocates one flow
``reset``                   reset in mid-traffic with the DRAM model dropping
                            its transactions, a request waiting from the first
                            cycle after reset and refused until the clear ends,
                            then random traffic and a DRAM check
==========================  ======================================================

Not run: AXI error responses, formal proofs, and a run at the full default
size (the tests use FLOWS_LOG2 16).
