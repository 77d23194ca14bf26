ACK and SACK engine
===================

The ACK engine (``vtr_ack_engine``) keeps both ends of reliability for every
connection. On the receive side it applies each packet that leaves the write
fence to the responder record and asks the packet builder for ACK frames. On
the send side it applies ACK frames, timer expiries and completed reads to
the requester record, retires messages and wakes the pacer. Both records live
in the context store, and every change is a locked read-modify-write. The
engine caches nothing across locks. Inside one lock the receiver side can
apply several packets of one connection, handing the record from each to the
next.

.. list-table::
   :header-rows: 1

   * - Block
     - Module
     - Job
   * - Receiver side
     - ``vtr_ack_rx``
     - responder record pipeline, drain of passed PSNs
   * - Pending table
     - ``vtr_ack_pend``
     - out-of-order message ends and read requests
   * - Sender side
     - ``vtr_ack_tx``
     - requester record pipeline, output queues
   * - RNR waits
     - ``vtr_ack_rnr``
     - ring of waits in deadline order
   * - Timer command queue
     - ``vtr_ack_arm``
     - restarts and cancels to the timer, stale cancels dropped
   * - Request queue
     - ``vtr_ack_queue``
     - ordinary ACK requests and NAK requests to the builder

Pipeline
--------

Both sides run the same in-order pipeline over their record, so events of
different connections overlap. A hazard check keeps two events of one
connection apart, so none of our locks ever parks behind another of ours.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - intake
     - events wait for their lock, one in a register on the sender side and
       two in a queue on the receiver side. No input ready depends on the
       store's ready
   * - lock
     - the lock request is offered when no event of the same connection is
       in flight, fewer than three events are in flight and every output
       queue has room for all of them. The event then takes one of four
       slots, which hold its fields until it leaves stage B. On the receiver
       side an event can instead join the newest lock (see below)
   * - A
     - the lock response or a joined event's handed record is taken, in
       slot order, and the first update stage registers its results
   * - B
     - the new record and the outputs are registered
   * - writeback
     - the writeback is offered, and the outputs are pushed when it is
       taken. A response with a generation mismatch holds no lock, so its
       event leaves stage B with no writeback and no effect

Receiver side
-------------

Each event (a placed packet or a duplicate) is applied to the responder
record under a lock. Locks go to the store's request port and writebacks to
its writeback port, and an offered request is held until it is taken. A lock
offered while an earlier event holds its lock therefore never delays that
event's writeback. The limit of three locks in flight stays below the
store's four response credits, so an offered lock is never refused for want
of a credit.

One lock loop of the store takes six cycles (see the context store note,
"Timing of one record's lock loop"), so events of one connection share
locks. An event joins the newest lock instead of taking its own when all of
these hold:

- the newest slot has the event's connection and generation,
- that slot has not reached stage B,
- the lock's response has not come yet, or came fewer than ``JOIN_WINDOW``
  (6) cycles ago,
- a slot is free and every output queue has room, as for a lock.

A joined event enters stage A in the cycle its predecessor moves to stage B,
with the predecessor's new record, so a chain applies one event a cycle. An
event that joined in the cycle its predecessor moved takes the registered
record from stage B one cycle later. Only the last event of a chain writes
back. The others leave stage B when their record is handed on, and their
outputs are pushed then. A joined event inherits its predecessor's
generation mismatch, so a chain on a stale generation has no effect. The
join window keeps the lock short of the store's 16-cycle limit with room
for four slots in flight and for a writeback that waits behind other
clients' writebacks. A lock parked in the store takes joins until its
response, which at most fill the slots. An ACK request pushed inside a chain
reaches the builder before the chain writes back, and the builder's lock
parks until then, so the ACK covers every packet of the chain.

Every event of a connection that cannot join waits at the intake until no
slot of the connection is left, and its lock is then issued. A record
written back with ``ACK_QUEUED`` set is wanted by the builder, so the next
lock of that connection waits one cycle. A builder lock parked on the record
is woken by the writeback and wins the store's next turn, and a burst of one
connection cannot keep it out.

- The packet's own bit is set at ``PSN - PLACED_PSN`` in the message-end and
  read-request bitmaps. A SEND or READ_RESPONSE last packet sets message-end,
  a READ_REQUEST sets read-request, and the last packet of a READ_RESPONSE
  sets both.
- The placed PSN and bitmap are replaced by the packet's snapshot. The
  bitmaps shift right by the advance, and the bits shifted out go to the
  drain queue with the old placed PSN, receive sequence and read count.
- ``RECV_SEQ`` and ``READ_DONE`` advance by the number of SEND and
  READ_RESPONSE ends passed, ``ECN_SEEN`` takes the packet's CE mark.
- An ACK is wanted for ACK_REQ, a gap change, the placed bitmap turning zero
  or non-zero, a duplicate, or the ``ACK_COALESCE``-th packet since the last
  request. Every event that wants an ACK, a duplicate included, restarts the
  ``COALESCE`` count (``ack_engine_coalesce_dup``). A request is queued only
  when ``ACK_QUEUED`` is clear, and the bit is then set. The builder clears
  it when it builds the ACK.

The drain walks the passed bits in PSN order, one a cycle. A SEND end sends
``rdesc_consume`` with the receive sequence and the message length. A
READ_REQUEST sends ``rwork_activate`` with its responder slot. A
READ_RESPONSE end whose read sequence matches the expected one is passed to
the send side as a completed read, and a mismatch raises ``REMOTE_INVALID``
on the receive fault port.

Consumes, activations and read sequence mismatches leave the drain through
one two-entry register slice (``vtr_skid``), so they keep drain order among
themselves, and the pick, the pending lookup and the receive sequence sum
end at the slice instead of in the work-queue fetch. A host write error is
offered only while the slice is empty, and the drain pushes nothing into the
slice while one waits. A receive fault therefore never overtakes a consume
or activation drained before it, and is never starved by a busy drain.

A packet whose own bit stays above the placed PSN keeps its length, slot or
read sequence in the pending table (``PEND_DEPTH`` entries in flops, matched
on connection, generation and PSN) until the drain reaches it. These are
exactly the SEND and READ_RESPONSE last packets and the READ_REQUESTs whose
PSN is at or above their own snapshot PSN, which means the packets that were
admitted above the expected PSN. A host write error is not applied and
raises ``HOST_ERROR`` on the receive fault port.

Admission reserves an entry for each such packet when it commits it, by
pulsing ``pend_reserve`` in a cycle where ``pend_free`` is high. When
``pend_free`` is low it must drop the packet, which the sender recovers by
retransmission. The reservation is spent when the packet leaves the fence,
whether it is applied, refused for a stale generation or carries a write
error. Because ``pend_free`` counts held and reserved entries together, a
reserved packet always finds room and the fence exit never waits for the
table. A packet admitted at the expected PSN never needs an entry, so the
packet that fills a hole is never refused for lack of one, and the table
always drains. A packet that needs an entry and arrives with no
reservation outstanding is still taken while the table has room, and
otherwise waits at the fence exit.

Entries of a connection that is destroyed, re-created or moved to error
are never reached by the drain, so the connection command frees them (see
`Connection commands`_).

Every applied READ_RESPONSE packet restarts the connection's retransmission
timer. The restart goes through a four-entry queue to the send side, which
puts it on ``m_arm`` (no cancel, no backoff reset) between two events and
ahead of any waiting event. The restart therefore always precedes the
cancel that the completion of the same read may send, because the read's
completion reaches the sender side only after the restart was queued.

Sender side
-----------

Each event locks the requester record through the same pipeline. The
sources, highest first, are completed reads, ended RNR waits, timer
expiries and ACK frames. A completed read that first appears in the cycle
an expiry or ACK frame is taken goes first in the next cycle instead. Its
valid is decoded from the receive drain's head, too late in the cycle to
gate ``s_expiry_ready`` and ``s_ack_in_ready``. An expiry waits until the pipeline is empty, takes
a configuration snapshot alone for the generation, and is dropped unless
the connection is ``READY``. Expiries are rare, so this costs no rate. Every
output queue keeps room for each event in flight, so nothing waits outside
the store under a lock. Read response restarts go to the timer only while
no event waits at the intake, and only into room not kept for events.

ACK frames with ``U < C <= N`` move una to ``C`` and shift the message-start,
hole and retransmitted bitmaps. A frame with ``C`` outside ``[U, N]`` is
stale and dropped. It was already counted in ``RX_ACKS`` by the parser and
has no count of its own. ``UNA_MSG_SEQ`` stays the sequence of the message that
holds una: it advances by the start bits at positions 1 to the advance, and
when una reaches the next PSN it becomes ``TX_MSG_SEQ`` less one while a
message is in progress.

- Selectively acknowledged PSNs lose their hole bit. ``HIGH_SACK`` keeps the
  highest one, and ``HIGH_VALID`` is set while a SACK of the current window
  has named it and una has not passed it. Create leaves the bit clear. The
  stored value alone is never trusted, because after a pass of the 24-bit
  PSN space an old value can lie in ``[U, N)`` again.
- A PSN ``p`` becomes a hole when it is not acknowledged in this frame, not
  retransmitted, and ``p + 3`` is at or below the highest SACK. A new hole
  wakes the pacer with HOLE, and an advance out of a closed window wakes it
  with WINDOW.
- An advance clears the retry count and restarts the timer with backoff
  reset, or cancels it when nothing is outstanding and no read waits.
- An RNR NAK sets ``RNR_WAIT``, cancels the timer and starts a wait of
  ``RNR_DELAY`` ticks. Waits end in order, so one ring of deadlines serves
  every connection. The NAK itself marks every PSN from the refused one up
  that its SACK bitmap does not name as a hole, with its retransmitted bit
  cleared. The builder sends nothing during the wait, and every frame that
  arrives in it clears the marks of the PSNs it selectively acknowledges,
  so at the end exactly the PSNs that are still unacknowledged are sent
  again. The end only clears ``RNR_WAIT``, rearms the timer and gives the
  pacer an RNR wake-up.
- An access or invalid NAK raises a fault with the status and the sequence
  of the message holding the refused PSN, after its cumulative PSN has
  been applied.
- ECN_ECHO on a valid frame sends the connection to congestion control.

Timer commands of the sender side and the read response restarts share a
four-entry queue to ``m_arm``. The builder arms the timer itself when it
sends a packet with nothing outstanding, through its own path to the timer,
so a cancel that we queued when una reached the next PSN could reach the
timer after the builder's arm for the next packet and leave that packet
without a timer. The queue therefore watches the builder's arms as the
timer takes them (``builder_arm``). A cancel from an advance or a completed
read that is still queued when the builder's arm of its connection is taken
becomes a restart with backoff reset. The builder's arm always follows our
writeback in the record's lock order, so such a cancel is older than the
arm. An RNR cancel is never changed, because the builder sends nothing
during the wait.

An expiry with nothing outstanding and no RNR wait sends a cancel with
reset-backoff, which returns the RTO and the retry count that the timer
raised at the expiry to their programmed values. Such an expiry follows a
builder arm that reached the timer after the cancel sent by the ACK of its
own packet. The merge in front of the timer is round-robin, so this needs
the timer to refuse arms for about a round trip, and it then costs one
expiry and nothing else (``ack_engine_late_arm``).

An expiry with work outstanding clears the retransmitted bitmap, counts a
retry in the record, wakes the pacer with TIMEOUT and rearms the timer. It
marks as holes una and every outstanding PSN above ``HIGH_SACK``, or every
outstanding PSN when ``HIGH_VALID`` is clear. No SACK has named a
PSN above ``HIGH_SACK``, so none of them can be acknowledged already. The
PSNs below it that are still missing become holes again at the next ACK
frame, because their retransmitted bits are now clear. With
``retry_exceeded`` the expiry raises ``RETRY_EXCEEDED`` for the message
holding una instead.

An expiry with ``s_expiry_probe`` set is the timer's tail-loss probe. It
goes through the same snapshot and lock, but it counts no retry, keeps the
retransmitted bitmap, sends no timer command (the timer has already linked
the arming again for the rest of its RTO) and is not counted in
``stat_timeout``. When work is outstanding and there is no RNR wait, it
marks the top bit of the expiry's tail mask, which is ``N - 1`` unless
``HIGH_SACK`` is valid and equal to ``N - 1``, and only if that bit is neither a hole nor
retransmitted already. While ``HIGH_SACK`` is valid and above una, the probe
marks una under the same condition, because the SACK rule leaves the two
PSNs just below ``HIGH_SACK`` alone and no later packet may come to move it.
A new mark wakes the pacer with HOLE. The builder
then resends ``N - 1`` with ACK_REQ, so the peer's ACK either closes a lost
last packet or names ``N - 1`` in its SACK and lets the SACK rule mark the
holes below it. Without the probe such a loss at the end of a connection's
traffic waits for the full RTO (16 us in ``top_recovery_tail``).

The unit test ``ack_engine_probe`` sends twelve one-packet messages and
checks that a probe resends exactly the last one when the peer lacks it,
una when a SACK names the last one, and nothing when it was already resent
after an expiry or when nothing is outstanding, and that it sends no timer
command and no timeout pulse. The random sender test (``ack_engine_tx``) also sends a
probe to a connection that has been idle for 20 steps with packets
outstanding, half of the time. ``ack_engine_probe_first`` probes a lone
lost packet with ``HIGH_SACK`` at its PSN, and a window of eight packets
whose top PSN holds a stale ``HIGH_SACK`` value. The probe must resend the
last packet in both, and an ACK without SACK must mark no hole.

The marks above ``HIGH_SACK`` are needed for a run of dropped packets at
the end of the window. No later packet reaches the receiver to be
selectively acknowledged above them, so the SACK rule never marks them,
and marking una alone brings them back at one packet per timeout. Traces
of the READ flood showed that pattern after admission had dropped
READ_REQUEST and READ_RESPONSE packets as ``NO_RANGE`` while the pending
table was full. The two PSNs just below ``HIGH_SACK`` are marked by a later
SACK, at una by a probe, or at una by an expiry. At the end of a stream each
costs a quarter of the RTO while the probe is armed, and a full RTO once
the connection has timed out.

The unit test ``ack_engine_tail_drop`` fills the pending table with
READ_REQUESTs above a hole, checks that admission would drop the next seven
and that the entries are free once the hole fills, and then drops eight of
twelve packets on the sender side, once with nothing selectively
acknowledged and once with one packet of the dropped run acknowledged. Each
case must recover with one expiry. Before the marks above ``HIGH_SACK`` it
took eight and six.

A completed read advances ``READ_DONE``, clears the retry count and arms
the timer with backoff reset, as an advance does. It cancels the timer when
nothing is outstanding and no other read waits. A READ whose response
arrives after an expiry therefore leaves neither a retry nor a doubled RTO
behind.

A fault goes to the work-queue fetch on ``m_fault``, which completes the
named descriptor with the status and flushes the rest, and the same
connection, generation and status go to the register block on ``m_error``,
which sets the state to ``ERROR`` and raises the event. The fault also sets
``FAULTED`` in the requester record. Every later event of that generation
writes the record back unchanged and acts on nothing, so no hole is marked,
no message retires, no timer is armed and no second fault is raised.
Receive faults (host write errors and read sequence mismatches) are
reported on ``m_error`` in the same way.

Retirement is counted in transmit sequences and shared with the work-queue
fetch. The requester record keeps the end of the acknowledged messages in
its ``RETIRE_SEQ`` field, and every event moves it to ``UNA_MSG_SEQ``,
whether or not a READ waits. An event that moves it, or that completes a
read, sends one ``sdesc_retire`` request with the first newly acknowledged
sequence, their count and the number of READs completed by the event (0 or
1). A completed read alone sends a count of 0 and one read.

The work-queue fetch keeps, per connection, the acknowledged limit and a
credit of completed READs. It retires in sequence order up to the limit,
retires a READ only against one credit, which it spends, and skips
read-response sequences, which have no descriptor. Reads complete in
posting order, so the credit always belongs to the oldest waiting READ. A
message therefore retires once the cumulative ACK covers it and every READ
ahead of it has its response. A READ that waits holds back only the later
messages of its own connection.

Messages acknowledged by SACK
-----------------------------

The specification frees a responder item once one frame selectively
acknowledges every packet of its READ_RESPONSE (see :doc:`../interface`,
"Send side"). The work-queue fetch frees items on ``sdesc_retire``, at the
cumulative PSN, so the sender side also names, after every applied ACK or
NAK frame with a SACK bit in ``[U, N)``, the messages that the frame
acknowledges wholly, on ``m_rsack_*``:

- ``m_rsack_seq`` is the ``UNA_MSG_SEQ`` that the frame wrote back, the
  sequence of the message holding una.
- Bit ``k`` of ``m_rsack_map`` is set when the message of sequence
  ``m_rsack_seq + k`` has sent its last packet and the frame names every
  one of its PSNs. Bit 0 is never set, because no frame names una.
- A request is sent only when the map is not zero. Later frames name the
  same message again until the cumulative PSN passes it.

The fetch is to free the item of each named READ_RESPONSE and to ignore the
other sequences, and a sequence whose item is already free. It does not take
the port yet, so the top level leaves it open with its ready tied high, and
``top_read_slot_deadlock`` still fails (see :doc:`../known_issues`).

``vtr_ack_rsack`` computes the map from what the writeback stage holds: the
message-start bitmap shifted to the new una, the frame's SACK bits in ``[U,
N)`` and ``CUR_VALID``. Its first stage scans down from ``N - 1`` and marks
every position whose message has a PSN that the frame does not name or has
not sent its last packet, and counts the message starts below each position
(the message ordinals). Its second stage compresses the starts of the whole
messages into the ordinal map, and a four-entry queue holds the requests.
The sender side keeps room in the two stages and the queue for every event
in flight, as for its other queues, so a frame is never lost. The unit bench
checks that every named message has sent its last packet and that the peer
holds every packet of it, that the random sender test names some, and, in
``ack_engine_tail_drop`` and ``ack_engine_probe``, that a one-packet message
named by SACK above a hole is named and a message not yet received is not.
The module has not been synthesized: its scan and its 64-input ordinal
count are the longest paths of the sender side.

Connection commands
-------------------

The register block sends the engine's operation of ``CONN_CREATE``,
``CONN_DESTROY`` and the move to error of ``CONN_MODIFY`` on ``s_cmd_*``.
All three do the same here, because the register block rewrites both
records itself at create and the builder drops ACK requests of a stale
generation or of a connection that is not ``READY``.

- New events of both sides wait from the cycle after the command is taken.
  A completed read is still taken into the sender side's intake, so the
  receiver drain, which waits for it, can move.
- Neither side issues or joins a lock while the command runs. A lock
  already offered to the store stays offered until it is taken. The command
  waits until neither side offers or holds one, that is until every event
  in a slot has left stage B, so no lock is taken in the cycle of the clear.
  It does not wait for an event at the intake, nor for the drain. Both can
  wait for room that the work-queue fetch frees, and the work-queue fetch
  can wait for admission, which waits for our intake, so waiting for them
  could deadlock.
- In one cycle the pending entries, the RNR waits and the queued NAKs of the
  connection are cleared. A NAK already offered to the builder at the head
  of the queue stays, so the handshake holds.
- Drain entries of the connection are discarded whole, with no completion,
  while the command runs and, after it, among the entries that were queued
  when the pending entries were cleared.
- On the sender side an event of the connection that is still at the
  intake is voided in the cycle of the clear, together with a completed
  read taken in that cycle: it still locks the record, because its lock may
  already be offered, but writes it back unchanged and acts on nothing, so
  it leaves no RNR wait, timer command, wake-up or retirement.
- On the receiver side the intake entries of the connection are removed in
  the cycle of the clear, and each gives back its table reservation as if it
  had left. No intake entry can arrive or leave in that cycle, because the
  command holds the intake. A packet of the connection that still waits at
  the fence exit when the command starts is taken after it and can leave a
  pending entry, which the next command on the index clears (see `Not
  built`_).
- ``m_cmd_done`` pulses in the next cycle.

With no traffic a command takes three cycles from acceptance to done. An
event holding a lock adds at most the rest of its pass through the
pipeline. Cleared RNR waits and NAKs
leave empty slots that the heads of the ring skip, one a cycle.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Kind
   * - Pending table
     - ``PEND_DEPTH`` (32) x 74 bits
     - flops
   * - Timer command queue
     - 4 x (``W`` + 4) bits
     - ``vtr_ack_arm`` in flops
   * - Receiver intake
     - 2 x 178 bits
     - flops
   * - Drain queue
     - 8 x 221 bits
     - ``vtr_fifo`` in flops
   * - Drain output slice
     - 2 x (``W`` + 58) bits
     - ``vtr_skid``
   * - Event slots
     - 4 per side, about 180 bits on the receiver side and 150 on the
       sender side
     - flops
   * - ACK request queue
     - 32 x 20 bits
     - ``vtr_fifo``
   * - NAK ring
     - 8 x 52 bits
     - flops, compared on arrival, cleared by connection
   * - RNR waits
     - 16 x 65 bits
     - ring in flops, cleared by connection
   * - Output queues
     - 4 entries each
     - ``vtr_fifo`` in flops
   * - SACK message stages
     - 2 stages of 229 and 484 bits
     - flops

Ports
-----

``W`` is ``$clog2(CONN_COUNT)``. Every stream is valid/ready.

.. list-table::
   :header-rows: 1

   * - Port group
     - Direction
     - Fields
     - Meaning
   * - ``cfg_ack_coalesce``, ``cfg_rnr_delay``, ``tick_now``
     - in
     - 7, 20, ``TICK_W``
     - global registers and the timer's tick count
   * - ``s_cmd_*``, ``m_cmd_done``
     - in, out
     - conn
     - create, destroy or move to error of a connection, and its done pulse
   * - ``pend_free``, ``pend_reserve``
     - out, in
     -
     - a pending entry is free, and admission takes one (a one-cycle pulse)
   * - ``s_placed_*``
     - in
     - conn, gen, psn, opcode, flags, msg_id, msg_len, ecn_ce, rslot 10,
       snapshot_psn, snapshot_map, gap_changed, write_error
     - packets leaving the write fence
   * - ``s_dup_*``
     - in
     - conn, gen
     - duplicates
   * - ``s_nak_*``
     - in
     - conn, gen, psn, syndrome
     - refusals from admission
   * - ``m_rctx_req_*``, ``s_rctx_rsp_*``
     - out, in
     - as the context store
     - responder record client
   * - ``m_qctx_req_*``, ``s_qctx_rsp_*``
     - out, in
     - as the context store
     - requester and configuration client
   * - ``m_ackreq_*``
     - out
     - conn, gen, syndrome, nak_psn
     - ACK and NAK requests to the builder
   * - ``m_rdesc_consume_*``
     - out
     - conn, gen, seq 16, byte_count 32
     - a receive descriptor completed
   * - ``m_rwork_activate_*``
     - out
     - conn, gen, rslot 10
     - read response work made visible
   * - ``m_rfault_*``
     - out
     - conn, gen, status
     - host write error, read sequence mismatch
   * - ``s_ack_in_*``
     - in
     - conn, gen, psn, syndrome, flags, nak_psn, sack_base, sack_map
     - ACK frames from the parser
   * - ``s_expiry_*``
     - in
     - conn, retry_exceeded, probe
     - timer expiries and tail-loss probes
   * - ``m_wake_*``
     - out
     - conn, cause
     - HOLE, WINDOW, TIMEOUT, RNR
   * - ``m_ecn_*``
     - out
     - conn
     - ECN echoes to congestion control
   * - ``builder_arm``, ``builder_arm_conn``
     - in
     - conn
     - the builder's own arm, in the cycle the timer's merge takes it
   * - ``m_arm_*``
     - out
     - conn, cancel, reset_backoff
     - timer restart and cancel. An offered cancel can fall to a restart
       while it waits (see `Sender side`_)
   * - ``m_sdesc_retire_*``
     - out
     - conn, gen, seq 16, count 16, reads 16
     - messages newly acknowledged in sequence order, and READs completed
   * - ``m_rsack_*``
     - out
     - conn, gen, seq 16, map 64
     - messages that one frame acknowledges wholly by SACK
   * - ``m_fault_*``
     - out
     - conn, gen, seq 16, status
     - connection error with the message that takes it
   * - ``m_error_*``
     - out
     - conn, gen, status
     - every fault of either side, to the register block
   * - ``nak_merged``
     - out
     -
     - statistics pulse
   * - ``stat_nak_rnr``, ``stat_nak_access``, ``stat_nak_invalid``
     - out
     -
     - an ACK frame with that NAK syndrome taken (``NAK_RX_*``)
   * - ``stat_ecn_echo``
     - out
     -
     - an ACK frame with ECN_ECHO taken (``ECN_ECHO_RX``)
   * - ``stat_timeout``
     - out
     -
     - a timer expiry taken, probes excluded (``TIMEOUTS``)
   * - ``stat_retry_exceeded``
     - out
     -
     - a connection moved to error by the retry limit (``RETRY_EXCEEDED``)
   * - ``stat_holes_marked``
     - out
     - 7
     - PSNs newly marked for retransmission by one event, zero otherwise

Rates
-----

``make test T=ack_engine_rate`` offers back-to-back events with every output
ready and the bench's ACK builder sharing the store, at an ``ACK_COALESCE``
of 4 (``+coalesce=N`` changes it). The loaded runs add a client that locks
and writes back a requester record and reads a configuration, back to back,
on connections the events do not use. It measured, the same in both
simulators:

.. list-table::
   :header-rows: 1

   * - Side
     - Events
     - Store
     - Cycles per event, four connections in turn
     - Cycles per event, one connection
   * - receiver
     - in-order 64-byte WRITE packets
     - shared with the builder
     - 3.50
     - 2.58
   * - receiver
     - in-order 64-byte SEND packets
     - shared with the builder
     -
     - 2.58
   * - receiver
     - in-order 64-byte WRITE packets
     - loaded
     - 3.88
     - 2.46
   * - receiver
     - in-order 64-byte SEND packets
     - loaded
     -
     - 2.50
   * - sender
     - ACK frames, each moving una by one
     - shared with the builder
     - 2.00
     - 5.92

The requirement is one packet every six cycles. The receiver side keeps half
of that on one connection (3 cycles), so the builder and the other clients
keep their turns at the store, and the test fails above 3 cycles on one
connection with the builder alone and above 6 in every other receiver run.
It also fails when the builder built fewer than one ACK per 32 packets of a
run, half the sender's window, which catches a chain that keeps the
builder's lock out. On one connection a chain applies one event a cycle, and
each ACK-queued writeback costs the builder's turn and a lock that parks
behind it. On the sender side one connection still takes one event per lock
loop, six cycles by construction.

Rules for verifiers
-------------------

- The ``sdesc_retire`` requests of a connection name consecutive ranges of
  sequences, each only after an ACK with ``C`` past the last PSN of every
  message in it was applied. Their ``reads`` add up to exactly the READs
  completed, each named after its response's last packet was applied, and
  no request has both count and reads zero.
- A hole is marked only at least three PSNs below the highest SACK, by an
  expiry at una and above the highest SACK, by a probe at ``N - 1`` when it
  is above the highest SACK and at una when the highest SACK is above it
  (either only when not yet retransmitted), or from the refused
  PSN by an RNR NAK, and never for a PSN that the same frame selectively
  acknowledges. A probe changes nothing else in the record and sends no
  timer command.
  An expiry never marks a PSN that a SACK has named.
- At most one ordinary request per connection is queued. A NAK arriving while
  one for the same connection is queued is dropped.
- A request offered on ``m_ackreq_*`` stays, with the same fields, until it
  is taken. NAKs go ahead of ordinary requests, except that an ordinary
  request already offered is taken first (``ack_engine_ackreq_hold``).
- Receive completions come in receive sequence order and read activations in
  PSN order. A receive fault is never taken while a completion or activation
  that the drain passed before it waits to be taken.
- Both locks are written back within 16 cycles of their response.
- The receiver side holds at most one responder lock per connection, and
  writes it back exactly once however many events joined it. A record handed
  to a joined event is never written back. The next lock of a connection
  whose record was written back with ``ACK_QUEUED`` set is not issued in the
  following cycle.
- ``pend_reserve`` is asserted only while ``pend_free`` is high. While every
  packet that needs a pending entry was reserved, ``s_placed_ready`` never
  waits for the table.
- Each applied READ_RESPONSE packet gives one ``m_arm`` with neither cancel
  nor reset-backoff. Each completed read and each advance of una gives one
  ``m_arm`` with reset-backoff.
- A cancel from an advance or a completed read never reaches ``m_arm``
  after a ``builder_arm`` of the same connection that came after the
  cancel's writeback. It leaves as a restart with reset-backoff instead.
- Every handshake on ``m_fault`` or ``m_rfault`` is followed by exactly one
  ``m_error`` with the same connection, generation and status. After a
  fault, the sender side raises no other output for that generation.
- NAK requests, like every other input, are refused until ``init_done``.
- The statistics pulses are registered, one cycle after the input or
  writeback that causes them.
- ``m_cmd_done`` follows every accepted command exactly once. At done the
  engine holds no pending entry, RNR wait, queued NAK or receiver intake
  entry of the connection, apart from a NAK offered at the head of the
  queue. A sender-side event of the connection that is at the intake at the
  clear changes no record and pushes no output.

Not built
---------

- The table holds ``PEND_DEPTH`` (32) out-of-order message ends and read
  requests for all connections together. Past that, admission drops such
  packets and they are recovered by retransmission, which costs goodput when
  many lossy connections hold entries for a whole RTO. An admission that does
  not reserve brings back the old stall, which can hang the fence exit when
  the packet that fills the hole is behind the stalled one.
- An expiry that was already in the timer's output queue when the engine
  restarted the timer is acted on, which resends una once more.
- A placed packet of a connection that waits at the fence exit, outside the
  engine, when a destroy or a move to error of that connection starts is
  applied after the command and can leave a pending entry. The entry holds
  one of the ``PEND_DEPTH`` shared entries until the next command on the
  index clears it, so a connection destroyed and never created again keeps
  it. Dropping such packets needs the command's generation on ``s_cmd_*``,
  which the register block has but does not send.
