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

The unit is split into these blocks.

.. list-table::
   :header-rows: 1

   * - Block
     - Module
     - Job
   * - Release intake and set-up front
     - ``vtr_tx_segment``
     - release queue, snapshots and packet choice, descriptor lookup and
       sizes, report, translation, context store port
   * - Record update
     - ``vtr_tx_update``
     - pipelined lock and requester record update, header bytes, timer
       arming and hand-off to the packet queue
   * - Staging and read engine
     - ``vtr_tx_stage``
     - staging banks, packet slots, payload reads of at most 256 bytes
   * - Checksum pass
     - ``vtr_tx_csum``
     - CRC-32 and IPv6 UDP checksum over the staged frame
   * - Send pass
     - ``vtr_tx_send``
     - trailer and checksum insertion, output queues, ACK interleave
   * - Stop table
     - ``vtr_tx_stop``
     - per-connection record of the last generation stopped, checked by
       every packet that enters staging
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

The snapshots and the descriptor lookup happen before the requester record
is locked, because a client must not wait outside the store while it holds
a lock. Only the builder writes ``N``, the message cursor and the sequences,
so a primary choice cannot go stale. A hole can be acknowledged in the
meantime. After the lock the builder checks that the hole bit is still set,
and otherwise releases the lock and sends nothing.

A requester record with ``FAULTED`` or ``RNR_WAIT`` set sends nothing, at
the snapshot and again after the lock. At the snapshot the report has zero
bytes and no work remaining. The ACK engine marks ``[p, N)`` for
retransmission only when it applies an RNR NAK, so a primary packet that
the lock finds in the wait keeps its place and goes after the wait, when
the ACK engine wakes the connection.
The ACK engine sets the bit under its lock before it raises the fault, and
the work-queue fetch flushes the connection's messages as soon as it takes
the fault, a few cycles before the register block writes the error state.
The check after the lock therefore keeps a packet that was set up before
the fault from starting a flushed message.

A packet that was locked before the fault has already been written back and
reported, and may wait in the packet queue or in staging while its message
is flushed. The stop table (``vtr_tx_stop``) stops such packets for every
cause of an error or teardown (see the interface specification, "Stopping a
connection's frames"). It holds one entry per connection, the generation
last stopped and a valid bit, in a ``vtr_ram_1r1w`` cleared by a sweep after
reset, so any number of connections can be stopped at once. A packet of that
generation is stopped and one of any other generation is not, so a new
incarnation needs no write at create.

The table is written from four sources:

- the register block's configuration writes whose state is not ``READY``
  (move to error, destroy and every error report), seen on its context
  store port and registered. They never wait and take the write port first;
- the ACK engine's sender-side faults on ``s_stop_*``, taken in the same
  cycle as the work-queue fetch takes them;
- the ACK engine's receive faults on ``s_rxstop_*``, taken in the same cycle
  as the work-queue fetch takes them;
- the builder's own faults, taken as they leave on ``m_fault_*``.

The last three wait in a register each and are written in turn while the
register block does not write, which it does at most every other cycle.
Each is written within seven cycles of being taken.

Each staging slot keeps its packet's connection and generation and a stop
bit. The table is read when the packet enters staging, and the bit takes
the result together with a write in that cycle or the next, which the read
does not see. After that every table write is compared with every slot. The
send pass drops a frame whose slot bit is set when its first beat is read,
and a frame whose first beat was already queued for the stream is finished.
The pacer keeps the charge, as the report has already been sent. A packet
enters staging at least a checksum pass before its first beat is read, so
the bit is always settled by then.

The send pass also keeps the last four connections with a payload read
error and drops their later frames at once, before the fault reaches the
table.

Report
~~~~~~

Every release gets its report as soon as its payload size is known, before
its transmit check and its lock. The report carries the frame bytes of the
packet chosen from the snapshots (header, payload and trailer, zero when
nothing is sent) and ``more``. ``more`` is set for every primary packet,
and for a retransmission unless the window is closed and no other hole is
left. For a release that sends nothing it is clear, except for a
retransmission whose message was not found. After a message ends ``more``
stays set, so the next release finds out whether another work item is
queued.

A primary packet that fills the window still reports ``more``, and the
next release, which sends nothing while the window stays closed, reports
it clear. The ACK engine wakes a connection whose window it opens only when
its locked record shows the window closed. An ACK applied between the
packet's snapshot and the writeback of its ``NEXT_PSN`` finds the window
one packet short of closed and sends no wake-up, so a report that cleared
``more`` from the snapshot would leave the connection idle with its window
open. The next release is snapped after the writeback, and an ACK that
opens the window after that snapshot finds it closed and wakes the
connection. A retransmission does not move ``NEXT_PSN``, and every new
hole wakes the connection, so its report can be taken from the snapshot.

The pacer computes the connection's next departure from the report, so the
loop from a release to its report holds only the intake, the snapshots, the
choice, the lookup and the size. No host read is in it. A packet that the
lock or the check then stops keeps its charge, as a payload read error
does. These are a hole acknowledged after the snapshot, ``FAULTED`` or
``RNR_WAIT`` set after it, a generation that changed, and a refused check.

Record update
~~~~~~~~~~~~~

The record update is a pipeline of three steps, and packets of different
connections overlap in it. The lock answer is registered together with its
distances from the locked ``U``, the bitmaps and the report are computed in
the next cycle, and the writeback (or release) is offered in the cycle after
that, together with the header. The lock is therefore written back two
cycles after its answer when the port is free, well inside the 16-cycle
limit.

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

The timer arm request goes out with the hand-off of the packet, when a
primary packet is sent with ``N`` equal to ``U``. A packet leaves the update
for an eight-entry output queue when its writeback is taken. The hand-off and
the arm are offered from the head of that queue once the entry has been
reported and its check answered. The queue keeps its headers in RAM and
their flags in flops. An entry that finds the RAM part empty is written
straight to its output register, so its head is valid in the cycle after
the writeback, as it would be in flops. A packet whose check was refused is not
handed off and raises its fault instead.

ACK_REQ is set on the last packet of a message, on every retransmission and
on the packet that fills the window. FIRST and LAST follow the offset.

Pipeline
--------

A release is taken in the cycle it is offered whenever the release queue
has room. When no earlier release waits and a set-up entry is free, it goes
straight to that entry. The pacer's ideal departure of the release arrives
a few cycles later on ``s_ideal_*``, in release order, and is written to the
entry. Otherwise the release waits in a pairing queue of 16 entries (flops)
for its departure, and the two then enter the release queue together. The release queue holds 1,024 releases in a RAM, or
``CONN_COUNT`` when that is smaller, and a count of both queues keeps a
departure from ever finding it full. The pacer's lateness of the release
travels with its departure and leaves with the report, so the top level
counts it in the release histogram only when the report has bytes.

The release queue is deep because a schedule that meets every programmed
rate can still bring more releases due in a short span than the stream can
send. The pacer never releases a connection again before its report, so
each waiting release belongs to a different connection, and with up to
1,024 paced connections, the population of the pacing target, no release
is refused. A waiting release delays its report, and with it the
connection's next departure only when that departure comes due before the
report. The staging slots, the packet queue and the set-up entries hold
about 64 packets, and the rest of a burst waits in the release queue. Its
frames leave the port correspondingly later, which the port lateness shows.
In ``top_pacing`` (``make test``) the ideal schedule brings up to 793
departures due in 10,000 cycles, where the stream sends 556 frames of 1,118
bytes, and at that drain up to 337 released frames wait at once. The port
sent at most 56 data frames in any 1,000 cycles, one every 18 beats, and
port lateness reached 6,798 cycles.

A release leaves the queue for one of 16 set-up entries, one a cycle, and
keeps that entry until the record update has handed it on. Entries move
through the steps below in release order. Each step has its own pointer into
the entries and works on one entry a cycle, so a step never waits for the
answer to an earlier request before it asks the next one.

.. list-table::
   :header-rows: 1

   * - Step
     - Work
   * - Snapshot requests
     - configuration snapshot, then requester snapshot, of each entry, on the
       snapshot client
   * - Choice
     - three stages after the requester snapshot returns: window and live
       holes, lowest hole and the message starts below it, packet choice
   * - Descriptor lookup
     - lookup (with ``take`` for a new message), asked in order, answered in
       order
   * - Payload size
     - two stages after the answer: offset, remaining bytes and buffer
       address, then payload size and LAST, then the report
   * - Translation
     - transmit check of the payload buffer, asked in order, answered in
       order
   * - Record update
     - lock, answer and distances, update, writeback and header, then
       timer arm and hand-off from the output queue once the check is
       answered

The lookup and the check are asked only for an entry that still has a packet
to send. Any other entry passes the step in one cycle, so reports and faults
stay in release order. Because answers return in order, a page walk for one
check holds the hand-off of the entries behind it, but not their reports or
locks. Their checks have been asked by then, so their own walks overlap it.

The record update takes entries in order once their payload size is known,
without waiting for the check. Each entry takes one of eight credits, which
it returns at its hand-off. The output queue has eight places, so a locked
record never waits for the pacer or the packet queue before its writeback.
Eight packets can therefore be written back behind a page walk before the
next lock waits for it, which covers one connection sending 1 KiB frames
at 62.5 Gb/s through a walk at 1 us host latency. An entry that sends nothing passes the lock step
without a store request and keeps its place in order.

The snapshot and update steps use two context store clients. The update
has the record client to itself (locks, writebacks and releases), and the
snapshot requests ask on the snapshot client. A packet needs two snapshots
on the snapshot client, and the lock and the writeback on the record client.
The configuration snapshot goes to the store's configuration pipeline, so a
packet takes three turns of the store's record pipeline. The clients follow
these rules.

- A request offered to the store is held until it is taken.
- The record client offers locks at its request port and writebacks and
  releases at its writeback port, so a held lock never delays the writeback
  of the packet ahead. A new lock waits while a writeback or release is due.
- A new lock is offered only when no earlier lock is unanswered, or in the
  cycle that its predecessor's answer is taken. The lock loop then takes one
  packet every three cycles: the lock, the predecessor's writeback, and a
  free turn.
- A requester snapshot is offered only in a cycle in which the record client
  offers nothing at either port, and is then held until taken. The free turn
  of the lock loop is thus the snapshot's, and a snapshot never takes the
  turn that the next lock needs. A configuration snapshot is offered at any time.
- Snapshots and locks count against the four response credits of each
  client, writebacks and releases do not.

A lock of the update may be parked behind another client's lock. A
snapshot is never held up by it, because it asks on the other client.

The data client can thus hold up to four requester locks at once, all of
different connections, and returns them in the order it took them. Its
writebacks never wait for a lock, its own or another client's, so a lock of
the ACK engine that parks behind one of ours is granted within our 16-cycle
limit. This is why the builder may hold several locks without the store's
rule that locks held together are taken in index order.

A release waits in the queue while an earlier packet of its connection has
not yet written back, so its snapshot sees that packet's update. The store
answers a snapshot with the value after every writeback accepted before it,
which is all the forwarding the builder needs. Two packets of one
connection therefore never meet in the record update. The pacer does not
release a connection again before its report, so in the design this wait
happens only when a bench does.

Packet queue
~~~~~~~~~~~~

A packet that has been set up and reported waits in the packet queue
(``PACKET_QUEUE_DEPTH``, 16 entries of 1,300 bits, a RAM) for staging space.
The report therefore reaches the pacer without waiting for payload or for
the stream, and the pacer's schedule is not held up when the host or the
stream falls behind for a while. A release is refused only when the release
queue is full, or 16 releases wait for their departures.

Staging
~~~~~~~

The staging buffer holds ``STAGING_BEATS`` beats of 64 bytes (768 beats,
48 KiB) in two ``vtr_ram_1r1w`` banks of 384 x 512 bits, beat ``a`` in bank
``a mod 2``. It holds payload only and is allocated as a ring, per packet and
independent of read tags. A packet takes one beat for every 64-byte host line
its payload touches, at most 65 beats, and one of the 32 packet slots. A
packet leaves the packet queue when 65 beats and a slot are free.

The two header beats of a packet are kept in a header store of one 1,024-bit
entry per slot, written at allocation. There are two copies, one read by
each pass, so every staged beat is read once by each pass and the banks have
spare read cycles at the stream rate. Payload beats are written as the host
returns them, in host alignment, so no byte-masked write is needed, and read
data is never held off. The passes realign them: payload byte ``j`` sits at
frame byte ``H + j`` (``H`` is 90 or 110, plus 16 for a READ_REQUEST), so
each frame beat after the header is the upper half of two consecutive host
beats shifted left by ``(H - a) mod 64`` bytes, where ``a`` is the buffer
address modulo 64.

Payload reads
~~~~~~~~~~~~~

The read engine splits the payload at 256-byte boundaries of the virtual
address, which never cross a page, and switches to the second page's physical
address at the page boundary. Each read takes a cookie (0 to
``COOKIE_COUNT - 1``), and the cookie table keeps the staging beat of its
first line and a beat count. A cookie is freed at its last R beat. A packet
is staged when all its reads were issued and none is outstanding.

Checksum pass
~~~~~~~~~~~~~

The checksum pass walks the slots in allocation order. It reads each staged
packet one beat per cycle, realigns it and feeds ``vtr_crc32_512`` (transport
header through payload) and a three-stage ones' complement adder (frame bytes
22 onward, which holds the IPv6 addresses, the UDP header, the transport
header and the payload). The UDP length, the next header value and the four
trailer bytes are added at the end. A trailer at an odd offset pairs its
first byte with the last payload byte. A computed checksum of zero is sent as
0xFFFF. Both results are kept per slot. A packet's entry leaves the pass's
queue with its CRC, two cycles after its last covered beat, and its slot
number travels with the sum, because the next packet's CRC can follow two
cycles later.

Both passes use ``vtr_tx_reader``. Its walker reads a packet's header from
the header store into a two-entry header queue when it starts the packet,
reads the payload beats into an eight-beat raw queue, and starts the next
packet in the cycle its last read is issued. The aligner loads the next
packet's header in the cycle the previous frame ends, so frames leave the
reader without a gap when their beats are staged. For a 1 KiB frame the
walker reads 16 beats while the aligner sends 18, so it runs ahead.

Send pass
~~~~~~~~~

The send pass walks the slots in the same order once they are summed,
realigns again, writes the trailer and the IPv6 checksum into the beats and
sets ``tkeep``. It has priority on both banks. Because both passes walk
consecutive addresses, the checksum pass loses at most one cycle to a clash
and then reads the other bank. A frame is started on the stream only once two
of its beats are queued or it is queued whole. It starts in the cycle the
previous frame ends, or on an idle stream offers its first beat in the cycle
it starts. From then on the send pass delivers a beat every cycle, so
``tvalid`` never drops inside a frame.

A slot whose payload read returned an error is freed without being sent. Its
connection and generation are kept (the last four such connections, the
oldest replaced first), and every later slot of the same connection and
generation is freed without being sent and without a further fault, so the
peer never receives a PSN beyond the lost one. The pacer keeps the charge
for all of them, as the report has already been sent.

One cycle after the first beat of a frame is taken, the send pass pulses
``stat_ack`` for an ACK frame, or ``stat_port_valid`` with the frame's port
lateness (the cycle on the pacer's ``time_now`` minus the release's ideal
departure) for a data frame, with ``stat_retransmit`` when it is a
retransmission.

ACK frames
~~~~~~~~~~

The ACK frame path (``vtr_tx_ack``) has its own context store port. A
request takes a configuration snapshot (a generation mismatch or a
connection that is not ``READY`` drops the request), then locks the
responder record, writes it back with ``ECN_SEEN`` cleared (and
``ACK_QUEUED`` cleared for an ordinary ACK) and builds the frame from the
locked value: cumulative PSN and SACK base from ``PLACED_PSN``, the bitmap
from ``PLACED_MAP`` with bit 0 cleared, SACK_VALID when the bitmap is not
zero, ECN_ECHO from ``ECN_SEEN``, and for a NAK the refused PSN in the
message id. The frame is two beats with Not-ECT.

Requests and frames overlap in three steps.

.. list-table::
   :header-rows: 1

   * - Step
     - Work
   * - Request ring
     - four entries, written in request order. Snapshots are asked in
       order, and each answer is kept in its entry
   * - Lock
     - one responder lock at a time, taken in ring order. The writeback is
       offered in the cycle after the answer, and the entry is handed to the
       build step in the cycle the writeback is taken, or later when both
       slots are busy. The next lock can be offered in the cycle after
   * - Build
     - header beats into one of two frame slots, then the two beats into the
       checksum. The CRC and the checksum come back in order and complete
       their slot, which leaves as two beats

The store port offers a writeback first, then the lock, then a snapshot, and
an offer that was not taken is held. A snapshot is asked while fewer than
three answers are outstanding (``RESPONSE_LIMIT``). The configuration
snapshots go to the store's configuration pipeline, so an ACK frame takes
two turns of the record pipeline (the lock and the writeback). The lock
loop takes one frame every five cycles: the lock, its answer three cycles
later, the writeback in the next cycle and the next lock after it. See the
known issues for the figures at the top level.

Between frames the stream takes an ACK first, unless four ACK frames have
just gone in a row and a data frame is waiting.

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
   * - Header store, two copies
     - 2 x 32 x 1,024
     - ``vtr_ram_1r1w``, register files
   * - Slot table
     - 32 x about 180 bits
     - flops
   * - Cookie table
     - 128 x 17 bits
     - flops
   * - Packet queue
     - 16 x 1,300 bits
     - ``vtr_fifo`` in a ``vtr_ram_1r1w``
   * - Release queue
     - 1,024 x 52 bits (connection and departure)
     - ``vtr_fifo`` in a ``vtr_ram_1r1w``, register files
   * - Set-up entries
     - 16 x about 800 bits
     - flops
   * - Record update output queue, headers
     - 8 x 1,024 bits
     - ``vtr_fifo`` with bypass in a ``vtr_ram_1r1w`` (``fakeram7_64x256``)
   * - Record update output queue, flags
     - 8 x 9 bits (packet, arm and header length)
     - ``vtr_fifo`` in flops
   * - Stop table
     - ``CONN_COUNT`` x 9 bits
     - ``vtr_ram_1r1w``
   * - Slot owners and stop bits
     - 32 x 21 bits
     - flops
   * - Reader queues, output queues
     - 8 x 512 raw and 2 x 1,024 header per reader, 4 x 577 for data and
       for ACK frames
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
   * - ``s_ideal_valid``, ``s_ideal_cycle``, ``s_ideal_late``
     - in
     - 1, 40, 16
     - ideal departure and lateness of each release, in release order, from
       the pacer's ``stat_valid``, ``stat_ideal`` and ``stat_late``
   * - ``time_now``
     - in
     - 40
     - the pacer's time base
   * - ``m_report_*``
     - out
     - conn W, bytes 16, more 1, late 16
     - one report per release, in release order, with the release's lateness
   * - ``m_ctx_req_*``, ``s_ctx_rsp_*``
     - out, in
     - op, rec, conn, gen, data 512; data 512, mismatch
     - context store client for the data path
   * - ``m_actx_req_*``, ``s_actx_rsp_*``
     - out, in
     - as above
     - context store client for ACK frames
   * - ``m_sctx_req_*``, ``s_sctx_rsp_*``
     - out, in
     - rec, conn; data 512
     - context store client for the data path's snapshots. The operation is
       always a snapshot with generation 0, which the top level ties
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
     - ok, error, paddr 64, paddr_next 64, page 2
     - translation of ``vaddr``, of the next page boundary, and page size;
       ``error`` with ``ok`` low is a page walk that failed on the host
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
       error or a translation whose walk failed on the host; the packet is
       not sent
   * - ``s_stop_*``
     - in
     - conn, gen
     - connection moved to error by the ACK engine's sender side, after
       ``FAULTED`` was written
   * - ``s_rxstop_*``
     - in
     - conn, gen
     - connection moved to error by a receive fault
   * - ``state_stop``, ``state_stop_conn``, ``state_stop_gen``
     - in
     - conn, gen
     - the register block wrote a state other than ``READY``
   * - ``s_ackreq_*``
     - in
     - conn, gen, syndrome 8, nak_psn 24
     - ACK or NAK request
   * - ``m_axis_tx_*``
     - out
     - tdata 512, tkeep 64, tlast
     - transmit stream
   * - ``stat_port_valid``, ``stat_port_late``
     - out
     - 1, 32
     - a data frame's first beat was taken, and its port lateness in cycles
       (saturated)
   * - ``stat_retransmit``
     - out
     - 1
     - the data frame just started is a retransmission
   * - ``stat_ack``
     - out
     - 1
     - an ACK or NAK frame was started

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
   * - ``PACKET_QUEUE_DEPTH``
     - 16
     - packets set up ahead of staging, a power of two

Rules for verifiers
-------------------

- A release offered while the release queue has room is taken in that
  cycle, so releases of different connections are taken one per cycle.
- Every release gets exactly one report, in release order.
- Data frames leave in release order. ACK frames leave in request order and
  may fall between any two data frames, at most four in a row while a data
  frame is queued.
- A release whose translation is refused, or whose payload read fails, sends
  no frame, raises one fault and reports the frame bytes. Both are found
  after the report.
- A release is reported at most 34 cycles after it is taken when the
  context store and the descriptor store answer at once, whatever the
  transmit checks take. This leaves the pacer its 24 cycles of notice at
  one 1,118-byte frame every 58 cycles (19.1 bytes a cycle).
- After a read error no later data frame of that connection and generation
  is sent. Each is reported with its frame bytes, and each read error raises
  its own fault.
- No data frame of a stopped connection and generation whose first beat is
  read 16 or more cycles after the stop is sent. No fault is raised for the
  dropped frames.
- Every data frame gives one ``stat_port_valid`` pulse and every ACK frame
  one ``stat_ack`` pulse, in stream order.
- The requester record after each writeback follows the table above.
- The builder holds at most four requester locks, each of a different
  connection, has at most one lock unanswered, returns its locks in the
  order it took them, and writes each back within 16 cycles of its lock
  response.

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
     - refused translations, translations whose walk failed on the host
       (``HOST_ERROR``) and host read errors, then clean reads on the failed
       connections, whose frames must be dropped. Frames of a faulted
       connection not yet begun when its fault was taken are dropped too
   * - ``faulted``
     - half the connections marked ``FAULTED`` with a 20,000-byte WRITE in
       progress and more posted, then releases with holes and una moves.
       Only the snapshot check is reached, because the bench sets the bit
       between releases.
   * - ``stopped``
     - 44 WRITE packets of 16 connections written back behind a held
       stream, then eight connections marked ``FAULTED`` and stopped. Their
       queued frames must not leave, except the one already in the output
       queue. The register block's writes and the receive faults are
       covered at the top level by the ``top_stop_*`` rows
   * - ``reset``
     - reset in mid-traffic and a release waiting from the first cycle
   * - ``throughput``
     - 4 KiB WRITEs on four connections with 1 us host latency and 90%
       ``tready``, payload rate printed and checked against 100 Gb/s
   * - ``intake``
     - twelve bursts of eight releases of different connections offered
       back to back into an idle builder, each of which must be taken one
       per cycle, then pairs of releases of the same connection, whose
       second release waits for the first one's writeback
   * - ``backlog``
     - ``tready`` held low for 6,000 cycles while 16 connections are
       released, then drained. At least ``SLOT_COUNT`` plus
       ``PACKET_QUEUE_DEPTH`` (48) packets must be reported meanwhile, and no
       frame may leave
   * - ``stream``
     - 64 KiB WRITEs at 1 KiB MTU on eight connections, a host returning a
       beat every cycle after 30 to 60 cycles, ``tready`` always high. Frame
       rate printed, and no idle stream cycle allowed while beats of the next
       frame are queued or its packet has been summed for 4 cycles
   * - ``small``
     - 64-byte WRITEs, one message per packet, on 32 connections released
       whenever they are free, a fast host, no page walks and ``tready``
       always high. Cycles per frame printed and checked against the
       stream's limit of one frame per beat count (3 beats), with 5% slack
   * - ``ack_rate``
     - one ACK or NAK request for each of 32 connections, held until all are
       queued and then offered as fast as the driver can. Cycles per ACK
       frame printed for frames 4 to 31 and checked against the receive
       path's budget of 6
   * - ``rnr_lock``
     - ``RNR_WAIT`` set under the bench's own lock as soon as the builder's
       requester snapshot is taken, with the lookup held back, so the
       builder's lock finds it set. The packet must not be sent and must
       keep its PSN for the release after the wait
   * - ``window_race``
     - four connections, two of them sending READ_RESPONSEs, filled to one
       packet short of the window. The bench advances una under its own
       lock after the snapshot of the packet that fills the window and,
       like the ACK engine, wakes nothing, because its locked record shows
       the window one short. The report must set ``more``, so that the
       connection is released again with work left and the window open
   * - ``report_loop``
     - one connection released as a pacer would, with every check waiting
       for a page walk: 4 KiB frames every 225 cycles with walks of 340 to
       380 cycles, then 1 KiB frames every 58 cycles with walks of 25 to 65.
       Every report within 34 cycles of its release

The bench also checks every descriptor lookup (connection, sequence, take)
and every translation request (connection, key, address, length, remote
right) against the model, and at the end compares every requester and
responder record in the store with the model. The fetch model keeps up to
four lookups and the placement model up to eight checks in flight, and one
check in fifty waits 100 to 400 cycles, as a page walk does, holding the
answers behind it. Its pacer model hands over
each release's ideal departure and a random lateness three to eight cycles
after the release, and the bench checks every report's lateness against
that of its release, every ``stat_port_late`` against the cycle the frame's first
beat was taken, and counts the ``stat_retransmit`` and ``stat_ack`` pulses
against the frames.

Measured in the team simulator and in the coverage simulator on the seeds
of the test list (``make test T=tx_builder_``):

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - Releases of different connections taken back to back (``intake``)
     - 96 of 96 in the cycle they were offered, 8 in 8 cycles per burst
   * - Packets reported with the stream held off (``backlog``)
     - 64 reported and 68 releases taken (team simulator), then all 256
       frames sent
   * - Release to report with every check waiting for a page walk
       (``report_loop``)
     - at most 25 cycles at 4 KiB every 225 cycles and 21 at 1 KiB every
       58 cycles (team simulator), against 34
   * - 1 KiB frames on the stream (``stream``)
     - 18.00 cycles per frame of 18 beats (165 Gb/s of frames) in the team
       simulator and 18.57 in the coverage simulator, no idle cycle while
       the next frame was ready. The idle cycles while payload was still
       arriving were 1 and 542 in 959 frames. The 542 fall between cycles
       5,000 and 7,200, after seven page walks of 176 to 372 cycles in
       2,200 cycles. On seeds 2 to 4 the coverage simulator gave 0 to 17
       (30 to 152 with the one-packet record update)
   * - Payload rate, 4 KiB WRITEs, 1 us host latency, 90% ``tready``
       (``throughput``)
     - 147.0 to 147.6 Gb/s (55.2 to 55.4 bytes a cycle), target 100 Gb/s
   * - 64-byte frames of different connections (``small``)
     - 3.01 cycles per frame of 3 beats against the stream's 3, limit 3.15
       (3.99 to 4.01 on one store client)
   * - ACK frames of different connections (``ack_rate``)
     - 5.00 cycles per frame against 6. 7.50 with one store answer
       outstanding, 20.00 with the earlier ACK path that took one request at
       a time
   * - Payload reads in flight
     - 124, the host model's limit
   * - Frames compared byte for byte per run
     - 45 to 1,060 data frames and up to 255 ACK frames

Before the header store, with the header beats read from the banks by both
passes, 1 KiB frames took 19.75 cycles each, because the two passes then
needed every read cycle of both banks.

Timing
------

We ran ``make synth TOP=vtr_tx_builder`` on the pipelined record update.
It gives 229,878 cells, 56,788 of them registers, and 122 register-file
macros (48 of 128 x 64 and 74 of 32 x 46 bits). The worst slack by the
layout estimate is 37.2 ps at 3,000 ps, on the read engine's path from
``engine_offset_reg`` to ``engine_paddr_reg``. The header path of the
record update, from the write stage's entry index through the 16-way
selection of the header fields and the IPv4 header checksum into the output
queue, is not among the worst paths that the estimate lists. It is still
the path to watch when entries or header logic are added.

Not built
---------

- Small packets leave at one every 3.01 cycles in ``small``, where the
  stream takes 3. A packet takes three turns of the store's record pipeline
  (requester snapshot, lock and writeback), so at the stream's rate the
  builder alone fills that pipeline, and the lock loop of three cycles
  leaves no slack. The same test took 3.99 cycles per frame on one store
  client, 8.28 when the record update handled one packet at a time, and
  10.96 when each set-up stage also held one packet.
- Only the last four connections with a payload read error are kept for
  dropping their later frames. A fifth one replaces the oldest, whose
  remaining staged frames would then be sent.
- The builder does not check the descriptor (opcode, length). The
  work-queue fetch completes malformed descriptors itself.
- The unit has been synthesized on its own at full size but not placed and
  routed (see Timing).
