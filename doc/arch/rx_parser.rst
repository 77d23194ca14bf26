Receive parser
==============

The receive parser (``vtr_rx_parser``) takes frames from the MAC, stores them
whole in the ingress buffer, checks them on the way in, looks up their
connection and hands each surviving frame to placement (data) or to the ACK
engine (ACK frames). Every other frame is dropped and counted under exactly
one cause. A packet leaves only after its whole frame has arrived and its
CRC-32 trailer has passed, so this is the one store-and-forward point of the
receive path.

We check every header field while the beats stream in. The CRC-32 and the
IPv6 UDP checksum are accumulated beat by beat, so the verdict is known a few
cycles after the last beat. The hash lookup runs as soon as the header is
complete, which lets us send placement a translation hint long before the
CRC passes. The configuration snapshot for the source check is taken at the
end, in frame order, from the context store.

The unit is split into four modules:

* ``vtr_rx_ingress``: intake, buffer writes, header fields and checks, CRC
  and checksum, frame end verdict;
* ``vtr_rx_csum``: the ones' complement UDP checksum;
* ``vtr_rx_hash``: the connection hash table, its sweep and its commands;
* ``vtr_rx_parser``: the ingress buffer, frame records, snapshot requests,
  final verdict, outputs and buffer release.

Frame flow
----------

A beat taken at cycle ``t`` is written to the buffer at ``t + 1``. A frame
holds one frame slot from its first beat until its buffer space is released,
and at most ``FRAME_SLOTS`` (256) frames are held. Three records are kept per
frame, each in its own FIFO of ``FRAME_SLOTS`` entries, always in frame order:

.. list-table::
   :header-rows: 1

   * - Record
     - Pushed
     - Contents
     - Storage
   * - field
     - one cycle after the header is complete
     - IP version, ECN CE, transport header fields, READ_REQUEST payload or
       ACK SACK block, source IP, start beat (467 bits)
     - 256 x 467, 1R1W RAM through ``vtr_fifo``
   * - lookup
     - three cycles after the header
     - header verdict, hash hit, index, generation, requester record mark
       (READ_RESPONSE or ACK)
     - 256 x 28, 1R1W RAM through ``vtr_fifo``
   * - end
     - seven cycles after the last beat
     - frame end verdict, overflow, payload length, stored beats
     - 256 x 27, 1R1W RAM through ``vtr_fifo``

The header is complete at the second beat, or at the first when the frame
has one beat. A one-beat frame is at most 64 bytes, shorter than any legal
frame, so it is never looked up and is always dropped as ``LENGTH`` or a
lower cause.

When the lookup and end records of the oldest frame are both present they
are combined into an early verdict. A frame with a drop cause, or with a hash
miss (``UNKNOWN_CONN``), goes straight to the await queue. Any other frame
first sends a configuration snapshot request to the context store and then
enters the await queue. A READ_RESPONSE or an ACK asks for a snapshot of the
requester record first, so its answer comes first. For a READ_RESPONSE we
mark the packet (``m_pkt_read_unmatched``) when its read sequence is not
outstanding, that is when message id bits 31:16 are not zero or
``(id - READ_DONE) mod 2^16`` is not below ``(READ_SEQ - READ_DONE) mod
2^16``, and placement refuses it as ``INVALID``. For an ACK we take una and
the next PSN from it for the window check. The await queue has four entries,
the context store's response credits, so snapshots of several frames
overlap. Its head is
decided when its snapshot response (if any) is present and its output
register is free, and the decision pops the field record at the same time.

Stages
------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - t
     - intake
     - beat taken, beat index and write pointer advanced
   * - t+1
     - s1
     - buffer write, tkeep checks, byte count, header capture, CRC and
       checksum inputs, header event
   * - h+1
     - h1
     - header fields registered, hash RAM read, field record pushed
   * - h+2
     - h2
     - header checks, IPv4 header sum, hash compare, hint address low half
   * - h+3
     - h3
     - IPv4 checksum fold, header verdict, lookup record pushed, hint issued
   * - e+1
     - e1
     - length rules against the h1 fields, frame statistics
   * - e+2
     - e2
     - CRC residue compared
   * - e+5
     - e5
     - UDP checksum verdict, frame end verdict registered
   * - e+6
     - end
     - end record pushed
   * - later
     - req, await, decide
     - snapshot request, response, final verdict, output registers

Here ``h`` is the s1 cycle of the header event and ``e`` that of the last
beat. The next header event is at least one cycle after ``e``, so the h1
registers still hold the frame's fields at ``e + 1``.

The UDP checksum adds 32 words per beat in three stages (four-word group
sums, the beat total, then a 32-bit accumulator whose carry re-enters as the
next carry in, which keeps the sum modulo 2^32 - 1) and folds it in two more.
The pseudo-header needs no extra bytes on the wire, because the source and
destination addresses directly precede the UDP header. We add the protocol
and the UDP length on the first beat.

Checks
------

A frame is dropped under the lowest-numbered cause that applies. The parser
decides causes 0 to 13 and 20, and for ACK frames 14 and 15. Bytes whose
``tkeep`` bit is clear, and bytes past the last beat, read as zero in every
header field and in the UDP checksum.

.. list-table::
   :header-rows: 1

   * - Cause
     - Rule
     - Found at
   * - ``MAC_ERROR``
     - ``tuser`` on the last beat
     - end
   * - ``ETHERTYPE``
     - neither 0x0800 nor 0x86DD
     - header
   * - ``DST_MAC``
     - not equal to the local MAC (broadcast is dropped too)
     - header
   * - ``IP_HEADER``
     - IPv4: first byte not 0x45, MF set or offset non-zero, protocol not 17.
       IPv6: version not 6, next header not 17
     - header
   * - ``IP_CSUM``
     - IPv4 header does not sum to 0xFFFF
     - header
   * - ``DST_IP``
     - not the local IPv4 or IPv6 address
     - header
   * - ``UDP_PORT``
     - destination port not ``UDP_PORT``
     - header
   * - ``UDP_CSUM``
     - IPv6: zero, or the sum from the source address to the end of the
       frame plus 17 and the UDP length is not 0xFFFF. IPv4: the same sum,
       checked only when the field is not zero
     - end
   * - ``LENGTH``
     - tkeep not all ones before the last beat or not contiguous on it, frame
       shorter than the overhead (94 or 114 bytes), frame length not the IP
       length plus 14 (IPv4) or 54 (IPv6), UDP length not the IP payload
       length, READ_REQUEST payload not 16 bytes, ACK payload not empty
     - end
   * - ``CRC``
     - CRC-32 from the transport header through the trailer is not the
       residue 0x2144DF1C
     - end
   * - ``OPCODE``
     - opcode outside 1 to 5
     - header
   * - ``UNKNOWN_CONN``
     - destination connection number not in the hash table
     - lookup
   * - ``SRC_MISMATCH``
     - source IP or IP version differs from the configuration
     - decide
   * - ``NOT_READY``
     - stale generation (the snapshot's mismatch flag), state not ``READY``,
       or ``ENABLE`` clear
     - decide
   * - ``WINDOW``
     - ACK whose cumulative PSN ``C`` is outside [una, next PSN] with
       ``(C - una) mod 2^24`` below 2^23
     - decide
   * - ``DUPLICATE``
     - ACK whose cumulative PSN is outside [una, next PSN] otherwise
     - decide
   * - ``OVERFLOW``
     - more than 66 beats
     - decide

A stale generation means the hash entry was read for an earlier incarnation
of the index, so we skip the source check and count ``NOT_READY``. The source
MAC is not checked, because it is the address of the next hop.

The ACK window is read from the requester snapshot, which does not yet show
an earlier ACK still in the ACK engine. A late ACK that passes here can
therefore find una moved past it in the engine, which ignores it, and it is
counted as accepted. A cumulative PSN ahead of the next PSN is always caught
here, because the packet builder writes the next PSN before the packet
leaves.

The checksums of a frame whose length disagrees with its headers are taken
over the bytes as they arrived, so a verifier must use the same bytes. A
frame of one beat is always shorter than the overhead, so its CRC is never
used. We give the CRC unit the range from the transport header to the end of
that beat, because the frame's own last byte can lie below the transport
header (a frame of 14 to 41 bytes on IPv4) and the unit takes no range that
ends before it starts. A
frame past 66 beats keeps flowing through the CRC and checksum, and its beats
past the limit are taken and discarded. It is dropped as ``OVERFLOW`` only
when none of the parser's own causes applies, the lookup and source causes
included. It is never handed to placement, so the PSN and admission causes
are not looked for.

Hash table
----------

The table has ``CONN_COUNT / 4`` buckets of four ways, and the bucket of a
number is the number modulo ``CONN_COUNT / 4`` (its low bits). A way holds a
valid bit, the 24-bit number, the 12-bit local index and the 8-bit
generation, 45 bits, so a bucket is 180 bits. At the default size the table
is 1,024 x 180 in one ``vtr_ram_1p``, which maps to 1P macros (for example 24
``fakeram7_256x32``). The generation travels with the packet and the context
store compares it with the configuration's.

The lookup reads the RAM in h1 and compares the four ways in h2, a fixed
latency with no stall. Lookups come at most every other cycle, because only
frames of two or more beats are looked up, so a command always finds a free
cycle for its read and its write.

Commands take one request at a time:

.. list-table::
   :header-rows: 1

   * - ``s_cmd_op``
     - Command
     - Effect
   * - 0
     - query
     - none
   * - 1
     - insert
     - writes (number, index, generation) into the first free way, only
       when the number is absent and the bucket has a free way
   * - 2
     - remove
     - clears the way holding the number, if any

``m_cmd_status`` describes the bucket before the command: bit 0 ``FOUND`` (the
number is present) and bit 1 ``FULL`` (all four ways valid). An insert
succeeded exactly when both bits are clear. The register block validates a
create with a query first (``FOUND`` is ``IN_USE``, ``FULL`` is
``HASH_FULL``). A command is answered by a one-cycle ``m_cmd_done_valid`` a
few cycles after it is taken. A lookup that falls between a command's read
and its write sees the table as it was before the command.

Ingress buffer
--------------

The buffer is 512 beats of 512 bits (32 KiB) in one ``vtr_ram_1r1w``, which
maps to 32 ``fakeregfile_128x64``. Frames are stored contiguously, wrapping
modulo 512. The write port belongs to the intake and the read port to
placement. A beat written in cycle ``t`` can be read from ``t + 1``, and
placement reads only beats of frames already handed to it, so the two never
meet on one address.

Space is released in frame order through a release FIFO. A frame handed to
placement waits for placement's free, and every other frame (dropped, or an
ACK frame) is released when it reaches the head. Placement frees the packets
it was given in the order it got them, each with the frame's beat count.

``s_axis_rx_tready`` is low during reset and the initialization sweep. After
that it is low only when the buffer holds 512 beats, or when the next beat is
a first beat and 256 frames are held. Beats past the 66-beat limit are taken
without room.

A legal frame is at least 94 bytes, two beats, so 256 legal frames fill the
512 beats and the slot limit never lowers ``tready`` before the buffer is
full. Only a stream of one-beat frames, which are always dropped, can reach
the slot limit first.

Throughput
----------

A 64-byte payload IPv4 frame is three beats, and one every six cycles uses
half of the intake. Each frame costs one hash read, one snapshot request and
one decision, and every stage takes one frame a cycle, so the parser keeps up
with the stream as long as the context store answers. The unit bench
measured 5.99 cycles per packet at the output for 200 such frames sent one
every six cycles, with the stream never stalled, and 792 beats of twelve
4 KiB frames taken in 794 cycles (in the simulator, seed 1).

The buffer holds 170 three-beat frames, so at one frame every six cycles it
covers a placement stall of about 3 us.

Ports
-----

``W`` is ``$clog2(INGRESS_BEATS)`` (9).

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Meaning
   * - ``clk``, ``rst``
     - 1
     - in
     - clock, synchronous reset
   * - ``init_done``
     - 1
     - out
     - hash table sweep finished
   * - ``s_axis_rx_*``
     - 512, 64, 1, 1, 1, 1
     - in/out
     - receive stream (``tdata``, ``tkeep``, ``tlast``, ``tuser``, ``tvalid``,
       ``tready``)
   * - ``cfg_enable``, ``cfg_local_mac``, ``cfg_local_ip4``,
       ``cfg_local_ip6``, ``cfg_udp_port``
     - 1, 48, 32, 128, 16
     - in
     - global registers
   * - ``s_cmd_valid``, ``s_cmd_ready``
     - 1
     - in/out
     - hash command handshake
   * - ``s_cmd_op``, ``s_cmd_index``, ``s_cmd_gen``, ``s_cmd_data``
     - 2, 12, 8, 24
     - in
     - operation, local index, generation, local connection number
   * - ``m_cmd_done_valid``, ``m_cmd_status``
     - 1, 2
     - out
     - command answer (no ready)
   * - ``m_ctx_req_valid``, ``m_ctx_req_ready``
     - 1
     - out/in
     - context store request, a configuration snapshot, or a requester
       snapshot ahead of it for a READ_RESPONSE or an ACK
   * - ``m_ctx_req_op``, ``m_ctx_req_rec``, ``m_ctx_req_conn``,
       ``m_ctx_req_gen``
     - 2, 2, 12, 8
     - out
     - snapshot of the configuration or requester record of an index and
       generation
   * - ``s_ctx_rsp_valid``, ``s_ctx_rsp_ready``, ``s_ctx_rsp_data``,
       ``s_ctx_rsp_mismatch``
     - 1, 1, 512, 1
     - in/out
     - context store response
   * - ``m_xlat_hint_valid``, ``m_xlat_hint_ready``
     - 1
     - out/in
     - look-ahead translation hint
   * - ``m_xlat_hint_conn``, ``_gen``, ``_key``, ``_vaddr``, ``_len``
     - 12, 8, 32, 64, 13
     - out
     - connection, key, address of the first payload byte (address plus
       offset), payload length
   * - ``m_pkt_valid``, ``m_pkt_ready``
     - 1
     - out/in
     - parsed data packet to placement
   * - ``m_pkt_conn``, ``_gen``, ``_opcode``, ``_flags``, ``_psn``,
       ``_msg_id``, ``_offset``, ``_msg_len``, ``_key``, ``_vaddr``
     - 12, 8, 8, 8, 24, 32, 32, 32, 32, 64
     - out
     - transport header fields
   * - ``m_pkt_ecn_ce``, ``m_pkt_payload_len``
     - 1, 13
     - out
     - IP CE mark, payload bytes
   * - ``m_pkt_payload_beat``, ``m_pkt_payload_byte``, ``m_pkt_frame_beats``
     - W, 6, 7
     - out
     - buffer beat and byte of the first payload byte, beats the frame holds
   * - ``m_pkt_sink_key``, ``m_pkt_sink_vaddr``
     - 32, 64
     - out
     - READ_REQUEST payload (undefined for other opcodes)
   * - ``m_pkt_read_unmatched``
     - 1
     - out
     - a READ_RESPONSE whose read sequence is not outstanding (low for other
       opcodes)
   * - ``m_ack_in_valid``, ``m_ack_in_ready``
     - 1
     - out/in
     - ACK frame to the ACK engine
   * - ``m_ack_in_conn``, ``_gen``, ``_psn``, ``_syndrome``, ``_flags``,
       ``_nak_psn``, ``_sack_base``, ``_sack_map``
     - 12, 8, 24, 8, 8, 24, 24, 64
     - out
     - cumulative PSN, syndrome, flags, refused PSN (message id bits 23:0),
       SACK block
   * - ``ingress_rd_en``, ``ingress_rd_addr``, ``ingress_rd_data``
     - 1, W, 512
     - in/in/out
     - buffer read port, data one cycle after the address
   * - ``s_ingress_free_valid``, ``s_ingress_free_ready``,
       ``s_ingress_free_beats``
     - 1, 1, 7
     - in/out/in
     - free of the oldest packet handed over (ready is always high)
   * - ``m_drop_valid``, ``m_drop_cause``
     - 1, 5
     - out
     - one pulse per dropped frame, ``VTR_DROP_*``
   * - ``m_rx_frame_valid``, ``m_rx_frame_bytes``
     - 1, 17
     - out
     - one pulse per frame taken, with its length

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``CONN_COUNT``
     - 4096
     - connections, 64 to 4,096, a power of two
   * - ``FRAME_SLOTS``
     - ``INGRESS_BEATS / 2`` (256)
     - frames held at once, a power of two
   * - ``INGRESS_BEATS``
     - 512
     - buffer beats, a power of two
   * - ``MAX_BEATS``
     - 66
     - ingress frame limit

Rules for verifiers
-------------------

* Outcomes leave in frame order on each channel. Every frame taken gives
  exactly one outcome: a packet, an ACK frame or a drop pulse.
* A frame's first beat waits while 256 frames are held, and any beat within
  the limit waits while 512 beats are held. Nothing else lowers
  ``tready``.
* The payload of a packet starts at buffer beat ``start + 1`` (byte 26 on
  IPv4, 46 on IPv6), modulo 512, and runs for ``payload_len`` bytes.
* A hint is sent for a WRITE or READ_RESPONSE of two or more beats whose
  header checks pass, whose number hits, and whose payload is 1 to 4,096
  bytes. A hint that finds the previous one unaccepted is dropped. Hints
  leave before the frame's verdict and may belong to frames that are later
  dropped.
* Valid and ready outputs are low while ``rst`` is high and during the sweep.

The bound checkers hold the handshake rules on every output channel, the
frame record FIFOs never being pushed full, the beat and frame counts within
their limits, frees matching the packets handed over, snapshot responses
matching requests, the hash lookup spacing and one answer per command, and
the alignment of the CRC and checksum strobes with the frame end pipeline.

Unit bench
----------

``vtr_rx_parser_tb`` builds frames with its own SystemVerilog frame builder
(zlib's CRC-32 bit by bit, the IPv4 and UDP checksums) and predicts each
outcome with a receive model written from the interface specification. It
models the context store's configuration snapshots and the hash table, and
acts as placement (it reads back and compares every payload byte, then frees
in order after a delay) and as the ACK engine. The scenario is chosen by
``+test``, and each one is registered as its own test (``rx_parser_<name>``)
on the one build. ``rx_parser_all`` (``+test=all``) runs them all in turn,
each after its own reset.

The model's prediction, hint and frame byte count are functions that take
the model's state as arguments, and the scenarios are started from a single
place. Verilator inlines every task that touches module variables at each
of its call sites, so a model called from many scenarios would make the
bench's C++ several megabytes long and its build take minutes.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``directed``
     - every parser drop cause on IPv4 and IPv6, one-beat frames of 14 to
       61 bytes, good frames of every opcode, not ready, stale generation,
       ``ENABLE`` clear, overflow
   * - ``random``
     - 400 frames, a quarter corrupted, backpressure on every output and on
       the context store, random free delays, READ_RESPONSE ids inside and
       outside each connection's outstanding reads, ACKs around each
       connection's [una, next PSN]
   * - ``rate``
     - 200 minimum WRITE frames at one every six cycles (measured), then 4
       KiB frames back to back at one beat a cycle
   * - ``full``
     - frees held until the 512 beats fill with large frames, then with
       two-beat frames behind one held packet, with ``tready`` checked
       against the model's beat count
   * - ``hash``
     - inserts up to a full bucket, refused inserts, removes, queries during
       traffic, frames before and after
   * - ``reset``
     - reset in mid-frame three times, then a beat and a command offered in
       the first cycle after reset
   * - ``cases``
     - every frame under ``dv/tests/cases/`` one at a time, then all of them
       back to back with backpressure

Every test starts with a beat and a command offered in the first cycle after
reset and checks that neither is taken before ``init_done``.

The ``cases`` test programs the local addresses, the UDP port and the two
connections that ``setup.svh`` gives, reads each frame and its outcome from
``cases.tsv``, and checks the parser's outcome against it. A drop cause that
the parser decides must be the drop that it counts. A cause that placement
or the ACK engine decides (``WINDOW``, ``DUPLICATE``, ``ACCESS``,
``INVALID`` and the like) means that the frame must leave as a packet, or as
an ACK for opcode 5, with the fields that the receive model parses. The
bench also checks that its own receive model agrees with every case, so the
generator and the model check each other.

Not built
---------

* No VLAN tags, IPv4 options or IPv6 extension headers. Such frames are
  dropped.
* The hint carries no SEND information, because a SEND's buffer comes from
  its receive descriptor, which placement looks up later.
* The table has no second hash function. A full bucket fails the create,
  and the specification tells software how to choose numbers that never
  fill one.
