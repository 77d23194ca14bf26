Packet builder
==============

The packet builder (``vtr_tx_builder``) turns each release from the pacer
into at most one data frame on ``m_axis_tx``, and each request from the ACK
engine into one ACK or NAK frame. It picks between a retransmission and the
next primary packet, cuts the message at the connection's MTU, checks and
translates the local buffer, reads the payload from host memory into a
staging buffer, computes the CRC-32 trailer and the IPv6 UDP checksum in a
checksum pass, and streams the frame out in a send pass. There is no
retransmit buffer: a retransmission reads its payload from host memory again.

The unit is split into five blocks.

.. list-table::
   :header-rows: 1

   * - Block
     - Module
     - Job
   * - Segmentation and record update
     - ``vtr_tx_segment``
     - release handling, packet choice, descriptor lookup, translation,
       requester record update, header bytes, report and timer arming
   * - Staging and read engine
     - ``vtr_tx_stage``
     - staging banks, packet slots, payload reads of at most 256 bytes
   * - Checksum pass
     - ``vtr_tx_csum``
     - CRC-32 and IPv6 UDP checksum over the staged frame
   * - Send pass
     - ``vtr_tx_send``
     - trailer and checksum insertion, output queues, ACK interleave
   * - ACK frames
     - ``vtr_tx_ack``
     - responder record read, ACK header, CRC and checksum
   * - Shared pieces
     - ``vtr_tx_reader``, ``vtr_tx_header``, ``vtr_tx_sum``
     - staging walk and realignment, header bytes, ones' complement sum

Choosing the packet
-------------------

For every release the segmentation block takes a configuration snapshot and
a requester snapshot from the context store. A connection that is not
``READY``, or whose RNR wait bit is set, sends nothing. Otherwise, with
``N`` the next PSN and ``U`` the oldest unacknowledged PSN:

- A hole is a set bit of the hole bitmap below ``N - U``. The lowest one is
  the candidate.
- Preempt mode sends the hole first.
- Wait mode sends the hole only when no primary message is in progress
  (``CUR_VALID`` clear) or the window is closed (``N - U`` is 64).
- Otherwise a primary packet goes when the window is open. It continues the
  current message, or takes the next work item when none is in progress.
- With nothing to send, the release is answered with a report of zero bytes.

A retransmission finds its message without a search. Bit ``i`` of the
message-start bitmap is set when PSN ``U + i`` starts a message, and
``UNA_MSG_SEQ`` is the transmit sequence of the message that holds ``U``. The
message of the hole at ``U + h`` is therefore ``UNA_MSG_SEQ`` plus the number
of start bits in positions 1 to ``h``. The descriptor store returns the
message's first PSN, so the packet's offset is ``(PSN - first PSN) x MTU``.

The snapshots and the descriptor lookup and translation all happen before
the requester record is locked, because a client must not wait outside the
store while it holds a lock. Only the builder writes ``N``, the message
cursor and the sequences, so a primary choice cannot go stale. A hole can be
acknowledged in the meantime. After the lock the builder checks that the
hole bit is still set, and otherwise releases the lock and reports zero
bytes with work remaining, so the pacer releases the connection again.

Record update
~~~~~~~~~~~~~

The lock response is written back after two cycles of update logic (the
distances from the locked ``U`` in the first, the bitmaps in the second),
well inside the 16-cycle limit.

.. list-table::
   :header-rows: 1

   * - Packet
     - Fields written
   * - primary
     - ``NEXT_PSN`` + 1; start bit at ``N - U`` on the first packet of a
       message; on a new message ``TX_MSG_SEQ`` + 1, and ``SEND_SEQ`` + 1 for
       a SEND or ``READ_SEQ`` + 1 for a READ; ``CUR_OFFSET`` and ``CUR_VALID``
       for the next packet (zero and clear after the last)
   * - retransmission
     - hole bit cleared and retransmitted bit set at ``PSN - U``
   * - both
     - ``CUR_RTX`` shows the kind of the packet just built

The timer arm request goes out after the writeback when a primary packet is
sent with ``N`` equal to ``U``. The report carries the frame bytes (Ethernet
header through the trailer) and ``more``, which is set unless the RNR wait is
on or the window is now closed with no hole left. After a message ends
``more`` stays set, so the next release finds out whether another work item
is queued.

ACK_REQ is set on the last packet of a message, on every retransmission and
on the packet that fills the window. FIRST and LAST follow the offset.

Pipeline
--------

The front end handles one release at a time. Its states are the two
snapshots, the choice (two cycles), the descriptor lookup, three cycles of
size arithmetic, the translation, the lock, two update cycles, the
writeback, the arm, the header and the staging hand-off. With single-cycle
neighbours a release takes about 30 cycles, against 109 cycles for a 4 KiB
frame at 100 Gb/s. The staging, checksum and send passes overlap with the
front end and with each other, so several packets are in flight behind it.

Staging
~~~~~~~

The staging buffer holds ``STAGING_BEATS`` beats of 64 bytes (768 beats,
48 KiB) in two ``vtr_ram_1r1w`` banks of 384 x 512 bits, beat ``a`` in bank
``a mod 2``. It is allocated as a ring, per packet and independent of read
tags. A packet takes two header beats and one beat for every 64-byte host
line its payload touches, at most 67 beats. A release is accepted only while
67 beats and one of the 32 packet slots are free, so the front end never
waits for space while it holds a lock.

The header beats are written at allocation in frame order. Payload beats are
written as the host returns them, in host alignment, so no byte-masked write
is needed. The passes realign them: payload byte ``j`` sits at frame byte
``H + j`` (``H`` is 90 or 110, plus 16 for a READ_REQUEST), so each frame
beat is the upper half of two consecutive host beats shifted left by ``(H -
a) mod 64`` bytes, where ``a`` is the buffer address modulo 64.

Payload reads
~~~~~~~~~~~~~

The read engine splits the payload at 256-byte boundaries of the virtual
address, which never cross a page, and switches to the second page's physical
address at the page boundary. Each read takes a cookie (0 to
``COOKIE_COUNT - 1``), and the cookie table keeps the staging beat of its
first line and a beat count. A cookie is freed at its last R beat. A packet
is staged when all its reads were issued and none is outstanding.

The two header beats of a packet are written in the two cycles after its
allocation, and ``s_pay_r_ready`` is low during them. This keeps the ready
free of any path from the offered cookie, at a cost of two cycles of R
bandwidth per packet.

Checksum pass
~~~~~~~~~~~~~

The checksum pass walks the slots in allocation order. It reads each staged
packet one beat per cycle, realigns it and feeds ``vtr_crc32_512`` (transport
header through payload) and a three-stage ones' complement adder (frame bytes
22 onward, which holds the IPv6 addresses, the UDP header, the transport
header and the payload). The UDP length, the next header value and the four
trailer bytes are added at the end. A trailer at an odd offset pairs its
first byte with the last payload byte. A computed checksum of zero is sent as
0xFFFF. Both results are kept per slot.

Send pass
~~~~~~~~~

The send pass walks the slots in the same order once they are summed,
realigns again, writes the trailer and the IPv6 checksum into the beats and
sets ``tkeep``. It has priority on both banks. Because both passes walk
consecutive addresses, the checksum pass loses at most one cycle to a clash
and then reads the other bank. A frame is started on the stream only once two
of its beats are queued or it is queued whole. From then on the send pass
delivers a beat every cycle, so ``tvalid`` never drops inside a frame. A slot
whose payload read returned an error is freed without being sent.

ACK frames
~~~~~~~~~~

An ACK request takes a configuration snapshot (a generation mismatch or a
connection that is not ``READY`` drops the request), then locks the
responder record, writes it back with ``ECN_SEEN`` cleared (and
``ACK_QUEUED`` cleared for an ordinary ACK) and builds the frame from the
locked value: cumulative PSN and SACK base from ``PLACED_PSN``, the bitmap
from ``PLACED_MAP`` with bit 0 cleared, SACK_VALID when the bitmap is not
zero, ECN_ECHO from ``ECN_SEEN``, and for a NAK the refused PSN in the
message id. The frame is two beats with Not-ECT. Between frames the stream
takes an ACK first, unless four ACK frames have just gone in a row and a
data frame is waiting.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Wrapper and macro class
   * - Staging, two banks
     - 2 x 384 x 512
     - ``vtr_ram_1r1w``, register files (``fakeregfile_128x64``)
   * - Slot table
     - 32 x about 180 bits
     - flops
   * - Cookie table
     - 128 x 17 bits
     - flops
   * - Reader queues, output queues
     - 4 x 512 per reader, 4 x 577 for data and for ACK frames
     - ``vtr_fifo`` in flops

Ports
-----

``W`` is ``$clog2(CONN_COUNT)``. Every stream is valid/ready, and a field
holds while valid waits for ready.

.. list-table::
   :header-rows: 1

   * - Port group
     - Direction
     - Fields
     - Meaning
   * - ``clk``, ``rst``, ``init_done``
     -
     -
     - clock, synchronous reset, ready for work (second cycle after reset)
   * - ``cfg_local_mac``, ``cfg_local_ip4``, ``cfg_local_ip6``,
       ``cfg_udp_port``
     - in
     - 48, 32, 128, 16
     - global registers
   * - ``s_release_*``
     - in
     - conn W
     - release from the pacer
   * - ``m_report_*``
     - out
     - conn W, bytes 16, more 1
     - one report per release, in release order
   * - ``m_ctx_req_*``, ``s_ctx_rsp_*``
     - out, in
     - op, rec, conn, gen, data 512; data 512, mismatch
     - context store client for the data path
   * - ``m_actx_req_*``, ``s_actx_rsp_*``
     - out, in
     - as above
     - context store client for ACK frames
   * - ``m_sdesc_*``
     - out
     - conn, gen, seq 16, take, first_psn 24, send_seq 16, read_seq 16
     - descriptor lookup by transmit message sequence; with ``take`` the
       next work item is bound to ``seq``, and the store records
       ``first_psn`` and the message id
   * - ``s_sdesc_*``
     - in
     - hit, read_response, opcode 8, length 32, laddr 64, lkey 32, raddr 64,
       rkey 32, msg_id 16, first_psn 24
     - the item; for a read response ``laddr``/``lkey`` are the source and
       ``raddr``/``rkey`` the echoed sink
   * - ``m_txck_*``
     - out
     - conn, gen, key 32, vaddr 64, len 13, remote
     - translation and check of the payload (``remote`` asks for the remote
       read right of a READ_RESPONSE source)
   * - ``s_txck_*``
     - in
     - ok, paddr 64, paddr_next 64, page 2
     - translation of ``vaddr``, of the next page boundary, and page size
   * - ``m_pay_ar_*``
     - out
     - addr 64, bytes 9, cookie 8
     - payload read, 1 to 256 bytes, never across 4 KiB
   * - ``s_pay_r_*``
     - in
     - cookie 8, data 512, last, error
     - the 64-byte lines covering the read, in order per cookie; ``error``
       is read on the last beat
   * - ``m_arm_*``
     - out
     - conn W
     - arm the retransmission timer
   * - ``m_fault_*``
     - out
     - conn, gen, seq 16, status 8
     - ``LOCAL_ACCESS`` for a refused translation, ``HOST_ERROR`` for a read
       error; the packet is not sent
   * - ``s_ackreq_*``
     - in
     - conn, gen, syndrome 8, nak_psn 24
     - ACK or NAK request
   * - ``m_axis_tx_*``
     - out
     - tdata 512, tkeep 64, tlast
     - transmit stream

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``CONN_COUNT``
     - 4096
     - connections
   * - ``STAGING_BEATS``
     - 768
     - staging beats, even
   * - ``SLOT_COUNT``
     - 32
     - packets staged at once, a power of two
   * - ``COOKIE_COUNT``
     - 128
     - payload reads in flight

Rules for verifiers
-------------------

- Every release gets exactly one report, in release order.
- Data frames leave in release order. ACK frames leave in request order and
  may fall between any two data frames, at most four in a row while a data
  frame is queued.
- A release whose translation is refused, or whose payload read fails, sends
  no frame, raises one fault and reports zero bytes (translation) or the
  frame bytes (read error, found after the report).
- The requester record after each writeback follows the table above.
- The builder never locks a record while holding one, and writes back within
  16 cycles of the lock response.

Tests
-----

The unit bench (``dv/tx_builder``) runs the builder with the real context
store and models of the pacer, work-queue fetch, placement check, host port
(reordering across reads, interleaved beats, latency and backpressure) and
MAC (random ``tready``). A reference model written from the interface
specification predicts every report, frame, timer arm, fault and record.
Frames are compared byte for byte, with the trailer from zlib's crc32.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``basic``
     - SEND, WRITE, READ_REQUEST and READ_RESPONSE of random lengths on
       random MTUs and IP versions, ACK and NAK frames, stale ACK requests
   * - ``mtu``
     - every MTU with each IP version
   * - ``retransmit``
     - holes, una moves, mode changes, RNR wait, window closing
   * - ``faults``
     - refused translations and host read errors
   * - ``reset``
     - reset in mid-traffic and a release waiting from the first cycle
   * - ``throughput``
     - 4 KiB WRITEs on four connections with 1 us host latency and 90%
       ``tready``, payload rate printed and checked against 100 Gb/s

The bench also checks every descriptor lookup (connection, sequence, take)
and every translation request (connection, key, address, length, remote
right) against the model, and at the end compares every requester and
responder record in the store with the model.

Measured with both simulators on the seeds of the test list:

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - Payload rate, 4 KiB WRITEs, 1 us host latency, 90% ``tready``
     - 143 to 146 Gb/s (53.6 to 54.7 bytes a cycle), target 100 Gb/s
   * - Payload reads in flight
     - 124, the host model's limit
   * - Frames compared byte for byte per run
     - 40 to 800 data frames and up to 230 ACK frames

Not built
---------

- One release is handled at a time, about 30 cycles each, so small packets
  are limited to roughly 11 million a second.
- A payload read error is found after the report, so the pacer has already
  counted the frame's bytes.
- The builder does not check the descriptor (opcode, length). The
  work-queue fetch completes malformed descriptors itself.
- The unit has been simulated and linted but not synthesized on its own.
  The IPv4 header checksum (eight words and two folds, from registered
  fields) and the 64-bit population count of the retransmission lookup are
  each done in one cycle and are the paths to watch at 3.0 ns.
