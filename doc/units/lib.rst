.. ============================================================================
.. lib.rst : shared building blocks
.. ============================================================================

Shared building blocks
======================

1. Design
---------

The shared blocks in ``rtl/lib`` are used by every unit. They are a reset
synchronizer, two FIFOs, a round-robin arbiter, two RAM wrappers and the AXI4
arbiter that merges the DRAM clients onto ``m_axi``. All of them run on
``clk`` with the active-low asynchronous reset ``rst_n``. Control state is
reset. Data registers and RAM contents are not, and nothing reads them before
they are written. ``rtl/lib.f`` lists the blocks in compile order.

2. Reset synchronizer
---------------------

``el_rst_sync`` asserts its output asynchronously with ``rst_n_in`` and
deasserts it on the second rising edge of ``clk`` after ``rst_n_in`` rises.
Its ports are listed in the table below.

======================  =========  ==========================================
Port                    Direction  Description
======================  =========  ==========================================
``clk``                 in         Clock
``rst_n_in``            in         Asynchronous reset, active low
``rst_n_out``           out        Reset with synchronous deassertion
======================  =========  ==========================================

3. FIFOs
--------

3.1 Ports
~~~~~~~~~

``el_fifo`` and ``el_fifo_sram`` share the ports in the table below. A word
is pushed when ``in_valid`` and ``in_ready`` are both high at a rising edge,
and popped when ``out_valid`` and ``out_ready`` are both high.

==================================  =========  ===================================
Port                                Direction  Description
==================================  =========  ===================================
``clk``, ``rst_n``                  in         Clock and reset
``in_valid``                        in         Push request
``in_ready``                        out        Space available, registered
``in_data[WIDTH-1:0]``              in         Pushed word
``out_valid``                       out        Head word valid, registered
``out_ready``                       in         Pop request
``out_data[WIDTH-1:0]``             out        Head word, registered, show-ahead
``count[$clog2(DEPTH+1)-1:0]``      out        Words held, registered
==================================  =========  ===================================

3.2 Flop FIFO
~~~~~~~~~~~~~

``el_fifo`` holds ``DEPTH`` words, ``DEPTH`` of 2 or more, power of two or
not. One word sits in the output register and the rest in a flop ring. A push
into an empty FIFO is visible at the output in the next cycle, and
``out_valid`` is high in every cycle in which ``count`` is not zero. A push
and a pop in the same cycle sustain one word per cycle at any occupancy below
full.

``in_ready`` is a register computed from the next occupancy, so there is no
path from ``out_ready`` to ``in_ready``. The cost is that a full FIFO refuses
a push in the cycle in which it is popped, and accepts again one cycle later.
``in_ready`` is low during reset and in the first cycle after it. The FIFO is
meant for at most about 2 Kbit. Larger queues use ``el_fifo_sram``.

3.3 RAM FIFO
~~~~~~~~~~~~

``el_fifo_sram`` stores its words in an ``el_ram_1r1w`` of ``DEPTH`` entries
and shows the head through a three-entry ``el_fifo`` output stage, so
``out_data`` comes from flops. A word takes three cycles from push to
``out_valid``. A RAM read is issued only when the output stage has room for
it and for the read still in flight, which lets the FIFO sustain one push
and one pop per cycle. ``count`` includes the words in the RAM, in flight and
in the output stage, and ``in_ready`` is high while ``count`` is below
``DEPTH``. ``DEPTH`` of 8 or more is supported, power of two or not.

4. Round-robin arbiter
----------------------

``el_rr_arb`` grants one of ``N`` requesters. ``grant`` is one-hot and
combinational from ``req`` and a registered priority pointer. The pointer
starts at requester 0 after reset. When ``accept`` is high and a requester is
granted, the pointer moves to the requester after the granted one, so a
requester that keeps ``req`` high is granted within ``N`` accepted grants. A
grant that is not accepted leaves the pointer where it is. The ports are
listed in the table below.

=====================  =========  ==========================================
Port                   Direction  Description
=====================  =========  ==========================================
``clk``, ``rst_n``     in         Clock and reset
``req[N-1:0]``         in         Requests
``grant[N-1:0]``       out        One-hot grant, zero without requests
``accept``             in         Advance the pointer past the granted one
=====================  =========  ==========================================

5. RAM wrappers
---------------

5.1 Ports and timing
~~~~~~~~~~~~~~~~~~~~

``el_ram_sp`` is a one-port RAM and ``el_ram_1r1w`` has one read port and
one write port. The address width is ``$clog2(DEPTH)`` (1 for ``DEPTH`` of
1). Neither has a write mask, so a partial update is a read-modify-write by
the user. The ports are listed in the table below.

=========================  =========  =======================================
Port                       Direction  Description
=========================  =========  =======================================
``el_ram_sp``
-----------------------------------------------------------------------------
``clk``                    in         Clock
``en``                     in         Access enable
``we``                     in         Write when ``en`` is high
``addr``                   in         Word address
``wdata[WIDTH-1:0]``       in         Write data
``rdata[WIDTH-1:0]``       out        Read data
``el_ram_1r1w``
-----------------------------------------------------------------------------
``clk``                    in         Clock
``re``                     in         Read enable
``raddr``                  in         Read address
``rdata[WIDTH-1:0]``       out        Read data
``we``                     in         Write enable
``waddr``                  in         Write address
``wdata[WIDTH-1:0]``       in         Write data
=========================  =========  =======================================

Read data appears one cycle after the read (``en`` high and ``we`` low, or
``re`` high) and holds until the next read. Writes do not change ``rdata``.
In ``el_ram_1r1w`` a read of the address written in the same cycle returns
the old word, and the new word can be read from the next cycle. An address
at or above ``DEPTH`` is not allowed.

5.2 ASAP7 mapping
~~~~~~~~~~~~~~~~~

Without a define both wrappers are one behavioral array, which simulation,
lint and elaboration use. With ``EL_ASAP7`` defined, an array of more than
2,048 bits is built from ASAP7 macros tiled in depth and width, and an array
of 2,048 bits or less stays in flops. The macro is chosen from the
parameters as given in the table below.

=================  =======================================  ======================
Wrapper            Parameters                               Macro
=================  =======================================  ======================
``el_ram_sp``      ``WIDTH`` > 64 and ``DEPTH`` <= 64       ``fakeram7_64x256``
``el_ram_sp``      ``WIDTH`` > 64 and ``DEPTH`` > 64        ``fakeram7_256x256``
``el_ram_sp``      ``WIDTH`` <= 64 and ``DEPTH`` <= 128     ``fakeram7_128x64``
``el_ram_sp``      ``WIDTH`` <= 64 and ``DEPTH`` <= 256     ``fakeram7_256x32``
``el_ram_sp``      ``WIDTH`` <= 64 and ``DEPTH`` > 256      ``fakeram7_2048x39``
``el_ram_1r1w``    ``DEPTH`` <= 64                          ``fakeregfile_64x64``
``el_ram_1r1w``    ``DEPTH`` > 64                           ``fakeregfile_128x64``
=================  =======================================  ======================

The number of macros is ``ceil(DEPTH / macro depth) * ceil(WIDTH / macro
width)``. The upper address bits select a row of macros, the unused top data
bits are tied to zero, and a registered row select picks the read data. The
one-port macros have no write mask. ``el_ram_1r1w`` uses the register-file
macros because they are the only ASAP7 macros with separate read and write
ports. Their write mask is tied to all ones.

For synthesis, the file list is ``rtl/lib.f`` followed by
``rtl/lib/asap7/macros.f`` with ``EL_ASAP7`` defined, and the macros are
black boxes given to the stock flow through ``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS`` from ``$(PLATFORM_DIR)/lef`` and
``$(PLATFORM_DIR)/lib/NLDM``. Only the macros named above need to be listed.
``rtl/lib/asap7/models.f`` holds simulation models of these macros with the
pin names of the LEF and Liberty views. They are for simulation only and are
never given to synthesis.

6. AXI arbiter
--------------

6.1 Operation
~~~~~~~~~~~~~

``el_axi_arb`` merges ``CLIENTS`` AXI4 masters onto the ``m_axi`` port. The
transaction ID is ``{client, tag}`` of ``CLIENT_WIDTH`` and ``TAG_WIDTH``
bits, 3 and 5 by default and 2 and 6 in ``el_top``, where the client is the
index of the client port and the tag is the client's own. Every burst is INCR with
32-byte beats, so the client ports carry no size or burst. The write strobe
of each beat travels with its data, and every client but the flow table
ties its strobe to all ones.

Write and read addresses are granted round-robin between the clients, one
per cycle on each channel. A granted write address also enters a write order
queue of ``ORDER_DEPTH`` (8) bursts. Write data is taken only from the client
at the head of the queue, and the queue advances on that client's ``wlast``,
so bursts are never interleaved and leave in write-address order. A client
cannot send write data before its write address is granted, and on
``m_axi`` the data of a burst is held back until its address has been
issued. Write responses and read data are routed to the client named in
the ID bits above the tag. Read data of different IDs may interleave beat by beat, and the
tag is returned with every beat.

Every channel passes through a two-entry ``el_fifo``, so all ``m_axi``
outputs and all ready signals toward the clients are registered, except
``m_wvalid``, which is the AND of two registers. An address accepted from a
client appears on ``m_axi`` one cycle later at the earliest, and a response
accepted from ``m_axi`` is offered to the client one cycle later.

Note that the response channels have one queue for all clients. A client
that holds ``bready`` or ``rready`` low stalls the responses of every
client, so a client must accept its responses without waiting for another
DRAM transaction.

An error response (``bresp`` or ``rresp`` of SLVERR or DECERR) raises
``err_valid`` for one cycle, with ``err_client`` from the ID and
``err_write`` high for a write. If a write error and a read error arrive in
the same cycle, only the write error is reported. A read error is reported
for every beat that carries it.

6.2 Ports
~~~~~~~~~

The client ports are flat vectors with client ``i`` in slice ``i``. The
ports are listed in the table below, with ``C`` for ``CLIENTS``.

====================================  =========  ==========================================
Port                                  Direction  Description
====================================  =========  ==========================================
``clk``, ``rst_n``                    in         Clock and reset
``c_awvalid[C-1:0]``                  in         Write address valid
``c_awready[C-1:0]``                  out        Write address ready
``c_awtag[C*5-1:0]``                  in         Write tag
``c_awaddr[C*40-1:0]``                in         Write byte address
``c_awlen[C*8-1:0]``                  in         Write beats minus one
``c_wvalid[C-1:0]``                   in         Write data valid
``c_wready[C-1:0]``                   out        Write data ready
``c_wdata[C*256-1:0]``                in         Write data
``c_wstrb[C*32-1:0]``                 in         Write byte strobes
``c_wlast[C-1:0]``                    in         Last write beat
``c_bvalid[C-1:0]``                   out        Write response valid
``c_bready[C-1:0]``                   in         Write response ready
``c_btag[C*5-1:0]``                   out        Write response tag
``c_bresp[C*2-1:0]``                  out        Write response code
``c_arvalid[C-1:0]``                  in         Read address valid
``c_arready[C-1:0]``                  out        Read address ready
``c_artag[C*5-1:0]``                  in         Read tag
``c_araddr[C*40-1:0]``                in         Read byte address
``c_arlen[C*8-1:0]``                  in         Read beats minus one
``c_rvalid[C-1:0]``                   out        Read data valid
``c_rready[C-1:0]``                   in         Read data ready
``c_rtag[C*5-1:0]``                   out        Read data tag
``c_rdata[C*256-1:0]``                out        Read data
``c_rresp[C*2-1:0]``                  out        Read response code
``c_rlast[C-1:0]``                    out        Last read beat
``err_valid``                         out        Error response seen, one cycle
``err_client[2:0]``                   out        Client of the error
``err_write``                         out        Error was a write response
``m_aw*``, ``m_w*``, ``m_b*``         \-         ``m_axi`` write channels of ``el_top``
``m_ar*``, ``m_r*``                   \-         ``m_axi`` read channels of ``el_top``
====================================  =========  ==========================================

The master ports carry the ``el_top`` signals of the same name with the
``m_axi_`` prefix shortened to ``m_``. ``m_awsize`` and ``m_arsize`` are
always 5, and ``m_awburst`` and ``m_arburst`` always INCR.

6.3 Client rules
~~~~~~~~~~~~~~~~

The arbiter forwards bursts without checking them. Every client must keep a
burst inside one 4 KiB page, send its write data in the order of its write
addresses, and never read an address range that overlaps one of its own
writes whose response has not returned. A client that reuses a tag gets the
responses of that tag in issue order.

7. Checkers
-----------

The checkers in ``dv/checkers`` are SystemVerilog modules with concurrent
assertions, disabled while ``rst_n`` is low. ``el_lib_bind.sv`` binds
``el_fifo_chk`` and ``el_hs_chk`` into every ``el_fifo`` and
``el_fifo_sram``. The checkers are listed in the table below.

=================  ==========================================================
Checker            Properties
=================  ==========================================================
``el_hs_chk``      Valid held until ready, payload stable while stalled,
                   valid never unknown
``el_fifo_chk``    No push when full, no output while empty, count at most
                   ``DEPTH`` and equal to pushes minus pops, and for
                   ``el_fifo`` a valid output whenever count is not zero
``el_axi_chk``     Handshake rules on all five channels, INCR bursts of
                   32-byte beats, no burst across 4 KiB, no beat without a
                   strobe, partial strobes only on one-beat writes of client
                   ``STROBE_CLIENT`` (0, the flow table; -1 allows them on
                   every write), no write data ahead of its address, WLAST on beat
                   ``awlen + 1``, no response without an outstanding
                   transaction of its ID, RLAST on beat ``arlen + 1``, and
                   no read by a client that overlaps a write of the same
                   client whose response has not returned
=================  ==========================================================

``el_axi_chk`` takes the client from ``ID >> CLIENT_LSB`` (5 by default).
With ``CLIENT_LSB`` at or above ``ID_WIDTH`` it treats the port as one
client, which suits a client-side port with the tag as its ID. Note that
Verilator reports SYNCASYNCNET on a reset that is used both by asynchronous
flops and by ``disable iff``. A testbench that binds these checkers waives it
on its reset declaration.

8. Verification
---------------

Each test is a Verilator ``--binary --timing --assert`` build with the bound
checkers, random valid and ready timing from fixed seeds, random initial
register state, a reset in mid-traffic, an access in the first cycle after
reset and a cycle watchdog. Expected values come from models in the
testbench. The tests are listed in the table below and run with
``make test-lib-<name>``.

====================  =======================================================
Test                  Coverage
====================  =======================================================
``fifo``              ``el_fifo`` with ``DEPTH`` 2, 3, 4, 5 and 16 against a
                      queue model, with flags, count, ordering and one word
                      per cycle at full rate
``fifo_sram``         ``el_fifo_sram`` with ``DEPTH`` 8, 37, 64, 100 and 300
                      in the behavioral RAM build, with the same checks and a
                      bound of three cycles on a hidden head word
``fifo_sram_asap7``   The same with ``EL_ASAP7`` and the macro models
``rr_arb``            ``el_rr_arb`` with ``N`` 1, 3, 4 and 9 against a pointer
                      model, and a wait bound of ``N`` + 1 cycles under
                      constant accept
``ram``               Both wrappers against an array model, read hold, and
                      read-during-write returning the old word
``ram_asap7``         The same with ``EL_ASAP7``, covering every macro of
                      section 5.2, tiling in depth and width and the macro
                      count of each instance
``axi_arb``           Four random clients with private address regions and a
                      memory model that reorders responses across IDs,
                      interleaves read beats and applies backpressure on
                      every channel, with ``el_axi_chk`` on ``m_axi``
====================  =======================================================

The ``el_axi_chk`` rules on read overlap, 4 KiB pages and early write data
were checked to fire by running the ``axi_arb`` test with a client that
breaks each rule. The order of the FIFOs, the round-robin arbiter and the
AXI arbiter is proved by ``make formal`` (Formal Proofs, section 2). Error
responses through the AXI arbiter and synthesis of the lib blocks on their
own have not been run.
