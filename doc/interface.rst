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

=============.. list-table::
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
   version against the connection, then its state and ``ENABLE``.
6. For an ACK: a cumulative PSN beyond the next PSN to send is a ``WINDOW``
   drop, and one below the oldest unacknowledged PSN is a ``DUPLICATE`` drop.
7. For data: the PSN window and duplicates (see `Receive side`_), the gap
   range, then admission.

Admission refuses a packet with a NAK.

- ``INVALID``: the payload is longer than the MTU, a packet other than the
  last is shorter than the MTU, the offset is not a multiple of the MTU,
  offset plus payload passes the message length, FIRST or LAST disagrees with
  the offset, or a READ_RESPONSE is not for an outstanding read.
- ``RNR``: a SEND whose receive descriptor is not posted, or a READ_REQUEST
  when no responder slot is free.
- ``ACCESS``: a WRITE, READ_REQUEST or READ_RESPONSE that fails its region
  check, or a SEND whose message length exceeds its receive buffer or whose
  buffer fails its check.
