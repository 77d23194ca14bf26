Interface
=========

Vettore-RNIC is a reliable RDMA transport for 4,096 connections between a
512-bit AXI4 host port and a 100 Gb/s Ethernet MAC. Every data packet names
its connection, message, offset and length, so the receiver writes it straight
to its final host address in whatever order it arrives. The receiver keeps
only the PSNs it is still missing, the sender retransmits selectively from a
SACK bitmap, and every connection is paced to a peak, an average and a burst.
These ideas come from the Axon host-network interface (*Axon Host-Network
Interface Architecture for Gigabit Communications*, sections 2.4 and 5.3).

This note gives everything that can be seen at the ports and registers of
``vtr_top``. A verifier should be able to build the reference model from it
alone. Numbers shared with the RTL are defined once in ``rtl/vtr_defs.vh``
and the register offsets once in ``sw/vtr_regs.h``, and both must agree with
the tables here.

Conventions
-----------

- Every header field on the wire is big-endian. Byte 0 of a stream beat is
  ``tdata[7:0]``.
- Records in host memory (descriptors, CQEs, page-table entries, interrupt
  data) are little-endian.
- A multi-word value in the register file is split with word 0 holding bits
  31:0. A MAC or IP address is held as one number whose most significant byte
  is the first byte on the wire.
- PSNs are 24 bits and are compared modulo 2^24. We write ``a < b`` for PSNs
  when ``(b - a) mod 2^24`` lies in 1 to 2^23 - 1.
- A tick is 333 cycles (999 ns). One cycle is 3.0 ns (333.3 MHz).
- Reserved fields are written as zero and ignored on read or receive.

Parameters
----------

One default build ships. The testbench covers the parameters across their
range.

=============== ============ ======== ==========================================
Parameter       Range        Default  Meaning
=============== ============ ======== ==========================================
``CONN_COUNT``  64 to 4,096  4,096    connections, contexts and gap pool entries
``GAP_RANGES``  2 to 8       8        missing ranges per connection
``READ_TAGS``   32 to 128    128      outstanding host reads, one ARID each
=============== ============ ======== ==========================================

``CONN_COUNT`` must be a power of two. The other sizes are fixed.

=================================== ==========================================
Resource                            Size
=================================== ==========================================
Memory regions                      1,024
Translation cache entries           256
Active context cache lines          64
Completion queues                   1,024
Interrupt vectors                   64
Send descriptors held on chip       2,048
Responder read work items           1,024
Receive descriptor cache entries    1,024 shared, and one per connection
Gap pool entries                    4,096 in 8 banks
Ingress buffer                      32 KiB
Transmit staging buffer             48 KiB
Pacing wheels (fine, coarse)        4,096 slots of 8 cycles, 4,096 of 32,768
Timer wheels (near, far)            2,048 slots of 1 tick, 1,024 of 1,024
Window                              64 PSNs per direction
=================================== ==========================================

Ports
-----

``vtr_top`` has one clock and one reset. There is no interrupt wire, because
interrupts are memory writes on ``m_axi``.

Clock and reset
~~~~~~~~~~~~~~~

======== === ===== ==================================================
Port     Dir Width Description
======== === ===== ==================================================
``clk``  in  1     333 MHz clock for the whole subsystem and its ports
``rst``  in  1     synchronous active-high reset, also the reset of all four interfaces
======== === ===== ==================================================

Register port (AXI4-Lite slave)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===================== === ===== ============================================
Port                  Dir Width Description
===================== === ===== ============================================
``s_axil_awaddr``     in  16    write address, byte address
``s_axil_awprot``     in  3     ignored
``s_axil_awvalid``    in  1
``s_axil_awready``    out 1
``s_axil_wdata``      in  32
``s_axil_wstrb``      in  4     must be all ones
``s_axil_wvalid``     in  1
``s_axil_wready``     out 1
``s_axil_bresp``      out 2     OKAY or SLVERR
``s_axil_bvalid``     out 1
``s_axil_bready``     in  1
``s_axil_araddr``     in  16    read address, byte address
``s_axil_arprot``     in  3     ignored
``s_axil_arvalid``    in  1
``s_axil_arready``    out 1
``s_axil_rdata``      out 32
``s_axil_rresp``      out 2     always OKAY
``s_axil_rvalid``     out 1
``s_axil_rready``     in  1
===================== === ===== ============================================

- Address bits 1:0 are ignored. Every register is 32 bits.
- AW and W can arrive in either order or together. The port takes one write
  and one read at a time, and a write's effect is complete when its B response
  is sent. Writes take effect in the order they are accepted.
- A write with ``wstrb`` other than ``4'b1111`` changes nothing and answers
  SLVERR.
- Writes to read-only or unused addresses are ignored and answer OKAY. Reads
  of unused addresses return zero.
- SLVERR is also returned for a command or doorbell written during
  initialization and for a mailbox write while a command is busy. These
  writes have no effect.

Host port (AXI4 master)
~~~~~~~~~~~~~~~~~~~~~~~

===================== === ===== ============================================
Port                  Dir Width Description
===================== === ===== ============================================
``m_axi_awid``        out 8     write ID, see below
``m_axi_awaddr``      out 64    64-byte aligned
``m_axi_awlen``       out 8     beats minus one, at most 63
``m_axi_awsize``      out 3     always ``3'b110`` (64 bytes)
``m_axi_awburst``     out 2     always INCR (``2'b01``)
``m_axi_awlock``      out 1     always 0
``m_axi_awcache``     out 4     always ``4'b0011``
``m_axi_awprot``      out 3     always ``3'b000``
``m_axi_awqos``       out 4     always 0
``m_axi_awvalid``     out 1
``m_axi_awready``     in  1
``m_axi_wdata``       out 512
``m_axi_wstrb``       out 64
``m_axi_wlast``       out 1
``m_axi_wvalid``      out 1
``m_axi_wready``      in  1
``m_axi_bid``         in  8
``m_axi_bresp``       in  2
``m_axi_bvalid``      in  1
``m_axi_bready``      out 1
``m_axi_arid``        out 8     read tag, 0 to ``READ_TAGS`` - 1
``m_axi_araddr``      out 64    64-byte aligned
``m_axi_arlen``       out 8     beats minus one, at most 3
``m_axi_arsize``      out 3     always ``3'b110``
``m_axi_arburst``     out 2     always INCR
``m_axi_arlock``      out 1     always 0
``m_axi_arcache``     out 4     always ``4'b0011``
``m_axi_arprot``      out 3     always ``3'b000``
``m_axi_arqos``       out 4     always 0
``m_axi_arvalid``     out 1
``m_axi_arready``     in  1
``m_axi_rid``         in  8
``m_axi_rdata``       in  512
``m_axi_rresp``       in  2
``m_axi_rlast``       in  1
``m_axi_rvalid``      in  1
``m_axi_rready``      out 1
===================== === ===== ============================================

The host port follows AXI4 with these rules.

- Every burst is INCR with 64-byte beats and a 64-byte aligned address. A
  burst never crosses a 4 KiB boundary.
- A read is at most 256 bytes (four beats). ARID is the read tag. A tag is
  not reused until the last R beat of its read has been taken, so the ARIDs of
  reads in flight are distinct. R data of different IDs may come back in any
  order. Two tags are held back for descriptor fetch and two for page walks.
  Page walks take their own two tags first and then shared ones, with at
  most 32 walk reads in flight, each of one beat.
- Writes use three IDs: ``8'h00`` for data placement, ``8'h01`` for CQEs and
  ``8'h02`` for interrupt messages. W beats follow AW order, and W may start
  before its AW is accepted.
- The block may hold ``bready`` and ``rready`` low, but neither depends on
  ``awready``, ``wready`` or ``arready``.
- Placement writes are issued in packet order on their one ID, so their B
  responses return in order. A CQE is issued only after the B responses of
  every placement write it covers, and an interrupt message only after the B
  responses of the CQEs it announces.
- SLVERR or DECERR on a read or write moves the connection that caused it to
  error (status ``HOST_ERROR``). This holds also for a beat of a descriptor
  read whose earlier descriptors found no room and are to be read again.
  On a CQE write it moves the CQ to error. On an interrupt message it is
  counted and nothing else happens.

Transmit stream (AXI4-Stream master)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======================== === ===== ==========================================
Port                     Dir Width Description
======================== === ===== ==========================================
``m_axis_tx_tdata``      out 512   frame bytes, byte 0 in bits 7:0
``m_axis_tx_tkeep``      out 64    valid bytes
``m_axis_tx_tlast``      out 1     last beat of a frame
``m_axis_tx_tvalid``     out 1
``m_axis_tx_tready``     in  1
======================== === ===== ==========================================

- A frame runs from the Ethernet destination address to the CRC-32 trailer
  of the transport. The MAC adds preamble and FCS. No frame is shorter than
  94 bytes, so the MAC never pads.
- ``tkeep`` is all ones on every beat except the last. On the last beat it is
  contiguous from byte 0 and not zero.
- Once the first beat of a frame is valid, ``tvalid`` stays high until the
  beat with ``tlast`` is taken. The MAC may hold ``tready`` low at any time.
- Frames are 94 to 4,210 bytes (2 to 66 beats).

Receive stream (AXI4-Stream slave)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======================== === ===== ==========================================
Port                     Dir Width Description
======================== === ===== ==========================================
``s_axis_rx_tdata``      in  512   frame bytes, byte 0 in bits 7:0
``s_axis_rx_tkeep``      in  64    valid bytes
``s_axis_rx_tlast``      in  1     last beat of a frame
``s_axis_rx_tuser``      in  1     on the last beat, the MAC found an error
``s_axis_rx_tvalid``     in  1
``s_axis_rx_tready``     out 1
======================== === ===== ==========================================

- The MAC removes the FCS and flags a bad FCS or a PHY error with ``tuser`` on
  the last beat. ``tuser`` on other beats is ignored.
- ``tvalid`` may drop between beats of a frame.
- ``s_axis_rx_tready`` is low in reset and during initialization. After
  that it falls only when the ingress buffer has no room for the next beat,
  and rises again as soon as placement frees a frame. Because the buffer
  drains faster than the line fills it while translations hit, this happens
  only behind a run of translation misses or host write backpressure. The
  MAC side must hold the frame while ``tready`` is low (there are no pause
  frames, so a MAC without its own FIFO drops it there).
- A malformed stream is handled frame by frame, and every frame ends at the
  beat with ``tlast``:

  - a beat other than the last whose ``tkeep`` is not all ones, or a last beat
    whose ``tkeep`` is zero or not contiguous from byte 0, drops the frame
    (``LENGTH``);
  - a frame longer than the ingress limit of 4,224 bytes (66 beats) is
    dropped, and its beats past the limit are taken and discarded (see
    `Receive checks`_ for its cause);
  - a frame shorter than its headers and trailer, or whose length disagrees
    with the IP and UDP length fields, is dropped (``LENGTH``).

Registers
---------

Registers are 32 bits wide at 4-byte aligned addresses in a 64 KiB space.
Doorbells sit in their own 4 KiB page at ``0x1000`` and statistics in the
page at ``0x2000``. Access types are RO (read-only), RW (read and write), WO
(write-only, reads return zero), RC (a read removes the value) and W1C (write
one to clear).

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x0000``
     - ``ID``
     - RO
     - 0x5654524E
     - ASCII ``VTRN``
   * - ``0x0004``
     - ``VERSION``
     - RO
     - 0x00010000
     - 31:16 major, 15:0 minor
   * - ``0x0008``
     - ``PARAMS``
     - RO
     - build
     - 12:0 ``CONN_COUNT``, 19:16 ``GAP_RANGES``, 31:24 ``READ_TAGS``
   * - ``0x0010``
     - ``CONTROL``
     - RW
     - 0
     - 0 ``ENABLE``
   * - ``0x0014``
     - ``STATUS``
     - RO
     - 0
     - 0 ``INIT_DONE``, 1 ``CMD_BUSY``, 2 ``EVENT_PENDING``
   * - ``0x0020``
     - ``MAC_LO``
     - RW
     - 0
     - local MAC bits 31:0
   * - ``0x0024``
     - ``MAC_HI``
     - RW
     - 0
     - 15:0 local MAC bits 47:32
   * - ``0x0028``
     - ``IP4``
     - RW
     - 0
     - local IPv4 address
   * - ``0x0030``
     - ``IP6_0``
     - RW
     - 0
     - local IPv6 bits 31:0
   * - ``0x0034``
     - ``IP6_1``
     - RW
     - 0
     - local IPv6 bits 63:32
   * - ``0x0038``
     - ``IP6_2``
     - RW
     - 0
     - local IPv6 bits 95:64
   * - ``0x003C``
     - ``IP6_3``
     - RW
     - 0
     - local IPv6 bits 127:96
   * - ``0x0040``
     - ``UDP_PORT``
     - RW
     - 0x000012B8
     - 15:0 UDP destination port of every frame
   * - ``0x0044``
     - ``DESC_CREDIT``
     - RW
     - 0x00080010
     - 6:0 send descriptors held per connection (1 to 64), 22:16 receive
       descriptors read ahead of the SENDs per connection (1 to 64)
   * - ``0x0048``
     - ``ACK_COALESCE``
     - RW
     - 8
     - 6:0 packets applied per ACK (1 to 64)
   * - ``0x004C``
     - ``CC_DECREASE``
     - RW
     - 0x0000C000
     - 15:0 rate factor on an ECN echo, 0.16 fixed point
   * - ``0x0050``
     - ``CC_INTERVAL``
     - RW
     - 50
     - 15:0 ticks between two decreases of one connection
   * - ``0x0054``
     - ``CC_INCREASE``
     - RW
     - 0x0000F5C3
     - additive step, bytes per cycle in 8.24 fixed point
   * - ``0x0058``
     - ``CC_SWEEP``
     - RW
     - 64
     - 15:0 ticks between increase sweeps (16 or more)
   * - ``0x005C``
     - ``RNR_DELAY``
     - RW
     - 64
     - 19:0 ticks to wait after an RNR NAK (8 to 1,001,001)
   * - ``0x0060``
     - ``RETRY_LIMIT``
     - RW
     - 7
     - 3:0 timeouts allowed before error
   * - ``0x0064``
     - ``EVENT_VECTOR``
     - RW
     - 0
     - 5:0 vector, 31 enable
   * - ``0x0068``
     - ``EVENT_STATUS``
     - RO, W1C
     - 0
     - 6:0 events queued, 31 overflow (W1C)
   * - ``0x006C``
     - ``EVENT_DATA``
     - RC
     - 0
     - 31 valid, 30:28 type, 27:20 cause, 11:0 index
   * - ``0x0070``
     - ``STATS_CONTROL``
     - WO
     - 0
     - 0 ``CLEAR``

- ``PARAMS`` reads the build's values, so 0x80081000 for the default build
  (4,096 connections, 8 ranges, 128 tags).
- ``ENABLE`` clear stops the pacer's releases and drops as ``NOT_READY``
  every received frame that passes the checks before that cause. While it
  is clear the pacer's schedule stands still, so a departure d cycles away
  when it is cleared is d cycles after it is set. Packets released before
  the clear are still sent, and a frame already on the transmit stream is
  not cut. Commands and doorbells work either way.
- ``INIT_DONE`` is set when the initialization sweep after reset ends.
  ``EVENT_PENDING`` is set while the event FIFO is not empty.
- The CC step reset value is 10 Mb/s (0.00375 bytes per cycle). The decrease
  factor reset value is 0.75.
- A value written outside a field's stated range is clamped to the range.

Asynchronous events
~~~~~~~~~~~~~~~~~~~

Events the host did not ask for are queued in a 64-entry FIFO read through
``EVENT_DATA``. A read of ``EVENT_DATA`` returns the oldest event with bit 31
set and removes it, or returns zero when the FIFO is empty. When an event is
queued and ``EVENT_VECTOR`` bit 31 is set, the vector's interrupt message is
sent. An event that finds the FIFO full is lost and sets the overflow bit.

==== ========================== ====================== ==================
Type Event                      Cause (27:20)          Index (11:0)
==== ========================== ====================== ==================
1    connection entered error   completion status      connection index
2    CQ entered error           0 overflow, 6 host     CQ number
==== ========================== ====================== ==================

Command mailbox
~~~~~~~~~~~~~~~

========== ============== ====== ===== =========================================
Offset     Name           Access Reset Fields
========== ============== ====== ===== =========================================
``0x0100`` ``CMD_ARG0``   RW     0     argument words 0 to 23 at ``0x0100 + 4n``
``0x015C`` ``CMD_ARG23``  RW     0
``0x0180`` ``CMD_RES0``   RO     0     result words 0 to 7 at ``0x0180 + 4n``
``0x019C`` ``CMD_RES7``   RO     0
``0x01C0`` ``CMD_OPCODE`` WO     0     7:0 opcode, the write starts the command
``0x01C4`` ``CMD_STATUS`` RO     0     31 busy, 15:8 opcode, 7:0 error code
========== ============== ====== ===== =========================================

Software writes the arguments, then the opcode. ``CMD_STATUS`` busy is set
in the cycle the opcode write is accepted and clears when the command is
complete. The results and the error code are valid once busy is clear. A
command that returns an error changes nothing. One command runs at a time.
An opcode or argument written while busy answers SLVERR and is dropped. An
opcode written during initialization answers SLVERR and sets the error code
to ``INITIALIZING``.

Doorbells
~~~~~~~~~

========== =============== ====== ===========================================
Offset     Name            Access Fields
========== =============== ====== ===========================================
``0x1000`` ``SQ_DOORBELL`` WO     31:20 connection index, 15:0 producer index
``0x1004`` ``RQ_DOORBELL`` WO     31:20 connection index, 15:0 producer index
``0x1008`` ``CQ_DOORBELL`` WO     31:22 CQ number, 20 arm, 15:0 consumer index
========== =============== ====== ===========================================

A doorbell carries its connection or CQ in the written value, so 4,096
connections need no address space of their own. Their rules are given under
`Doorbells and queues`_.

Statistics
~~~~~~~~~~

Every counter is 48 bits and occupies two words. The low word is at the
counter's offset and bits 47:32 at offset + 4. A read of the low word also
copies bits 47:32 into a holding register, which the next read of the high
word returns, so a low-then-high pair is consistent. Counters wrap modulo
2^48. Writing 1 to ``STATS_CONTROL.CLEAR`` clears every counter and both
lateness maximums at once, and reset clears them too. An event in the cycle
of the clear is lost.

Receive drop counters sit at ``0x2000 + 8 * cause``. Each received frame is
counted in ``RX_FRAMES`` and, when it is dropped, in exactly one drop
counter, the lowest-numbered cause that applies. For a frame dropped for its
``tkeep``, the ``RX_BYTES`` count is free.

==== ================= ========== ============================================
Code Cause             Offset     Frame dropped because
==== ================= ========== ============================================
0    ``MAC_ERROR``     ``0x2000`` ``tuser`` set on the last beat
1    ``ETHERTYPE``     ``0x2008`` EtherType is neither IPv4 nor IPv6
2    ``DST_MAC``       ``0x2010`` destination MAC is not the local MAC
3    ``IP_HEADER``     ``0x2018`` IP version, header length, fragment or next header wrong
4    ``IP_CSUM``       ``0x2020`` IPv4 header checksum wrong
5    ``DST_IP``        ``0x2028`` destination IP is not the local address
6    ``UDP_PORT``      ``0x2030`` UDP destination port is not ``UDP_PORT``
7    ``UDP_CSUM``      ``0x2038`` UDP checksum wrong, or zero on IPv6
8    ``LENGTH``        ``0x2040`` stream format or a length field wrong
9    ``CRC``           ``0x2048`` transport CRC-32 trailer wrong
10   ``OPCODE``        ``0x2050`` unknown transport opcode
11   ``UNKNOWN_CONN``  ``0x2058`` destination connection not in the hash table
12   ``SRC_MISMATCH``  ``0x2060`` source IP or IP version differs from the connection
13   ``NOT_READY``     ``0x2068`` connection not ready, stale generation, or ``ENABLE`` clear
14   ``WINDOW``        ``0x2070`` PSN outside the window, or an ACK beyond the next PSN
15   ``DUPLICATE``     ``0x2078`` PSN already received, or a stale ACK
16   ``NO_RANGE``      ``0x2080`` a new missing range would be needed and none is free
17   ``RNR``           ``0x2088`` no receive descriptor or no responder slot (RNR NAK sent)
18   ``ACCESS``        ``0x2090`` region or SEND length fault (access NAK sent), or PSN above the refusal mark
19   ``INVALID``       ``0x2098`` header fields inconsistent for the opcode (invalid NAK sent)
20   ``OVERFLOW``      ``0x20A0`` frame longer than the ingress limit
==== ================= ========== ============================================

========== ===================== ==============================================
Offset     Counter               Counts
========== ===================== ==============================================
``0x2100`` ``TX_FRAMES``         frames sent on ``m_axis_tx``
``0x2108`` ``TX_BYTES``          their bytes, Ethernet header through CRC trailer
``0x2110`` ``TX_ACKS``           ACK frames sent, NAKs included
``0x2118`` ``TX_RETRANSMITS``    data packets sent again
``0x2120`` ``RX_FRAMES``         frames taken on ``s_axis_rx``
``0x2128`` ``RX_BYTES``          their bytes
``0x2130`` ``RX_ADMITTED``       data packets admitted
``0x2138`` ``RX_ACKS``           ACK frames accepted, NAKs included
``0x2140`` ``TIMEOUTS``          retransmission timer expiries, probes excluded
``0x2148`` ``RETRY_EXCEEDED``    connections moved to error by the retry limit
``0x2150`` ``NAK_TX_RNR``        NAKs sent, by syndrome
``0x2158`` ``NAK_TX_ACCESS``
``0x2160`` ``NAK_TX_INVALID``
``0x2168`` ``NAK_RX_RNR``        NAKs received, by syndrome
``0x2170`` ``NAK_RX_ACCESS``
``0x2178`` ``NAK_RX_INVALID``
``0x2180`` ``ECN_CE_RX``         admitted data frames with CE
``0x2188`` ``ECN_ECHO_RX``       ACKs received with ``ECN_ECHO``
``0x2190`` ``CC_DECREASES``      rate decreases applied
``0x2198`` ``HOST_ERRORS``       SLVERR or DECERR responses on ``m_axi``
``0x21A0`` ``CQ_OVERFLOWS``      CQEs discarded because their CQ was full or in error
``0x21A8`` ``DOORBELL_ERRORS``   doorbells ignored
``0x21B0`` ``CONN_ERRORS``       connections that entered error
========== ===================== ==============================================

Every frame taken is admitted, accepted as an ACK, dropped under one cause,
or still in flight, so once traffic stops ``RX_FRAMES`` equals
``RX_ADMITTED`` plus ``RX_ACKS`` plus the drop counters.

``HOST_ERRORS`` adds one for every R and every B transfer on ``m_axi`` whose
response is SLVERR or DECERR, so a read burst answered with errors on n
beats adds n.

Pacing lateness is kept as two histograms of eight bins and two maximums.
Release lateness is the release cycle minus the ideal departure rounded up to
a cycle. Port lateness is the cycle the frame's first beat is taken on
``m_axis_tx`` minus the same ideal departure. ACK frames are not paced and
not counted here. A release that finds nothing to send is not counted
either, so the release histogram counts data packets.

========== ====================== ======================================
Offset     Counter                Lateness in cycles
========== ====================== ======================================
``0x2200`` ``RELEASE_LATE_BIN0``  0
``0x2208`` ``RELEASE_LATE_BIN1``  1 to 3
``0x2210`` ``RELEASE_LATE_BIN2``  4 to 7
``0x2218`` ``RELEASE_LATE_BIN3``  8 to 11
``0x2220`` ``RELEASE_LATE_BIN4``  12 to 16
``0x2228`` ``RELEASE_LATE_BIN5``  17 to 32
``0x2230`` ``RELEASE_LATE_BIN6``  33 to 64
``0x2238`` ``RELEASE_LATE_BIN7``  65 or more
``0x2240`` ``PORT_LATE_BIN0``     0 to 15
``0x2248`` ``PORT_LATE_BIN1``     16 to 63
``0x2250`` ``PORT_LATE_BIN2``     64 to 255
``0x2258`` ``PORT_LATE_BIN3``     256 to 1,023
``0x2260`` ``PORT_LATE_BIN4``     1,024 to 4,095
``0x2268`` ``PORT_LATE_BIN5``     4,096 to 16,383
``0x2270`` ``PORT_LATE_BIN6``     16,384 to 65,535
``0x2278`` ``PORT_LATE_BIN7``     65,536 or more
``0x2280`` ``RELEASE_LATE_MAX``   largest release lateness, saturates at 2^32 - 1
``0x2288`` ``PORT_LATE_MAX``      largest port lateness, saturates at 2^32 - 1
========== ====================== ======================================

The release target is met when bins 5 to 7 stay zero. The two maximums are
32 bits and read as one word each.

Commands
--------

Every command names its object by index and takes its arguments from fixed
words, so a field has the same word and bits in every command that uses it.
Unused argument words are ignored.

========== ===================== ======================================
Opcode     Command               Arguments
========== ===================== ======================================
``0x01``   ``CONN_CREATE``       ARG0 to ARG20
``0x02``   ``CONN_MODIFY``       ARG0, ARG21 and the fields it selects
``0x03``   ``CONN_DESTROY``      ARG0
``0x04``   ``CONN_QUERY``        ARG0
``0x10``   ``REGION_REGISTER``   ARG0 to ARG8
``0x11``   ``REGION_DEREGISTER`` ARG0
``0x20``   ``CQ_CREATE``         ARG0 to ARG3
``0x21``   ``CQ_DESTROY``        ARG0
``0x30``   ``VECTOR_SET``        ARG0 to ARG3
========== ===================== ======================================

==== ================== ======================================================
Code Error              Meaning
==== ================== ======================================================
0    ``OK``             done
1    ``BAD_ARGUMENT``   unknown opcode or an argument out of range
2    ``IN_USE``         the connection or CQ index is taken, the local connection number is already known, or a connection still names the CQ
3    ``NOT_FOUND``      the connection, region or CQ named is not created
4    ``HASH_FULL``      the hash bucket of the local connection number is full
5    ``INITIALIZING``   the opcode was written during initialization
6    ``REGION_BUSY``    the region index is already registered
==== ================== ======================================================

When several errors apply, the lowest code is reported.

Connection create
~~~~~~~~~~~~~~~~~

======= ======= ================================================================
Word    Bits    Field
======= ======= ================================================================
ARG0    11:0    connection index, 0 to ``CONN_COUNT`` - 1
ARG0    13:12   MTU code: 0 is 1 KiB, 1 is 2 KiB, 2 is 4 KiB
ARG0    14      retransmit mode: 0 preempt, 1 wait
ARG0    15      1 for IPv6, 0 for IPv4
ARG0    19:16   send queue size, log2 entries, 1 to 15
ARG0    23:20   receive queue size, log2 entries, 1 to 15
ARG1    23:0    local connection number, the number peers put in their packets
ARG2    23:0    remote connection number, put in every packet sent
ARG3    31:0    remote MAC bits 31:0 (the next hop)
ARG4    15:0    remote MAC bits 47:32
ARG4    31:16   UDP source port
ARG5-8  31:0    remote IP address, bits 31:0 in ARG5, an IPv4 address in ARG5 alone
ARG9    15:0    protection domain
ARG10   9:0     send CQ
ARG10   25:16   receive CQ
ARG11   31:0    send queue base bits 31:0
ARG12   31:0    send queue base bits 63:32
ARG13   31:0    receive queue base bits 31:0
ARG14   31:0    receive queue base bits 63:32
ARG15   23:0    initial send PSN
ARG16   23:0    initial receive PSN, the peer's initial send PSN
ARG17   19:0    initial RTO in ticks, 8 to 1,001,001
ARG18   31:0    peak rate, bytes per cycle, 8.24 fixed point
ARG19   31:0    average rate, bytes per cycle, 8.24 fixed point
ARG20   31:0    burst size in bytes
======= ======= ================================================================

Result: ``CMD_RES0`` bits 7:0 hold the new generation of the index, which is
incremented by every create of it. A reset sets every generation to zero.

Create fails with ``BAD_ARGUMENT`` when the index is out of range, the MTU
code is 3, a queue size is out of range, a queue base is not aligned to the
smaller of the queue's size in bytes and 4 KiB, the RTO is out of range, a
rate is outside 0x0000F5C3 to 0x25800000 (10 Mb/s to 100 Gb/s), the average
exceeds the peak, the burst is zero, or the burst takes 2^27 cycles or more
at the average rate (burst at or above 8 times the raw average). It fails
with ``IN_USE`` when the index is not free or the local connection number is
already in the hash table, with ``NOT_FOUND`` when either CQ is not created,
and with ``HASH_FULL`` when the number's bucket already holds four entries.

A created connection is ``READY`` with both ring indices, the send and read
sequences and the receive sequence at zero. Its CC rate starts at the peak.

Software must give every incarnation a local connection number that was not
used in the previous 1 s (the largest RTO), so that packets and ACKs of a
destroyed connection still in the network miss in the hash table. We
recommend a rotating count in the upper bits of the number and a random
initial PSN.

Connection modify
~~~~~~~~~~~~~~~~~

ARG0 bits 11:0 name the connection and ARG21 selects the changes. Each field
keeps its word and bits from the create table.

======= ==== ================================ =========================
Word    Bit  Change                           Fields used
======= ==== ================================ =========================
ARG21   0    rates                            ARG18, ARG19, ARG20
ARG21   1    retransmit mode                  ARG0 bit 14
ARG21   2    RTO                              ARG17
ARG21   3    move to error                    none
======= ==== ================================ =========================

- New rates apply to the next departure that the pacer computes after the
  command completes. The CC rate is reset to the new peak.
- A new retransmit mode applies at the builder's next choice of packet.
- A new RTO applies from the next arming of the timer. RES6 of
  ``CONN_QUERY`` is the RTO of the next arming, so a modified RTO shows as
  soon as the command completes.
- Move to error puts the connection in ``ERROR`` with cause ``FLUSHED``
  (see `Errors`_). A connection already in error stays in it.

Errors: ``NOT_FOUND`` when the connection is free, ``BAD_ARGUMENT`` for the
range rules of create.

Connection destroy
~~~~~~~~~~~~~~~~~~

ARG0 bits 11:0 name the connection. Destroy removes the hash entry at once,
so later packets are dropped as ``UNKNOWN_CONN``, puts the connection in
``DRAIN`` and stops its pacing, timer and ACKs. It then waits until every
host read that was outstanding for the connection when the command started
has returned its last R beat (the data is discarded), discards its
descriptors without writing CQEs, returns its gap ranges to the pool and sets
the state to ``FREE``. The command completes after all of that. Its queued
frames are stopped as given in `Stopping a connection's frames`_. Software that wants
flush completions moves the connection to error first and waits for them.

Errors: ``NOT_FOUND`` when the connection is free.

Connection query
~~~~~~~~~~~~~~~~

ARG0 bits 11:0 name the connection.

======== ======= ===================================================
Word     Bits    Field
======== ======= ===================================================
RES0     1:0     state: 1 ``READY``, 2 ``ERROR``, 3 ``DRAIN``
RES0     15:8    generation
RES0     23:16   error cause, a completion status (0 while ready)
RES1     23:0    next PSN to send
RES2     23:0    oldest unacknowledged PSN
RES3     23:0    expected PSN (receive side, admission view)
RES4     23:0    placed PSN (receive side)
RES5     3:0     retries since the cumulative PSN last advanced
RES6     19:0    RTO of the next arming in ticks
RES7     15:0    send queue consumer index (descriptors completed)
RES7     31:16   receive queue consumer index (descriptors completed)
======== ======= ===================================================

Errors: ``NOT_FOUND`` when the connection is free.

Each result is one snapshot, taken at some cycle while the command runs, and
the results are not atomic with traffic or with each other. The two indices
of RES7 are taken in the same cycle. They count the descriptors completed on
each ring, with ``FLUSHED`` and other error completions and unsignaled sends
included. Read responses that the connection sends are not descriptors and
are not counted. Against completions in flight, RES7 follows these rules:

- every descriptor whose CQE was written to its CQ before ``CMD_OPCODE`` was
  written is counted, and so is every unsignaled send before it in ring
  order;
- a descriptor can be counted before its CQE is written;
- two queries of one connection that are not separated by a destroy never
  return a smaller index (modulo 2^16) the second time.

When no completion of the connection is in flight, RES7 equals the number
of descriptors completed on each ring.

Region register
~~~~~~~~~~~~~~~

======= ======= ==========================================================
Word    Bits    Field
======= ======= ==========================================================
ARG0    9:0     region index
ARG0    19:16   rights: 16 local read, 17 local write, 18 remote read, 19 remote write
ARG0    25:24   page size: 0 is 4 KiB, 1 is 64 KiB, 2 is 2 MiB
ARG1    31:0    key, bits 9:0 equal to the index
ARG2    15:0    protection domain
ARG3-4  31:0    base virtual address, bits 31:0 in ARG3
ARG5-6  31:0    length in bytes, bits 31:0 in ARG5
ARG7-8  31:0    page-table base address, bits 31:0 in ARG7, 64-byte aligned
======= ======= ==========================================================

Errors: ``BAD_ARGUMENT`` when bits 9:0 of the key differ from the index, the
length is zero, base plus length passes 2^64, the page code is 3 or the page
table is misaligned, and ``REGION_BUSY`` when the index is registered.

Region deregister
~~~~~~~~~~~~~~~~~

ARG0 bits 9:0 name the region. Deregister refuses new walks and new
admissions against the region at once, waits for its outstanding walks and
discards their results, invalidates its translation cache entries, and
completes only after every placement write that was checked against the
region has its B response. After completion no host access uses the region.
A packet refused by the deregister is NAKed (``ACCESS``), and a transmit
payload read refused by it completes its descriptor with ``LOCAL_ACCESS``.
A READ_REQUEST counts as admitted, and so is not refused by a later
deregister, once it has asked for its responder slot.

Errors: ``NOT_FOUND`` when the region is not registered.

CQ create and destroy
~~~~~~~~~~~~~~~~~~~~~

======= ======= ==========================================================
Word    Bits    Field
======= ======= ==========================================================
ARG0    9:0     CQ number
ARG0    19:16   size, log2 entries, 1 to 15
ARG0    29:24   interrupt vector
ARG1-2  31:0    ring base, bits 31:0 in ARG1, aligned to the smaller of the ring size and 4 KiB
ARG3    15:0    moderation count, 1 to 65,535
ARG3    31:16   moderation time in ticks, 0 for none
======= ======= ==========================================================

Create fails with ``BAD_ARGUMENT`` for a value out of range or a misaligned
base and with ``IN_USE`` when the CQ exists. A new CQ has producer and
consumer index zero and is not armed. Destroy (ARG0 bits 9:0) fails with
``IN_USE`` while a connection names the CQ and with ``NOT_FOUND`` when the
CQ does not exist.

Interrupt vector set
~~~~~~~~~~~~~~~~~~~~

======= ======= ==========================================================
Word    Bits    Field
======= ======= ==========================================================
ARG0    5:0     vector
ARG0    8       mask
ARG1-2  31:0    message address, bits 31:0 in ARG1, 4-byte aligned
ARG3    31:0    message data
======= ======= ==========================================================

Errors: ``BAD_ARGUMENT`` for a misaligned address. Vectors are zero and
masked after reset. A message raised on a masked vector is held pending and
sent when a later set clears the mask, once for any number of raises.

Doorbells and queues
--------------------

Rings live in host memory. A ring has 2^n entries and its indices are
free-running 16-bit counts, so entry ``i`` is at ``base + (i mod 2^n) x
entry size`` and the ring is full when producer minus consumer is 2^n.

- ``SQ_DOORBELL`` gives the new producer index of a send queue. Descriptors
  from the previous producer index up to the new one are posted. The block
  reads them in order, holding at most ``DESC_CREDIT`` bits 6:0 of them per
  connection.
- ``RQ_DOORBELL`` gives the new producer index of a receive queue. The
  descriptor of a SEND with message id ``m`` is posted when ``(m - R) mod
  2^16`` is below ``(producer - R) mod 2^16``, where ``R`` is the next
  receive sequence to complete. The block reads posted receive descriptors
  ahead of the SENDs that use them. Per connection, ``DESC_CREDIT`` bits
  22:16 bound the descriptors read or being read past the newest one that a
  packet of a SEND has found at admission (the highest receive sequence
  found, plus one). A found descriptor stays cached until its SEND
  completes, so more descriptors than the credit can be cached while SENDs
  are in flight. The bound moves back only on a create.
- Several reads of one receive ring can be in flight at once. Each covers
  at most eight descriptors inside one 256-byte block of the ring, and the
  descriptors are cached in ring order whatever order the reads return in.
  A read that the credit would cut short waits until the credit covers it,
  unless no descriptor of the ring is read ahead.
- The descriptor stores are shared by all connections. When a fetched
  descriptor finds no room, the block stops reading that ring and reads the
  descriptor again only after a descriptor or message of any connection has
  been freed, at most one read again per freed entry. Software sees the
  ring's descriptors start later, never a lost or duplicated completion, and
  no descriptor reads are spent while nothing is freed. A send ring can
  wait this way as long as the other connections hold their descriptors, so
  the sum of the credits of the active connections should stay within the
  stores (2,048 send descriptors and 1,024 receive descriptors).
- Every connection also has one receive descriptor entry of its own. A
  fetched receive descriptor takes any free shared entry, and its
  connection's own entry only when all 1,024 are in use. A receive
  descriptor is therefore refused only while the shared entries are full
  and its connection holds a descriptor in its own entry, and the SEND that
  consumes it frees the entry. Refused descriptors are read again in the
  order their rings stopped, one ring per freed entry of any connection, and
  a ring whose own entry is freed is read again at once. No descriptor is
  read again while nothing is freed.
- Fetched send descriptors and the messages being sent share one table,
  and every part of it keeps one place for a message being sent. A fetched
  descriptor that would take that place waits in host memory as above. A
  message that finds its part of the table full is sent later, once a
  message of any connection that shares that part is acknowledged. Sending
  is delayed, never stopped, while acknowledgments arrive, and no
  completion is lost or reordered.
- ``CQ_DOORBELL`` gives the new consumer index of a CQ, and with bit 20 set
  also arms it.

Doorbell rules:

- A doorbell is a posted write. Its effect is never lost, whatever the
  connection is doing, and a later doorbell supersedes an earlier one that
  has not been acted on. The write is answered without waiting for the
  doorbell to be acted on.
- A doorbell that names an index at or beyond ``CONN_COUNT``, a free
  connection or a CQ that does not exist is ignored and counted in
  ``DOORBELL_ERRORS``.
- A producer index ``q`` replacing ``p`` on a ring whose block-side consumer
  index is ``c`` is taken only when ``(p - c) <= (q - c) <= 2^n``, all
  modulo 2^16. A CQ consumer index ``q`` replacing ``c`` with producer index
  ``p`` is taken only when ``(q - c) <= (p - c)``. Any other doorbell is
  ignored and counted the same way.
- Send and receive descriptors posted to a connection in error complete with
  ``FLUSHED``.
- During initialization a doorbell answers SLVERR and is dropped, without a
  count in ``DOORBELL_ERRORS``.
- A doorbell superseded before it is acted on is never judged or counted.

Send descriptor
~~~~~~~~~~~~~~~

64 bytes, little-endian.

====== ===== ================ ==============================================
Byte   Size  Field            Meaning
====== ===== ================ ==============================================
0      1     opcode           1 SEND, 2 WRITE, 3 READ
1      1     flags            bit 0 signaled, other bits reserved
2      2     reserved
4      4     length           message length in bytes, below 2^31
8      8     work id          returned in the CQE
16     8     local address    source of a SEND or WRITE, sink of a READ
24     4     local key
28     4     remote key       WRITE target or READ source
32     8     remote address
40     24    reserved
====== ===== ================ ==============================================

A signaled descriptor gets a CQE when it completes. An unsignaled one gets a
CQE only when it completes with an error status. A descriptor with an unknown
opcode, reserved flag bits set or a length of 2^31 or more completes with
``LENGTH`` and moves the connection to error.

Receive descriptor
~~~~~~~~~~~~~~~~~~

32 bytes, little-endian.

====== ===== ================ ==============================================
Byte   Size  Field            Meaning
====== ===== ================ ==============================================
0      8     work id          returned in the CQE
8      8     address          start of the buffer
16     4     key              region of the buffer
20     4     length           buffer length in bytes
24     8     reserved
====== ===== ================ ==============================================

Completion queue entry
~~~~~~~~~~~~~~~~~~~~~~

32 bytes, little-endian, written as one beat with 32 strobes set.

====== ===== ================ ==============================================
Byte   Size  Field            Meaning
====== ===== ================ ==============================================
0      8     work id          from the descriptor
8      4     byte count       message length (receive) or descriptor length
12     4     connection       bits 11:0 connection index, other bits zero
16     4     ring index       16-bit ring index of the descriptor, upper bits zero
20     1     opcode           1 SEND, 2 WRITE, 3 READ, 0x81 receive
21     1     status           completion status
22     1     reserved
23     1     flags            bit 7 phase, other bits zero
24     8     reserved
====== ===== ================ ==============================================

The CQE written at producer count ``p`` of a ring of 2^n entries has phase
``1 - ((p >> n) & 1)``, so the first pass writes phase 1 over a ring that
software zeroed. A CQE is never written over an entry that software has not
consumed (see `Completions and interrupts`_).

================== ==== ======================================================
Status             Code Meaning
================== ==== ======================================================
``SUCCESS``        0    completed
``LOCAL_ACCESS``   1    a local buffer failed its key, domain, bounds, rights or presence check
``REMOTE_ACCESS``  2    the peer sent an access NAK
``REMOTE_INVALID`` 3    the peer sent an invalid-request NAK, or a read response did not match
``RETRY_EXCEEDED`` 4    more timeouts than ``RETRY_LIMIT``
``FLUSHED``        5    the connection was in error
``HOST_ERROR``     6    a host read or write returned SLVERR or DECERR
``LENGTH``         7    the descriptor was malformed
================== ==== ======================================================

Interrupt message
~~~~~~~~~~~~~~~~~

An interrupt message is one write on ID ``8'h02``: a single beat at the
vector's address rounded down to 64 bytes, with the four strobes of the
address's 4-byte word set and the vector's 32-bit data in those bytes,
little-endian.

Regions, keys and page tables
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A key is the region index in bits 9:0 and a software tag in bits 31:10. An
access is allowed only when all of these hold:

- the region is registered and its stored key equals the key;
- its protection domain equals the connection's;
- the bytes lie within ``[base, base + length)``;
- the region grants the right (local read for a SEND or WRITE source, local
  write for a receive buffer and a READ sink, remote write for a WRITE target,
  remote read for a READ source);
- every page touched is present.

An access of zero bytes is not checked. The page table is a flat array of
8-byte little-endian entries, one per page that the region touches. The
entry for virtual address ``v`` is at ``table + 8 x ((v >> s) - (base >>
s))`` for a page of 2^s bytes. Bit 0 is present and bits 63:12 hold the host
physical address of the page, whose bits below the page size must be zero.
The translation of ``v`` is that page address plus ``v mod 2^s``. Walks read
64 bytes (eight entries) at a time.

Placement can read a registered region's page table at any time, for posted
receive buffers and for pages near recent accesses, ahead of any packet that
needs them. These reads change nothing that software sees but ``HOST_ERRORS``,
and a read error is charged only to a packet that needs that entry.

Wire format
-----------

A frame is Ethernet II, then IPv4 or IPv6, then UDP, a 48-byte transport
header, the payload and a 4-byte CRC-32 trailer.

========== ================ ================ ==============================
Layer      IPv4 offset      IPv6 offset      Size
========== ================ ================ ==============================
Ethernet   0                0                14
IP         14               14               20 or 40
UDP        34               54               8
Transport  42               62               48
Payload    90               110              0 to one MTU
CRC        90 + payload     110 + payload    4
========== ================ ================ ==============================

Header overhead is 94 bytes on IPv4 and 114 on IPv6.

Ethernet and IP
~~~~~~~~~~~~~~~

- Ethernet: destination is the connection's remote MAC, source is the local
  MAC, EtherType 0x0800 or 0x86DD. No VLAN tag.
- IPv4: version and length 0x45, DSCP 0 with the ECN code point below, total
  length, identification 0, flags DF (0x4000) with fragment offset 0, TTL 64,
  protocol 17, header checksum, source ``IP4``, destination the remote IP. No
  options.
- IPv6: version 6, traffic class DSCP 0 with the ECN code point, flow label 0,
  payload length, next header 17, hop limit 64, source ``IP6``, destination
  the remote IP. No extension headers.
- ECN: data frames are sent ECT(0) (``2'b10``) and ACK frames Not-ECT.
- UDP: source port from the connection, destination port ``UDP_PORT``,
  length, checksum. The checksum is zero on IPv4. On IPv6 it covers the
  pseudo-header, UDP header, transport header, payload and CRC trailer.

Transport header
~~~~~~~~~~~~~~~~

Offsets are from the start of the transport header.

====== ===== ============== ==================================================
Offset Size  Field          Meaning
====== ===== ============== ==================================================
0      1     opcode         1 SEND, 2 WRITE, 3 READ_REQUEST, 4 READ_RESPONSE, 5 ACK
1      1     flags          7 ACK_REQ, 6 ECN_ECHO, 5 SACK_VALID, 4 LAST, 3 FIRST
2      1     syndrome       ACK only: 0 OK, 1 RNR, 2 access, 3 invalid request
3      2     reserved
5      3     connection     destination connection number (the receiver's local number)
8      1     reserved
9      3     PSN            data: the packet's PSN. ACK: the cumulative PSN
12     4     message id     see below
16     4     offset         byte offset of the payload in its message
20     4     message length bytes in the whole message
24     4     key            see below
28     8     address        see below
36     1     reserved
37     3     SACK base      ACK only: equal to the cumulative PSN
40     8     SACK bitmap    ACK only: bit i set when PSN base + i is received and placed
====== ===== ============== ==================================================

Bit 0 of the SACK bitmap is bit 0 of byte 47. Fields that an opcode does not
use are zero. The opcodes use the message id, key and address as follows.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Message id
     - Key and address
     - Payload
   * - SEND
     - receive sequence at the peer
     - zero
     - message bytes
   * - WRITE
     - sender's transmit message sequence
     - target of the message start
     - message bytes
   * - READ_REQUEST
     - requester's read sequence
     - source at the responder
     - 16 bytes: sink key, reserved, sink address
   * - READ_RESPONSE
     - the read sequence
     - echoed sink key and address
     - read bytes
   * - ACK
     - NAK only: refused PSN in bits 23:0
     - zero
     - none

- The sequences are 16-bit counts starting at zero at create, carried in bits
  15:0 with bits 31:16 zero.
- A message of length ``L`` with an MTU of ``M`` bytes is
  ``max(1, ceil(L / M))`` packets. Every packet except the last carries
  exactly ``M`` bytes, so its offset is its index in the message times ``M``.
  FIRST is set on the packet at offset 0 and LAST on the last one. A message
  of length zero is one packet with both flags and no payload.
- A READ_REQUEST is one packet with ``offset`` 0 and ``message length`` the
  read length. Its 16-byte payload holds the sink key (bytes 0 to 3), four
  reserved bytes and the sink address (bytes 8 to 15), big-endian. The
  responder answers with a READ_RESPONSE message in its own transmit PSN
  space, segmented like a WRITE of the read length.
- ACK_REQ asks the receiver for an ACK. The sender sets it on the last packet
  of every message, on every retransmission and on the packet that fills the
  window.
- ECN_ECHO is set on an ACK when a data frame with CE was received since the
  previous ACK.
- An ACK carries the cumulative PSN ``C``: every PSN before ``C`` has been
  received and placed. The SACK base equals ``C`` and bit 0 of the bitmap is
  always clear. SACK_VALID is set when the bitmap is not zero.
- A NAK is an ACK with a syndrome other than OK. Its cumulative and SACK
  fields are valid, it names the refused PSN in the message id, and it is
  never merged with another ACK.

CRC trailer
~~~~~~~~~~~

The trailer is the CRC-32 of the IEEE polynomial, as zlib's ``crc32``
computes it, over the transport header and the payload. It is stored least
significant byte first, like the Ethernet FCS, so zlib's ``crc32`` over the
header, payload and trailer together gives the residue 0x2144DF1C.

Receive checks
~~~~~~~~~~~~~~

The receiver applies the checks below. A frame that fails any of them is
dropped and counted once, under the lowest-numbered cause that applies.

1. Stream format, MAC error, EtherType, destination MAC (unicast, equal to
   ``MAC_HI``/``MAC_LO``).
2. IP: version, header length 20 (IPv4), no fragment (MF clear and offset
   zero), protocol or next header 17, header checksum (IPv4), destination
   address equal to ``IP4`` or ``IP6``. TTL and DF are not checked.
3. UDP: destination port, length equal to the IP payload length, checksum.
   On IPv4 a zero checksum is accepted and any other value is checked. On
   IPv6 the checksum is always checked and zero is a drop.
4. Frame length against the IP length, payload length by opcode (16 for a
   READ_REQUEST, zero for an ACK), CRC trailer, opcode.
5. Hash lookup of the destination connection, then the source IP and IP
   version against the connection, then its state and ``ENABLE``. The hash
   table has ``CONN_COUNT / 4`` buckets of four entries, and a number's
   bucket is the number modulo ``CONN_COUNT / 4``. Software that puts the
   connection index in the low bits of its numbers never fills a bucket.
6. For an ACK: a cumulative PSN beyond the next PSN to send is a ``WINDOW``
   drop, and one below the oldest unacknowledged PSN is a ``DUPLICATE`` drop.
   With ``U`` the oldest unacknowledged PSN, ``N`` the next PSN and ``C``
   the cumulative PSN, the ACK passes when ``(C - U) mod 2^24`` is at most
   ``(N - U) mod 2^24``, and otherwise is a ``WINDOW`` drop when
   ``(C - U) mod 2^24`` is below 2^23 and a ``DUPLICATE`` drop when it is
   not. ``U`` and ``N`` are read when the frame's receive checks end, so an
   ACK that passes there and finds ``U`` moved past ``C`` by an earlier ACK
   is counted in ``RX_ACKS`` and changes nothing, with no count of its own.
7. For data: the PSN window and duplicates (see `Receive side`_), the gap
   range, the refusal mark, then admission.

Received frames, ACK frames included, are handled in arrival order, so an
ACK waits behind data frames whose placement waits for the host port.

A frame longer than the ingress limit goes through steps 1 to 6 over every
byte it had, and is counted under the lowest cause they find. When they find
none it is counted as ``OVERFLOW``. It never reaches step 7, because its
tail is not kept, so it is not judged by PSN, requests no ACK and is never
NAKed.

Admission refuses a packet with a NAK.

- ``INVALID``: the payload is longer than the MTU, a packet other than the
  last is shorter than the MTU, the offset is not a multiple of the MTU,
  offset plus payload passes the message length, FIRST or LAST disagrees with
  the offset, a READ_REQUEST asks for 2^31 bytes or more, or a READ_RESPONSE
  carries a read sequence that is not outstanding. A read sequence ``s`` is
  outstanding when bits 31:16 of the message id are zero and ``(s - D) mod
  2^16`` is below ``(R - D) mod 2^16``, where ``R`` is the next read sequence
  (the READ_REQUESTs sent so far) and ``D`` the reads completed. ``R`` and
  ``D`` are read when the frame's receive checks end, so a read completed
  between then and admission still counts as outstanding. Its packets are
  duplicates by PSN by then.
- ``RNR``: a SEND whose receive descriptor is not posted or not yet cached,
  or a READ_REQUEST when no responder slot is free. Whether a posted
  descriptor is cached yet depends on timing, so the model allows an RNR NAK
  there and checks that the SEND completes after its retry.
- ``ACCESS``: a WRITE, READ_REQUEST or READ_RESPONSE that fails its region
  check, or a SEND whose message length exceeds its receive buffer or whose
  buffer fails its check.

A packet that fails more than one of these is refused under the
lowest-numbered cause. Two checks come last, after every other check has
passed. A READ_REQUEST asks for a responder slot only then, so its slot
``RNR`` applies only to a request that is otherwise admitted. A packet's
pages are translated only then too, so an ``INVALID`` packet on a page that
is not present stays ``INVALID``.

Transport
---------

Each direction of a connection has its own 24-bit PSN space. A side sends
SEND, WRITE, READ_REQUEST and READ_RESPONSE packets in its transmit PSN
space, starting at the initial send PSN, and acknowledges the peer's space
with ACK frames. ACK frames have no PSN of their own. Both ends must program
the same MTU.

Receive side
~~~~~~~~~~~~

The receiver keeps an expected PSN ``E`` (every PSN before it admitted), the
highest PSN admitted, and up to ``GAP_RANGES`` missing ranges between them.
For a data packet with PSN ``p`` let ``d = (p - E) mod 2^24``.

- ``d`` below 64: in the window. The packet is a ``DUPLICATE`` when ``p`` was
  already admitted, and otherwise goes on to admission.
- ``d`` from 64 to 2^23 - 1: dropped as ``WINDOW``.
- ``d`` of 2^23 or more: an old PSN, dropped as ``DUPLICATE``.

This holds as long as the network delivers no data packet after its sender
has moved 2^23 - 64 PSNs past it, about 150 ms at the highest packet rate.
The same bound holds for ACKs: no ACK is delivered after its sender's
cumulative PSN has moved 2^23 - 64 PSNs past the one it carries. The
retransmission model shows that both bounds could be relaxed to 2^24 - 64,
and we keep the stricter figure so that a late packet is told from an early
one by the sign of ``d``.

A duplicate requests an ACK and is never admitted, so a late duplicate of a
completed SEND is never taken for a new message, even after its buffer was
reposted. A packet whose admission would need a missing range beyond
``GAP_RANGES``, or a range when the pool has none free for it, is dropped as
``NO_RANGE`` and recovered by retransmission. Slot ``k`` of connection ``c``
takes its pool entry from bank ``(k + c) mod 8`` of ``CONN_COUNT``/8 entries.
A new range takes the lowest empty slot whose bank has a free entry, and the
packet is dropped as ``NO_RANGE`` when none has. A refused packet (NAKed or
dropped) leaves ``E``, the highest PSN and the ranges unchanged.

An access refusal of PSN ``r`` also sets the connection's refusal mark at
``r``. While the mark is set, a data packet with PSN ``p`` where ``(p - r)
mod 2^24`` is 1 to 63, which would otherwise go on to admission, is dropped
as ``ACCESS``. It is not NAKed, requests no ACK, is not placed and leaves the
gap state unchanged. Packets below ``r`` are judged as usual, and an access
refusal below ``r`` moves the mark down to its own PSN. The mark is cleared
when ``r`` itself is admitted and when the connection is created.

The sender moves to error on the access NAK, so what the users see is this:

- the sender gets one access NAK for the fault, and one more only for each
  time it sends ``r`` again;
- its descriptor holding ``r`` completes with ``REMOTE_ACCESS`` and the rest
  with ``FLUSHED``;
- the receiver's connection stays ``READY``, and no byte of the faulty
  message from ``r`` on, or of any later message, is placed;
- each packet dropped under the mark is counted once in ``ACCESS``.

An admitted packet is placed with 64-byte aligned writes at ``address +
offset`` for a WRITE or READ_RESPONSE, and at the receive buffer's address
plus offset for a SEND. Packets of one connection are admitted and placed in
arrival order, out of PSN order when the network reorders them. The receiver
then applies each packet, in admission order, once all its writes and those
of every earlier admitted packet have their B responses (the write fence).
Applying a packet moves the placed PSN ``P`` and the placed bitmap up to the
admission state that the packet saw, so ``P`` never passes a PSN whose bytes
are not in host memory. As ``P`` passes PSNs, they are acted on in PSN order.

- The last packet of a SEND completes the next receive descriptor (in
  receive sequence order) with a receive CQE whose byte count is the message
  length.
- A READ_REQUEST queues its READ_RESPONSE message. Reads are therefore served
  in PSN order, after every earlier write of the connection is placed.
- The last packet of a READ_RESPONSE completes the oldest outstanding read.
  Its read sequence must match, and a mismatch moves the connection to error
  with ``REMOTE_INVALID``.

A WRITE makes no CQE at the receiver.

ACKs
~~~~

An ACK is requested by a packet with ACK_REQ, by the ``ACK_COALESCE``-th
packet applied since the last ACK, by the placed bitmap turning non-zero or
back to zero, by a packet that opens or closes a missing range, by a
duplicate, and by every NAK. A connection has at most one
ACK request queued, and the ACK is built from the newest placed PSN and
bitmap when it is sent, so it can cover later packets than the one that asked
for it. An ACK never covers a PSN whose bytes are not placed.

ACK frames leave between data frames and ahead of them, with at most four
ACK frames in a row while data is waiting. They are not paced.

Send side
~~~~~~~~~

The sender keeps its next PSN ``N`` and its oldest unacknowledged PSN ``U``.
It sends a new PSN only while ``N - U`` is below 64. Every message takes the
connection's next transmit message sequence when its first packet is sent.
The connection sends one primary message at a time, whole, in posting order.
READ_RESPONSE messages and send queue messages of one connection are
interleaved by message, in an order that is free.

An ACK or NAK with cumulative PSN ``C`` where ``U < C <= N`` moves ``U`` to
``C``, and one with ``C`` equal to ``U`` changes only the SACK state. The
SACK bitmap marks PSNs as selectively acknowledged (bits naming PSNs at or
beyond ``N`` are ignored), and the highest such PSN is ``H``. A PSN ``p`` in
``[U, N)`` becomes a hole when it is not selectively acknowledged, ``p + 3
<= H`` (a reordering allowance of three), and it has not been retransmitted
since the last timeout. A hole is sent again with its original offset,
re-reading its data from host memory.

- Preempt mode: holes are sent before any new packet.
- Wait mode: holes wait until the current primary message has sent its last
  packet. When the window is closed (``N - U`` is 64), holes are sent at
  once, because the primary message cannot move.

A send descriptor is retired when ``C`` passes the PSN of its last packet
and every READ sent before it on the connection has had its READ_RESPONSE
placed. A READ descriptor also waits for its own READ_RESPONSE. Messages of a
connection therefore retire in transmit order, and a READ that waits for its
response holds back only the later messages of its own connection, never the
earlier ones or another connection. CQEs of the send queue are written in
posting order.

A READ_RESPONSE message holds one responder read work item from the
admission of its READ_REQUEST until every packet of the response is
acknowledged: ``C`` passes the PSN of its last packet, or one ACK or NAK
frame names every packet of it that is at or above its ``C`` in the SACK
bitmap. The item is then freed, also when a READ sent earlier on the
connection still waits for its response, because a READ_RESPONSE has no
completion and its order does not matter. A selectively acknowledged PSN is
never sent again, so nothing needs the item after that.

Both halves of the rule are needed to avoid a deadlock between two ends that
both post more READs than they have responder items. Freeing only in
transmit order fails because each end refuses the other's READ_REQUESTs with
RNR and the items that would be freed wait behind its own READs, which get no
response. Freeing only at ``C`` fails because an end can send the response
of an admitted READ at a PSN above its own READ_REQUEST that the peer
refused. The response is placed and selectively acknowledged, but ``C``
stays at the refused request until the peer frees an item, and the peer's
items wait in the same way (see the READ slot model in :doc:`models`).

Timers and retries
~~~~~~~~~~~~~~~~~~

The retransmission timer of a connection is armed while ``[U, N)`` is not
empty or a READ is waiting for its response, and is restarted whenever ``U``
advances or a READ_RESPONSE packet of the connection is applied. It fires at
the tick of its deadline or the one after, never earlier, and exactly once
per arming. On expiry the sender forgets which PSNs it has retransmitted,
doubles the RTO up to 1,001,001 ticks and counts a retry. When ``[U, N)`` is
not empty, it also marks as holes ``U`` and every PSN of ``[U, N)`` above
``H``, or all of ``[U, N)`` when ``H`` is not in it. No PSN above ``H`` has
been selectively acknowledged. A missing PSN up to ``H - 3`` becomes a hole
again by the SACK rule at the next ACK, and the two just below ``H`` are
marked by an expiry only as ``U``. Without the marks above ``H``, a run of
dropped packets at the end of the window, which no later packet's SACK
names, would come back at one packet per timeout. An expiry that finds the
retry count already at ``RETRY_LIMIT`` moves the connection to error with
``RETRY_EXCEEDED`` instead, so a limit of 0 allows no retry. The RTO and the
retry count return to their programmed values whenever ``U`` advances and
whenever the last packet of a READ_RESPONSE completes a READ, so a response
that arrives after an expiry leaves no retry counted at rest. Keeping the timer armed for a READ means that a READ whose responder has
failed still ends, in error.

An arming made while the retry count is zero has a tail-loss probe. Its
probe timeout is the RTO shifted right by ``PROBE_SHIFT`` (2), a quarter of
the RTO in whole ticks, and an RTO below 4 ticks has no probe. The probe
fires at the tick ``tick + probe timeout + 1``, under the same rule as the
RTO, and the arming then goes on to the RTO's own deadline, ``tick + RTO +
1``, unless the probe is delivered so late that this tick has passed, in
which case the deadline is the tick after the next. The probe fires once
per arming and never doubles the RTO or counts a retry. An arming made
after an expiry, with the retry count above zero, has no probe, so a
connection that has timed out gets no probe until ``U`` advances or a READ
completes.

When the probe fires and ``[U, N)`` is not empty, the sender marks ``N - 1``
as a hole, unless it is selectively acknowledged (that is, ``H`` is ``N -
1``), already a hole, or retransmitted since the last timeout. When ``H``
is in ``(U, N)`` it also marks ``U`` under the same two exceptions. Nothing
else changes. The resent packet carries ACK_REQ like every retransmission, so the
receiver's ACK closes a lost tail, or its SACK names ``N - 1`` and shows the
hole below it, whichever happened. The mark at ``U`` serves a loss within
two PSNs of ``H``, which the SACK rule never marks. Without it a lost ``N -
2`` whose ``N - 1`` arrived waits for the full RTO. The probe is ignored during an RNR wait,
with ``[U, N)`` empty, and after the connection has moved to error. A
probe that a restart has overtaken can still mark ``N - 1``, which costs one
packet sent again. ``TIMEOUTS`` does not count probes. The resent packet
counts in ``TX_RETRANSMITS``.

Without the probe, a lost last packet of a connection that then goes idle
shows no hole to the receiver, because no later packet arrives, and only the
RTO recovers it.

An RNR NAK for PSN ``p`` stops every packet of the connection, new ones and
retransmissions alike, for ``RNR_DELAY`` ticks. Then every PSN in ``[p, N)``
at or above ``U`` that is not selectively acknowledged is sent again. An RNR NAK does not
count as a retry, and the timer is stopped during the wait. An RNR NAK that
arrives during the wait is ignored except for its cumulative PSN and SACK
bitmap. A PSN that a SACK names loses its hole mark, so it is never sent
again.

At the receiver a connection has at most one NAK waiting to be sent. While
it waits, a second refusal of the same connection is dropped and counted,
but no second NAK is queued, so the first refused PSN is the one named. An access NAK for ``p`` moves the connection to error with
``REMOTE_ACCESS`` and an invalid NAK with ``REMOTE_INVALID``, after the
NAK's cumulative PSN is applied. The descriptor holding ``p`` takes the
cause. A READ_RESPONSE has no descriptor, so only the error and its event
follow.

ECN and congestion control
~~~~~~~~~~~~~~~~~~~~~~~~~~

An admitted data frame received with CE sets the connection's ECN-seen bit
when it leaves the write fence. The next ACK built for the connection carries
ECN_ECHO and clears the bit. On an ACK with ECN_ECHO the sender multiplies its CC rate by
``CC_DECREASE / 65536``, at most once per ``CC_INTERVAL`` ticks, and never
below 10 Mb/s. Every ``CC_SWEEP`` ticks each connection whose CC rate is
below its peak gains ``CC_INCREASE``, up to the peak. The pacer uses the
smaller of the programmed rate and the CC rate for both the peak and the
average.

Pacing
------

Pacing counts frame bytes as they leave on ``m_axis_tx``, from the Ethernet
header through the CRC trailer. Rates are bytes per cycle in 8.24 fixed
point (100 Gb/s is 37.5 bytes per cycle). A release is the pacer letting one
data packet of the connection go to the builder, and it is the packet's
departure. Retransmissions are paced like any data packet. ACK frames are
not paced.

The pacer computes an ideal departure for every packet from the ideal
schedule, never from an earlier actual release, so neither rounding nor
lateness builds up.

- A burst starts at its ideal start ``S``. Packet ``k`` of the burst departs
  at ``S + (bytes of packets 0 to k-1 of the burst) / peak``.
- A burst ends with the packet that brings its bytes to the burst size or
  beyond, or earlier when the connection runs out of work.
- The next burst starts at ``S + (bytes of the burst) / average``.
- A connection woken after running out of work departs no earlier than 16
  cycles after its wake-up reaches the pacer. When its next departure is
  earlier than that, its whole schedule moves later by the difference.

A release is never before its ideal departure, rounded up to a cycle, and
must be at most 16 cycles (48 ns) after it. When a release is more than 16
cycles late, the connection's whole schedule moves later by the excess, so a
late connection never catches up with a burst above its peak. Lateness of 16
cycles or less is recovered as planned.

The peak is checked on the releases as a leaky bucket (the generic cell rate
algorithm) at the peak rate with a tolerance of 16 cycles. With ``T`` the
bucket's theoretical time, a release of ``L`` bytes at cycle ``t`` conforms
when ``t >= T - 16``, and then ``T`` becomes ``max(t, T) + L / peak``. Every
release must conform.

A rate respecified mid-burst applies from the next departure that the pacer
computes after the command completes. The departure already computed stands,
and the conformance check uses the peak in force when each departure was
computed.

The rate of a connection is measured over whole bursts that cover at least
10,000 packets while the connection has work all the time: their frame bytes
divided by the cycles from the first packet's release to the release of the
first packet of the following burst. It must be within 0.1% of the average.

A payload read error is found after the builder has reported the packet to
the pacer. The pacer keeps the charge for the frame's bytes, so the
connection's schedule runs as if the frame had been sent. The frame is not
sent, its descriptor completes with ``HOST_ERROR`` and the connection enters
error. No later frame of the same connection and generation is sent, although
each is still reported and charged, so the peer never receives a PSN beyond
the lost one. The builder reports a packet before its transmit translation
and before its lock, so the same holds for a refused or failed translation
and for a packet found under the lock to have its hole acknowledged,
``RNR_WAIT`` or a fault set, or its generation changed. Such a packet is
charged at its frame's bytes and not sent.

The pacing figures are taken at the release. At the MAC port a frame also
waits behind the frames released before it, for its payload read and for
any frame already on the stream, so the port lateness is longer and is
reported beside the release figure (see `Statistics`_), not bounded.

Completions and interrupts
--------------------------

- Send queue CQEs of a connection are written in posting order, receive
  CQEs in receive queue order. CQEs of different connections on one CQ
  interleave in an order that is free.
- A CQE is written only after the B responses of every placement write it
  covers.
- The producer index of a CQ counts CQEs issued. A CQE that would make the
  producer index pass the consumer index by the ring size is not written. The
  CQ enters error, raises event type 2 and counts the CQE in
  ``CQ_OVERFLOWS``, as it does every later CQE for it. A CQ in error stays so
  until it is destroyed.
- ``CQ_DOORBELL`` with bit 20 arms the CQ. An armed CQ sends its vector's
  interrupt message, and disarms, when the CQEs issued since the arm reach
  the moderation count, or when the moderation time has passed since the
  first of them, counted in whole ticks. If CQEs were already issued beyond
  the doorbell's consumer index when it arms, the message is sent at once,
  so a wake-up is never lost. The message is issued after the B responses of the CQEs it
  announces.
- The interrupt message uses the vector's address and data at the time the
  message is issued.

Reset and initialization
------------------------

There is one clock domain, so there is one reset. ``rst`` is also the reset
of the AXI4-Lite, AXI4 and both stream interfaces, so the interconnect, the
register master and the MAC are reset together with the block. The
testbench's models abandon their transfers on it, and host memory keeps its
contents.

From the first rising edge of ``clk`` at which ``rst`` is high until ``rst``
falls, every valid and ready output is low. A reset clears
every register to its reset value, all connections, regions, CQs, vectors,
events and statistics, and drops everything in flight. The peer sees a silent
end, and its connections time out into error.

After ``rst`` falls an initialization sweep clears the control RAMs and fills
the free lists. It ends within 16,384 cycles, when ``STATUS.INIT_DONE`` is
set. During it:

- the AXI4-Lite port answers from the first cycle after reset, and register
  reads and writes work;
- command opcodes and doorbells answer SLVERR and have no effect;
- ``s_axis_rx_tready`` is low, and ``m_axis_tx`` and ``m_axi`` issue nothing.

The register values written during the sweep are kept. ``ENABLE`` keeps a
value written during the sweep and is otherwise clear when it ends.

Errors
------

========================================== =======================================================
Case                                       Action
========================================== =======================================================
Malformed frame, header, checksum, CRC     drop, count by cause
Unknown connection, source mismatch,       drop, count
connection not ready
PSN out of window                          drop, count
Duplicate PSN or stale ACK                 drop, count, request an ACK (data only)
New range needed and none free             drop, count
SEND without a posted receive descriptor,  drop, count, RNR NAK. The sender waits ``RNR_DELAY`` and resends, not counted as a retry
READ_REQUEST without a free responder slot
Region fault, SEND longer than its buffer  drop, count, access NAK, refusal mark. The sender completes the descriptor with ``REMOTE_ACCESS`` and enters error
Inconsistent header for the opcode         drop, count, invalid NAK. The sender completes the descriptor with ``REMOTE_INVALID`` and enters error
Local buffer fails its check               descriptor completes with ``LOCAL_ACCESS``, connection enters error
Malformed send descriptor                  descriptor completes with ``LENGTH``, connection enters error
Host SLVERR or DECERR                      the connection (or CQ) enters error with ``HOST_ERROR``
Retry limit passed                         ``RETRY_EXCEEDED``, connection enters error
CQ overflow                                CQ enters error, CQEs for it are counted and discarded
Bad command                                command status has the error, nothing changes
========================================== =======================================================

A connection that enters error raises event type 1 with its cause. The send
descriptor the error belongs to, if there is one, completes with the cause:
the one holding ``U`` for a timeout, the one holding the refused PSN for a
NAK, the one being read for a local or host error on the transmit side. When
no descriptor holds ``U``, every descriptor completes with ``FLUSHED``, and
the cause shows in the connection's state and event. The block reads a send
descriptor whose read failed again at most once. When that read fails too,
its ``HOST_ERROR`` CQE carries the ring index, with work id, byte count and
opcode zero. When one read covers several send descriptors, the first of
them is the one being read. A send descriptor that completes with
``FLUSHED`` when no read of it succeeded carries the ring index, with work
id, byte count and opcode zero. A receive descriptor whose read failed
completes with ``FLUSHED``. The block reads it again at most once, and when
no read of it succeeded, its CQE carries the ring index, with work id and
byte count zero. Every other outstanding or later-posted send or receive
descriptor completes with ``FLUSHED``, signaled or not, and send CQEs keep
posting order. Packets for it are dropped as ``NOT_READY`` and no ACK is
sent. The connection stays in error until it is destroyed.

Stopping a connection's frames
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Packets of a connection can be built and queued for the stream before the
connection enters error or is destroyed. Every cause stops them, and there
is no limit on the number of connections stopped at once. A stop starts in
the cycle its cause is raised inside the block:

- the ACK engine applies an access or invalid NAK, or an expiry past the
  retry limit;
- the receive side meets a host write error or a READ_RESPONSE whose read
  sequence does not match;
- the packet builder meets a payload read error or a local buffer that fails
  its check;
- the register block writes a state other than ``READY`` into the
  connection's configuration, for a move to error, a destroy, or the error
  report of any other unit.

A data frame of that connection and generation whose first beat the builder
reads for the stream 16 or more cycles after the stop starts is not sent,
and the pacer keeps its charge. A frame whose first beat was read earlier is
sent whole. The output queue holds four beats, so at most two such frames
begin on ``m_axis_tx`` after the 16 cycles, and they may wait there behind a
run of ACK frames and behind ``m_axis_tx_tready``. A later incarnation of
the connection, with another generation, is not stopped.

Concurrent requests
-------------------

Where two requests meet on one connection, address or resource, the outcome
is as follows.

- **Receive path and ACK engine on the responder record.** Both update it by
  locked read-modify-write, one after the other, in either order. An ACK
  reflects every packet applied before it was built.
- **Packet builder and ACK engine on the requester record.** The same. An
  ACK that arrives while a packet is built is applied before or after it. A
  PSN selectively acknowledged while its retransmission is being built may
  still be sent, and the receiver drops it as a duplicate.
- **Timer expiry and an advancing ACK.** Each arming is counted. An expiry
  of an arming already replaced by a restart is ignored.
- **Doorbell during service.** The connection keeps a pending wake-up, so
  descriptors posted while it is being served are sent without another
  doorbell. Two doorbells before the first is acted on count as the later.
- **Modify during traffic.** Rates, mode and RTO apply from the next
  decision that uses them, as given for the command. Move to error stops the
  connection's frames as given in `Stopping a connection's frames`_.
- **Command and a packet's configuration read.** The units that handle a
  packet or an ACK frame read the connection's configuration once for it,
  as a snapshot that the context store takes in one cycle.
  A command's configuration write is seen by every snapshot taken in a
  later cycle and by none taken in the same cycle or earlier, so each
  packet uses either the old or the new configuration in full.
- **Destroy during traffic.** Packets already past the hash lookup are
  dropped by generation (``NOT_READY``), later ones miss (``UNKNOWN_CONN``).
  Outstanding reads are waited for and their data discarded. The destroy
  completes after that.
- **Deregister with writes in flight and walks outstanding.** New admissions
  and walks for the region are refused from the command's start. Outstanding
  walks finish and are discarded. The command completes after the last B
  response of a write checked against the region.
- **Transmit payload translations.** Placement answers the packet
  builder's checks in the order they were asked. A check whose page misses
  the translation cache holds the answers behind it until its walk ends,
  while the lookups and walks of the later checks go on. The builder asks
  the next check without waiting for the answer to the last one.
- **Descriptor lookups of the packet builder.** The builder can have
  several lookups in flight, each for a different connection, and the
  work-queue fetch answers them in the order they were asked.
- **Two packets writing the same host bytes.** Placement writes go out in
  admission order on one ID, so the packet admitted last wins. Admission
  order across connections, and across the network, is free, so software
  must not post overlapping buffers and rely on the result.
- **CQ doorbell and a CQE write.** Consumer index updates and CQE writes are
  handled one at a time in the completion unit in an order that is free. A
  CQE is never written over an unconsumed entry, and arming sees every CQE
  issued before it.
- **Two connections on one CQ.** Their CQEs interleave freely. Each
  connection's own order holds.
- **Command while another runs.** Refused with SLVERR.
- **Doorbell during a command.** A doorbell for a connection whose create
  has not completed is ignored and counted. Software waits for the create.
- **Interrupt raised while its vector is being set.** The message takes the
  vector as it is when the message is issued.
