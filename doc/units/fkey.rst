.. ============================================================================
.. fkey.rst : canonical flow key and hashes
.. ============================================================================

Flow key (el_fkey)
==================

1. Design
---------

``el_fkey`` turns each parser descriptor into a flow-path record, the
canonical key of its flow, the two candidate buckets and the 48-bit
fingerprint. It is a pipeline of nine stages that accepts one descriptor per
cycle. All stages advance together when the output register is empty or
accepted, so ``prs_ready`` is ``!fc_valid || fc_ready``. The first stage
compares the two ends in four 36-bit slices, the second orders them into the
key, six stages run three 32-bit hash lanes, and the last forms the buckets.
``idle`` is 1 when no stage holds a descriptor.

The key and the record (421 bits) wait beside the hash lanes in a 1R1W
register file of eight entries behind ``el_ram_1r1w``, seven
``fakeregfile_64x64`` macros on ASAP7. The write and the read index are
reset to 5 and 0 and both step on every advance of the pipeline, bubbles
included, so the entry written when a descriptor enters the first hash stage
is read when it enters the sixth and arrives with the hash. At most six
entries are in use, so a read never meets the write of the same cycle. The
RAM is written and read only for valid stages, and a stalled pipeline holds
both indexes and the read data.

The record carries ptype PKT and aux zero. Its fields come from the descriptor,
and DIR is 1 when the packet's source is the hi end of the key.

2. Ports
--------

The ports are listed in the following table.

===================  ===  ======  =============================================
Signal               Dir  Width   Description
===================  ===  ======  =============================================
``clk``, ``rst_n``   in   1       clock and asynchronous reset
``prs_valid/ready``  --   1       descriptor handshake
``prs_desc``         in   412     parser descriptor, fields ``EL_PRS_*``
``fc_valid/ready``   --   1       record handshake
``fc_pkt``           out  167     flow-path record, fields ``EL_PKT_*``
``fc_key``           out  297     canonical key, fields ``EL_KEY_*``
``fc_bucket1``       out  23      first bucket, below 2^(FLOWS_LOG2-1)
``fc_bucket2``       out  23      second bucket, below 2^(FLOWS_LOG2-1)
``fc_fp``            out  48      fingerprint
``cfg_hash_seed``    in   64      HASH_SEED_HI in bits 63:32, HASH_SEED_LO in 31:0
``idle``             out  1       pipeline empty
===================  ===  ======  =============================================

3. Canonical key
----------------

An end is the 144-bit number ``{address, port}`` with the address
zero-extended to 128 bits. The source end is the hi end when it is greater
than the destination end, otherwise the lo end, so a packet between equal
ends has DIR 0. The key is packed as in the interface specification (port hi,
port lo, address hi, address lo, protocol 6 or 17, IPv6 bit), 297 bits.

4. Hash
-------

Arithmetic is on 32-bit words modulo 2^32, ``rotl(x, r)`` rotates left by r
bits, ``^`` is exclusive or and ``~`` is the complement. The key is padded
with zeros to 320 bits and cut into words ``W0`` to ``W9``, ``W0`` holding key
bits 31:0. Two functions are used.

* ``mix(a, b, k) = rotl((a ^ k) + b, 11) ^ rotl(b, 19)``
* ``fin(x, k, r1, r2) = (x ^ rotl(x, r1)) + (rotl(x, r2) ^ k)``

A lane with seed ``s`` and lane constant ``L`` computes the following, with
``t = s ^ L`` and the node constants ``N0`` to ``N7`` of the table below.

#. ``A_j = mix(W_2j, W_2j+1, t ^ N_j)`` for j from 0 to 4.
#. ``B0 = mix(A0, A1, t ^ N5)``, ``B1 = mix(A2, A3, t ^ N6)``.
#. ``C0 = mix(B0, B1, t ^ N7)``.
#. ``D = mix(C0, A4, t)``.
#. ``E = fin(D, t, 7, 22)``.
#. ``lane(s, L) = fin(E, ~t, 13, 26)``.

The node constants are listed in the following table. They are
``EL_FK_NODE0`` to ``EL_FK_NODE7`` in ``el_fkey_defs.vh``, which also holds
the lane constants and the pipeline sizes.

======  ============  ======  ============
Name    Value         Name    Value
======  ============  ======  ============
N0      0x6A09E667    N4      0x510E527F
N1      0xBB67AE85    N5      0x9B05688C
N2      0x3C6EF372    N6      0x1F83D9AB
N3      0xA54FF53A    N7      0x5BE0CD19
======  ============  ======  ============

The outputs are formed from three lanes as follows, with
``M = 2^(FLOWS_LOG2-1) - 1``.

* ``hb = lane(HASH_SEED_LO, 0x00000000)``
* ``fp = {lane(HASH_SEED_HI, 0xB5C0FBCF)[15:0], lane(HASH_SEED_HI, 0x71374491)}``
* ``b1 = hb & M``
* ``H(fp) = fp[22:0] ^ fp[46:24]``, and ``d = H(fp) & M``, replaced by 1 when
  it is zero
* ``b2 = b1 ^ d``

Because ``d`` depends on the fingerprint alone and is never zero, either
bucket of a stored flow gives the other as ``b ^ d``, and the two buckets
always differ. The lane constants keep the three lanes apart when both seed
registers hold the same value. A seed change while descriptors are in the
pipeline can mix old and new seeds within one record, so the seeds are
written only while ingress is stopped and the table is empty.

5. Timing
---------

Every hash stage is one 32-bit addition between two exclusive-or levels, and
the bucket stage is a fold, a mask, a zero test and an exclusive or, so no
stage needs more than one adder. The register file is written from the key
stage registers and read into the output registers, so neither path holds
logic beside the macro.

6. Verification
---------------

``make test-fkey-hash`` runs ``dv/unit/fkey/tb_el_fkey.sv`` against three
instances with FLOWS_LOG2 of 16, 20 and 24, and ``make test-fkey-hash-asap7``
runs the same test with the register file built from the ASAP7 macro models. The testbench holds its own
implementation of section 4 and sends 8,000 descriptors, each flow in both
directions, including ends with equal addresses and equal ports, under random
valid and ready and with three different seed settings. It checks the record,
key, buckets and fingerprint of every output, that both directions give the
same key, buckets and fingerprint with opposite DIR, and that 4,096
consecutive IPv4 addresses reach at least 950 of 1,024 buckets. The bound
checker ``el_fkey_chk`` asserts the handshakes, the key order, distinct
buckets within the table and the record type.
