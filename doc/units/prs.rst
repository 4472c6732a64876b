.. ============================================================================
.. prs.rst : ingress parser
.. ============================================================================

Ingress parser (el_prs)
=======================

1. Design
---------

``el_prs`` takes one 128-bit beat per cycle from ``s_axis`` and hands every
beat of every accepted frame to the packet buffer as it arrives. In parallel
the beat enters a header pipeline of fixed stages that never stalls. Each
stage owns one header layer and watches the beats flow past. A stage learns
where its header starts from the stages before it, takes the bytes it needs as
they pass and tells the later stages where the next header starts. Every
header after Ethernet starts at an offset of 2 modulo 4, so a stage aligns a
beat with a four-way byte rotation. The stages, in order, are listed in the
following table.

=================  ==========================================================
Stage              Work
=================  ==========================================================
``el_prs_eth``     beat position and length, up to two VLAN tags, EtherType
``el_prs_ip``      IPv4 or IPv6 fixed header: length, protocol, fragment bits
``el_prs_ext`` x4  one IPv6 hop-by-hop, routing or destination-options header
``el_prs_l4``      TCP or UDP header, addresses, descriptor fields
``el_prs_csum``    lane masks and per-beat sums for both checksums
``el_prs_class``   frame class, payload offset and length
=================  ==========================================================

The extension stages act only on IPv6 frames. An IPv4 protocol of 0, 43 or
60 passes them unchanged, and the frame is uninspected.

A header stage decides where the next header starts no later than the beat
that holds that header's first byte, because the length field of every header
lies before the end of the header. The decision is registered with the beat,
so the next stage sees the beat and the offset together.

Both checksums are sums of big-endian 16-bit words. Every header starts at an
even offset, so each beat holds eight words at fixed lanes. ``el_prs_csum``
masks the lanes of each beat that fall inside the IPv4 header, and the lanes
that fall inside the TCP or UDP bytes or the source address of the
pseudo-header. It reduces the eight words in three adder levels and
accumulates the frame in a 27-bit register. The destination address of the
pseudo-header is taken at the last beat from the frame record, reduced in its
own three adder levels and added with the pseudo-header length and protocol.
Two end-around folds give the 16-bit sum. A good checksum folds to 0xFFFF.

The destination of an IPv6 frame is its final destination (RFC 8200,
section 8.1), which is used both in the pseudo-header and in the descriptor,
so the two directions of a routed flow meet in one key. Behind a routing
header with segments left above 0, it is the first address of the header,
at header offset 8. That address is segment list [0] of a segment routing
header (type 4) and the home address of a type 2 header. The extension
stage that skips a routing header reads its type and segments left, which
arrive one beat later when the header starts in lane 14, and passes the
address offset down the state bus. ``el_prs_l4`` then captures the 16 bytes
as they pass, like the addresses of the IP header. When several routing
headers have segments left, the last one gives the final destination,
because the packet visits the route of each header in turn. A routing header
with segments left 0 is skipped, and the IPv6 destination stays. Other
routing types cannot be read (type 0 is deprecated, and type 3 carries
compressed addresses), so a frame with one of them and segments left above
0 is an error frame, as RFC 8200 section 4.4 has the next node discard it.

At the last beat ``el_prs_l4`` writes the descriptor fields into a RAM queue.
``el_prs_class`` and ``el_prs_csum`` finish six cycles later and write the
outcome into a second queue. The packet ids that the packet buffer returns on
``pbuf_id_valid`` go into a third queue. The three heads are joined in frame
order. A tracked frame becomes a descriptor for ``el_fkey``, any other frame a
verdict for ``el_pbuf``. Each queue holds eight frames, and ingress stops
accepting beats while eight frames are past their last beat and not yet
joined, so no queue can overflow. A minimum frame every four cycles keeps
about four frames in flight, which this limit covers with backpressure-free
margin.

2. Ports
--------

The ports are listed in the following table. Every channel is valid/ready
except ``pbuf_id_valid``, which is a pulse.

=======================  ===  ========  ===================================================
Signal                   Dir  Width     Description
=======================  ===  ========  ===================================================
``clk``, ``rst_n``       in   1         clock and asynchronous reset
``s_axis_t*``            --   --        ingress stream (tdata 128, tkeep 16, tlast, tuser 5)
``pbuf_valid/ready``     --   1         beat to the packet buffer
``pbuf_data``            out  128       beat data
``pbuf_keep``            out  16        byte enables
``pbuf_last``            out  1         last beat of the frame
``pbuf_port``            out  4         ingress port, on every beat
``pbuf_id_valid``        in   1         packet id of the next frame, in frame order
``pbuf_id``              in   11        packet id (head cell)
``pbuf_vd_valid/ready``  --   1         verdict for a frame outside the flow path
``pbuf_vd_pkt``          out  11        packet id
``pbuf_vd_verdict``      out  2         FWD or DROP
``fkey_valid/ready``     --   1         descriptor of a tracked frame
``fkey_desc``            out  412       descriptor, fields ``EL_PRS_*``
``cfg_ingress_open``     in   1         ingress open
``cfg_parse_err_fwd``    in   1         forward error frames uninspected
``cnt_inc``              out  6         counter strobes
``cnt_bytes``            out  12        frame length with ``cnt_inc[0]``
``idle``                 out  1         no frame held
=======================  ===  ========  ===================================================

3. Frame classes
----------------

A frame is tracked when it is unfragmented TCP or UDP over IPv4 or IPv6 with
good headers and checksums. It is uninspected when it is not IP, carries
another protocol, is an IPv4 fragment (MF set or offset not zero) or has an
IPv6 fragment header. Otherwise it is an error frame. The first rule of the
following list that applies gives the class and the counted reason.

#. The MAC error bit is set with tlast: error, MAC.
#. The frame is longer than 2,048 bytes, shorter than 14 bytes, or ends within
   the VLAN tags or before the end of its Ethernet header: error, malformed.
#. The EtherType after at most two tags is not IPv4 or IPv6: uninspected. A
   third tag counts as a non-IP EtherType.
#. IPv4: the frame ends inside the first 20 header bytes, the version is not
   4, IHL is below 5, total length is below the header length or the frame
   ends before the total length. IPv6: the frame ends inside the 40-byte
   header, the version is not 6, or the frame ends before the payload length.
   Error, malformed.
#. IPv4 with a bad header checksum: error, checksum.
#. IPv6 extension headers run past the IP payload, a fifth hop-by-hop,
   routing or destination-options header follows four, or a routing header
   with segments left above 0 has a type other than 2 or 4 or is shorter
   than 24 bytes: error, malformed.
#. Fragment or other protocol: uninspected.
#. TCP: the IP payload is shorter than 20 bytes, the data offset is below 5 or
   the header runs past the IP payload. UDP: the IP payload is shorter than 8
   bytes, or the UDP length is below 8 or above the IP payload. Error,
   malformed.
#. Bad TCP or UDP checksum: error, checksum. A UDP checksum of zero over IPv4
   is not checked. Over IPv6 a zero field is checked like any other value.
#. Otherwise the frame is tracked.

The TCP checksum covers the IP payload. The UDP checksum covers the UDP
length, and IP payload bytes past it are ignored. The pseudo-header length is
the length covered. Bytes past the IP payload (Ethernet padding) never take
part, and the payload is the TCP payload or UDP data within these bounds.

Error frames get a DROP verdict, or FWD when ``cfg_parse_err_fwd`` is 1.
Uninspected frames get FWD. Every beat of every frame, oversize frames
included, reaches the packet buffer, so an error frame is freed by its
verdict.

4. Descriptor
-------------

Addresses are big-endian numbers, IPv4 addresses zero-extended to 128 bits.
``DADDR`` of an IPv6 frame is its final destination (section 1).
Ports, sequence and acknowledgment numbers are the header values. ``FLAGS``
is TCP header byte 13 (FIN in bit 0). ``SEQ``, ``ACK`` and ``FLAGS`` are zero
for UDP. ``POFF`` is the frame offset of the first payload byte and ``PLEN``
the payload length. ``LEN`` is the frame length and ``PORT`` the ingress port
of the first beat.

5. Counters
-----------

The strobes of ``cnt_inc`` are listed in the following table. A frame counts
one RX_FRAMES with its length on ``cnt_bytes``, saturated at 4,095. An error
frame counts its reason whatever the policy, and a frame that gets FWD counts
UNINSPECTED.

====  ================  ==================================================
Bit   Counter           Strobe
====  ================  ==================================================
0     RX_FRAMES         every frame passed to the packet buffer
1     DROP_MAC_ERR      error frame, MAC reason
2     DROP_CSUM         error frame, checksum reason
3     DROP_MALFORMED    error frame, malformed reason
4     RESET_DISCARD     end of the discard after reset
5     UNINSPECTED       FWD verdict
====  ================  ==================================================

6. Ingress control, reset and quiesce
-------------------------------------

``s_axis_tready`` is low while ``rst_n`` is low. After reset the parser
accepts beats and discards them up to and including the first beat with
tlast, and counts one RESET_DISCARD. The discard runs whether or not
``cfg_ingress_open`` is 1, so the tail of a frame that the MAC was sending
when the block was reset leaves the MAC during initialization. The parser
itself is out of reset at that time. When the MAC was between frames at the
reset, the first whole frame it sends is discarded. Discarded beats reach
neither the packet buffer nor the header pipeline.

After the discard, ``s_axis_tready`` is high only while ingress is open or a
frame is in progress. When ``cfg_ingress_open`` falls, the frame in progress
is accepted to its tlast and the next one waits. ``s_axis_tready`` also falls
while the beat queue toward the packet buffer is full or while eight frames
wait to be joined. ``cfg_ingress_open`` is registered, so a change takes
effect one cycle later. ``idle`` is 1 when no frame is in progress, none
waits in any queue and every output is empty.

7. Limits
---------

The following limits are part of the design.

* At most four hop-by-hop, routing or destination-options headers are skipped.
* ``POFF`` is 11 bits wide, so a tracked frame of exactly 2,048 bytes whose
  headers end at the frame end reports offset 0 with length 0.
* The MAC must send full beats before tlast and a last beat whose tkeep is
  contiguous from lane 0. The bound checker asserts both.

8. Verification
---------------

``make test-prs-parse`` runs ``dv/unit/prs/tb_el_prs.sv``. A frame builder in
the testbench writes Ethernet, zero to three tags, IPv4 with options, IPv6
with extension and fragment headers, TCP with options, UDP and other
protocols, with checksums it computes itself, and damages frames on request
(checksums, payload, truncation, MAC error, IHL, version, data offset, UDP
length, IP length, oversize). A sequential reference parser in the testbench
classifies each built frame and gives the expected descriptor, verdict and
counters. The test covers every header combination with and without damage,
3,000 random frames under both policies, 400 back-to-back minimum frames at
full rate with no ingress stall, a burst under random backpressure on all
three outputs with random packet id delays, quiesce at a frame boundary, the
discard after reset while ingress is closed, and a reset in mid-traffic. The
bound checker ``el_prs_chk`` asserts the handshakes, the closed ingress, the
frame limit, the queue bounds and the counter strobes, and that only IPv6
frames take a routing-header outcome.

``make test-prs-route`` runs the same testbench with routing headers. The
frame builder writes segment routing headers with segments left 1 and 2,
type 2 headers, headers with segments left 0, and types 0, 1, 3 and 253, and
computes the TCP or UDP checksum over the final destination that it chose
itself. The reference parser takes the final destination from the frame
bytes. Every readable case is sent over TCP and UDP behind zero to two tags
and zero to two hop-by-hop headers of random length, so the header and its
address cross every lane and beat boundary. The test then sends the routed
frames with the checksum over the IPv6 destination, which must be checksum
errors, the unreadable types and a short type 4 header with segments left,
which must be malformed, two routing headers in one frame, a routed
fragment, and 2,000 random frames with routing headers under both policies.
