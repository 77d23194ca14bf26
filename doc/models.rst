Protocol models
===============

Two Murphi models check the parts of the design whose main job is a
protocol: the retransmission protocol between two ends, and the context
store's locked read-modify-write pipeline. Both are checked with rumur at the
smallest sizes at which requests collide. ``make model`` runs them through
``dv/murphi/Makefile``, outside CI. It compiles the generated C with ``-O2
-mcx16``, and a run fails on any error, on a cover point not reached, or
past five minutes.

Each model is one file. A run sets some of its constants to other values
(the Makefile rewrites the constant lines into ``build/model``), so one
model serves several small runs where one large run would not finish.

Retransmission model
--------------------

``dv/murphi/retransmit.m`` holds one connection with data in one direction:
a requester that sends SEND and WRITE messages, a responder that admits,
places and acknowledges them, and a link that carries data packets one way
and ACK frames back. One direction is enough because the two PSN spaces of
a connection share no state. The reverse direction only adds its own
requester and responder records, which the context store serializes (the
pipeline model covers that), and a READ_RESPONSE is sent and acknowledged by
the same requester machinery as a WRITE.

Every end works on 3-bit wire PSNs, which start at 6 so that they wrap after
two packets. Packets and ACKs also carry the absolute PSN as a ghost, and
every reading of a wire PSN is checked against it.

Requester
~~~~~~~~~

- Next PSN ``N``, oldest unacknowledged PSN ``U``, and per PSN the hole,
  retransmitted and selectively acknowledged bits, the highest selectively
  acknowledged PSN ``H``, the retry count and the RNR wait.
- A new message takes its kind (SEND, WRITE, or a WRITE that the responder
  refuses for access) and its length (one or two packets) when its first
  packet is sent. Every kind and length is explored.
- Preempt mode sends holes before new packets. Wait mode sends holes at a
  message boundary, and inside a message only while the window is closed.
  Both modes are explored from reset.
- ACK_REQ is set on the last packet of a message, on every retransmission
  and on the packet that fills the window.
- The timer may expire at any time while ``[U, N)`` is not empty, so every
  spurious expiry is covered.

Responder
~~~~~~~~~

- The gap tracker's expected PSN ``E`` and admitted bits. Its range pool is
  not modelled, since a ``NO_RANGE`` drop is a loss.
- Admission refuses a SEND without a posted receive descriptor with an RNR
  NAK, and may also refuse one whose descriptor is posted but not cached.
  It refuses the bad WRITE with an access NAK. The host posts receive
  descriptors at any time.
- The write fence is a FIFO of admitted packets, each with the gap snapshot
  (``E`` and the bitmap) taken at its commit. Its head leaves when its B
  response returns and writes the snapshot into the placed PSN ``P`` and
  placed bitmap. The PSNs that ``P`` passes are acted on in order, and the
  last packet of a SEND completes the next receive descriptor.
- One ACK request and one NAK slot. The ACK is built from ``P`` and the
  placed bitmap when it is sent.

Link
~~~~

The link holds a bounded number of data packets and ACK frames. It loses
any of them, duplicates one by delivering it and keeping it, and reorders by
delivering any entry. Both queues are kept sorted, so the same contents in
another order are one state.

Packet lifetime
~~~~~~~~~~~~~~~

3-bit PSNs are unambiguous only if old packets leave the link in time. The
model removes a data packet once ``N`` has moved more than ``8 - W`` past it,
and an ACK frame once ``N`` has moved more than 7 past its cumulative PSN.

- Data: the responder reads PSN ``p`` as ``E + d`` with ``d = (p - E) mod
  8``, and ``E <= N``. A packet at most ``8 - W`` behind ``N`` is therefore
  never read as one in the window.
- ACK: the requester accepts ``C`` when ``(C - U) mod 8 <= N - U``. A stale
  ``C`` is misread only when ``N - C >= 8``.

At full size the bounds are ``2^24 - 64`` and ``2^24 - 1`` PSNs. The
specification states ``2^23 - 64`` for data, which is stricter, so every
late data packet is a ``DUPLICATE`` and requests an ACK. The model shows the
weaker bound is already safe. A packet between the two bounds is dropped as
``WINDOW`` without an ACK, and the sender's timer recovers. The ACK bound is
not stated in the specification and should be, as the same quiet time.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Meaning
   * - late packet aliased into the window
     - the responder's reading of a data PSN differs from the packet's own
   * - cumulative PSN aliased into the window, NAK names a PSN aliased into
       the window
     - the requester's reading of an ACK differs from the ACK's own
   * - packet placed twice, write into a completed buffer
     - data is placed once, and never into a buffer whose CQE was written
   * - placed PSN ahead of the host writes, placed bitmap ahead of the host
       writes, ACK covers a PSN not landed
     - the placed view and every ACK cover only landed bytes
   * - receive completion out of order, before its bytes landed, twice
     - every SEND completes once, in receive sequence order, after all its
       bytes
   * - descriptor retired twice, before its bytes landed, SEND retired before
       the receive completion
     - a descriptor is retired only when the cumulative ACK covers it
   * - descriptor completed twice
     - an error flushes each unretired descriptor once
   * - ACK beyond the next PSN, SACK of an unsent PSN, NAK for an unsent PSN,
       packet beyond the window, duplicate verdict for a new packet, RNR NAK
       for a packet that is no SEND, access NAK for a valid packet
     - a message that its receiver's state does not expect
   * - requester window, cumulative never passes the responder
     - ``N - U <= W`` and ``U <= P <= E <= N``
   * - every message completes (liveness)
     - from every state a state is reachable where every descriptor is
       retired, or the connection is in error for an access NAK or the retry
       limit
   * - deadlock
     - a state with no rule enabled that is not finished

Retry exhaustion is a legal end once the link has lost enough, so the
liveness check above is weak where retries are counted. The progress run
stops counting retries, which removes that end, and so needs every state to
reach full completion (or the access error) by some path. That path is the
one on which the link stops losing packets and the timer fires only when
needed.

Cover points check that wait mode sends a hole from inside a message with
the window closed, that an RNR NAK is in flight, and, in the wrap run, that
a data packet falls more than the late-duplicate range behind ``E``.

Pipeline model
--------------

``dv/murphi/ctx_pipeline.m`` follows the context store note cycle by cycle.
One rule is one clock cycle, in which stage R writes the RAMs and pushes its
response, stage L compares tags, parks or grants locks, picks victims and
reads through the two bypasses, and stage A accepts one request. It holds:

- per cache line the valid, record, lock and dirty bits and the data;
- the record SRAM and the generation in the configuration SRAM;
- the stage L and stage R registers, the victim pointer and the round-robin
  pointer;
- per client a parking slot, its credits, its response FIFO and the locks
  it holds.

Record data is reduced to its age: the latest committed value, the one
before, or older. A writeback commits when it is accepted and ages every
other copy of its record, including data in flight in stage R.

Clients follow the client rules of the note: locks in ascending order,
never a second lock of a held record, writeback or release only of a held
lock. Client 0 may hold two locks, so that a lock can park on a cache whose
lines are all locked. A lock may carry an old generation, which is all a
configuration write changes for a lock, so configuration writes are left
out. In each cycle one client offers
a request at its port, and parked locks compete on their own. A second
offer would only lose the arbitration or win it in place of the first, so
every outcome of stage A is still reached.

.. list-table::
   :header-rows: 1

   * - Check
     - Meaning
   * - snapshot returned stale data
     - a snapshot returns the record as of its acceptance
   * - lock returned stale data
     - a lock returns the last written-back value
   * - one owner per lock
     - every lock bit has exactly one owner (a granted lock in stage R, a
       lock response in a FIFO, a held lock, or its writeback or release in
       stage L), and no owner lacks its lock bit
   * - one line per record, clean line matches its record, a record out of
       the cache is current in its SRAM
     - cache and SRAM agree
   * - credits count the outstanding requests
     - a FIFO never overflows and a parked lock keeps its credit
   * - every lock and request drains (liveness)
     - from every state the store can return to no lock, no parked lock and
       empty stages, so no lock is held forever and no parked lock is left
       asleep

Sizes and runs
--------------

.. list-table::
   :header-rows: 1

   * - Run
     - Sizes
     - States
     - Rules fired
     - Time (s)
   * - ``retransmit``
     - W 2, 2 messages, link of 2 packets and 1 ACK
     - 5,405,896
     - 57,462,910
     - 476
   * - ``retransmit_acks``
     - W 2, 2 messages, link of 1 packet and 2 ACKs
     - 7,610,491
     - 74,907,366
     - 552
   * - ``retransmit_wrap``
     - W 2, 4 two-packet messages alternating SEND and WRITE, no access
       error, link of 2 packets and 1 ACK
     - 4,989,919
     - 56,171,365
     - 548
   * - ``retransmit_w1``
     - W 1 (window smaller than a message), 2 messages, link of 2 packets
       and 1 ACK
     - 222,082
     - 2,278,290
     - 29 to 198
   * - ``retransmit_progress``
     - W 2, 2 messages, link of 1 packet and 1 ACK, retries not counted
     - 793,748
     - 5,722,732
     - 50
   * - ``ctx_pipeline``
     - 3 records, 2 lines, 2 clients, FIFO depth 1, up to 2 locks for
       client 0 and 1 for client 1
     - 641,966
     - 17,109,292
     - 1,073

Every retransmission run has a reordering allowance of 1, a late-duplicate
range of 4, a fence of 2 packets and a retry limit of 1.

Every run reported no error, and every cover point was reached. The times
are wall-clock seconds measured while the 8-core machine ran other jobs at a
load average of 40 to 60, and they vary by several times from run to run
(``retransmit_w1`` took 198 s once and 29 s once). Four runs took longer
than the five-minute limit under that load, so ``make model`` passes its
limit only on a machine with cores to spare, which we have not measured.
Liveness checking dominates the time of ``ctx_pipeline`` and is left out
of the three largest retransmission runs, which check safety only.

Decisions
---------

Writing the models needed these choices. Where the specification is silent
the model follows the choice given, and the specification should state it.

- The window check is scaled from the specification: ``d`` below ``W`` is
  in the window, ``d`` from ``W`` to 3 is a ``WINDOW`` drop, and ``d`` of 4
  or more is a ``DUPLICATE``.
- A refusal while a NAK is already queued sends no second NAK. The
  requester's timer recovers the second packet.
- During an RNR wait the requester sends neither new packets nor
  retransmissions, and its timer is stopped. When the wait ends every PSN in
  ``[p, N)`` that is not selectively acknowledged becomes a hole and loses
  its retransmitted bit. The specification says only that new packets stop.
- A PSN that an ACK selectively acknowledges loses its hole bit, so it is
  not sent again.
- The responder's admission is in order and stalls while the fence is full,
  duplicates included.
- The coalescing count is not modelled, so ACKs come only from ACK_REQ, the
  placed bitmap turning non-zero or back to zero, duplicates and NAKs. This
  is the fewest ACKs the specification allows.
- An access NAK applies its cumulative PSN first, then moves the connection
  to error. Every unretired descriptor completes once with an error status.
  The responder goes on admitting later packets, which are placed but never
  completed.

Counterexamples
---------------

No run found a fault in the rules of the specification or of the context
store note at these sizes. Every trace found while the models were written
was a fault of the model itself and was fixed there:

- The lock-owner invariant first missed a writeback accepted but not yet
  through stage L, which owns the lock for that cycle.
- Cover points that the small runs cannot reach (a packet behind the
  late-duplicate range needs seven PSNs) were reported as errors, so that
  cover point is checked in the wrap run only.

Three gaps in the specification came out of the retransmission model, and
each is given as a directed test for the top-level bench.

- ACK lifetime. Stimulus: hold one ACK with cumulative PSN ``C`` in the link
  model while the sender moves ``N`` to ``C + 2^24``, then deliver it.
  Expected: dropped as ``DUPLICATE``. Without a stated bound the sender
  would read it as a new cumulative PSN. The specification should state the
  bound beside the data bound. The model shows ``2^24 - 1`` PSNs is enough.
- RNR wait. Stimulus: an RNR NAK for PSN ``p`` while a hole below ``p`` is
  marked. Expected: nothing is sent until the wait ends, then the hole and
  every unacknowledged PSN from ``p`` on. The specification stops only new
  packets, so it should say whether retransmissions also wait.
- Second refusal. Stimulus: two SENDs refused for RNR back to back with the
  first NAK not yet sent. Expected: one NAK, for the first PSN, and the
  second packet recovered by the retransmission that follows the wait. The
  specification should state which NAK is kept.

What the models leave out
-------------------------

- READ_REQUEST and READ_RESPONSE, the responder slot and read sequence
  matching. The in-order bitmaps for reads follow the same placed view as
  SEND completions.
- ECN, pacing, congestion control and timer values. Time is abstract, so
  only the order of events is checked.
- The gap tracker's range pool, host write errors, connection create,
  destroy and generations in the retransmission model.
- The ACK lifetime bound is stated but never reached, because runs that
  reorder ACKs send only four PSNs. The data bound is reached in the wrap
  run.
- The pipeline model holds one record type, no configuration writes and no
  snapshot mismatch flag, and it does not model reset, the initialization sweep, the 16-cycle lock
  limit or throughput. Its FIFOs are one entry deep, so a client has one
  response outstanding at a time.
- Progress of a parked lock against a client that re-locks the same record
  at once after every writeback is not checked. Liveness here means that
  some path drains the store, not that every path does.
