Protocol models
===============

Three Murphi models check the parts of the design whose main job is a
protocol: the retransmission protocol between two ends, READs at both ends
of a connection with their responder slots, and the context store's locked
read-modify-write pipeline. Both are checked with rumur (the Debian package of that name) at the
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
  The mode is set at reset and never changes, so every size is run once
  per mode.
- ACK_REQ is set on the last packet of a message, on every retransmission
  and on the packet that fills the window.
- The timer may expire at any time while ``[U, N)`` is not empty, so every
  spurious expiry is covered.
- The tail-loss probe may fire at any time while ``[U, N)`` is not empty and
  the retry count is zero. It marks ``N - 1`` as a hole unless that PSN is
  selectively acknowledged, a hole already or retransmitted since the last
  expiry. While the highest SACK is above ``U``, it marks ``U`` under the
  same two last conditions. It changes nothing else. The design fires one probe per arming,
  which is one of these timings. A copy of ``retransmit_w1`` with an
  assertion in the probe rule that the responder had already admitted ``N -
  1`` failed at once, so the probe is reached for a lost last packet.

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
the window closed, that an RNR NAK is in flight, and, in the wrap runs, that
a data packet falls more than the late-duplicate range behind ``E``.

Pipeline model
--------------

``dv/murphi/ctx_pipeline.m`` follows the context store note cycle by cycle.
One rule is one clock cycle, in which stage R writes the RAMs and pushes its
response, stage L compares tags, parks or grants locks, picks victims and
reads through the two bypasses, and stage A accepts one request. The
configuration pipeline runs beside it in the same rule: its stage R pushes
an answer, its stage L reads the configuration SRAM before the cycle's
writes, and its stage A accepts one configuration snapshot ahead of a
configuration write accepted in the same cycle. It holds:

- per cache line the valid, record, lock and dirty bits and the data;
- the record SRAM, the generation copy and the configuration SRAM;
- the stage L and stage R registers of both pipelines, the victim pointer
  and the round-robin pointer;
- per client a parking slot, its credits, its response FIFO, the answers
  it awaits in order and the locks it holds.

Record data is reduced to its age: the latest committed value, the one
before, or older. A writeback commits when it is accepted and ages every
other copy of its record, including data in flight in stage R.

Clients follow the client rules of the note: locks in ascending order,
never a second lock of a held record, writeback or release only of a held
lock. Client 0 may hold more locks than the other clients, so that a lock
can park on a cache whose lines are all locked. With ``ANY_ORDER`` set,
client 0 locks as the packet builder does: in any order, with at most one
lock unanswered, and the next lock offered in the cycle that the last
answer is taken. The other clients hold one lock at a time, as every other
client of the design does. A lock may carry an old generation. Any client
may write a configuration record, which flips its generation copy in stage
L and lands in the configuration SRAM in stage R. In each cycle one client
offers a request at its port and one client a configuration snapshot at
its own, and parked locks compete on their own. A second offer to either
pipeline would only lose the arbitration or win it in place of the first,
so every outcome of stage A is still reached. A writeback or release stands
for one at the client's writeback port, so one client can offer it and a
configuration snapshot in the same cycle.

.. list-table::
   :header-rows: 1

   * - Check
     - Meaning
   * - snapshot returned stale data
     - a snapshot returns the record as of its acceptance
   * - configuration snapshot returned stale data
     - a configuration snapshot returns the configuration after every write
       accepted in an earlier cycle and before one accepted in its own
   * - configuration RAM read and written in one cycle, configuration SRAM
       current once its write has landed
     - the one port of the configuration SRAM is never asked twice, and no
       write is lost
   * - answer out of order, two answers pushed for one client
     - a client's answers from both pipelines arrive in the order of
       acceptance, one a cycle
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

READ slot model
---------------

``dv/murphi/read_slots.m`` holds both ends of one connection, each posting
READs. Each end sends its own READ_REQUESTs and the READ_RESPONSEs of the
peer's READs in one PSN space of 3-bit PSNs, in an order that is free. A
READ_REQUEST is admitted when two slots are free, or one and it is at the
expected PSN, and is otherwise refused with RNR, which marks every
unacknowledged PSN from it up that no SACK names. Admission of a
READ_RESPONSE needs no slot. A READ_REQUEST's response work becomes visible
when the expected PSN passes it, and a READ completes when the expected PSN
passes its response. A slot is freed when the cumulative PSN passes its
response, or, with ``FREE_AT_SACK`` set, when the response is selectively
acknowledged.

What it leaves out, to stay small: the link is reliable and reorders but
holds any number of packets, ACK state reaches the requester at any later
time as one step, a NAK acts at once, and an expiry is taken only while
nothing of its end is on the link and marks every unacknowledged PSN that no
SACK names. Descriptors, retirement, placement and the window are not
modelled, because every packet of a run fits one turn of the 3-bit space.

Its check is a liveness property, that from every state both ends can
complete every READ. With one slot and two READs at each end it fails in
the ``read_slots_cumulative`` run. The counterexample:

1. Each end sends READ_REQUEST 0 and READ_REQUEST 1 (PSNs 0 and 1).
2. Each end admits the other's request 0 into its slot and refuses
   request 1 with RNR, so each expected PSN stays at 1.
3. Each end sends the response of the other's READ 0 at PSN 2, behind its
   own refused request.
4. Each response is placed and selectively acknowledged, but the
   cumulative PSN stays at 1, so neither slot is freed, and every resent
   request 1 is refused again.

The ``read_slots_sack`` run, with ``FREE_AT_SACK`` set, finds no such state.
This was a fault of the specification. It now frees an item when every
packet of its response is acknowledged, by the cumulative PSN or by the SACK
bitmap of one frame (see :doc:`interface`, "Send side"). The model's
responses have one packet, so ``FREE_AT_SACK`` is that rule at this size. A
response of several packets is freed only when one frame names all of them,
and no selectively acknowledged PSN is ever sent again, so nothing needs the
item after that. The design still frees an item only at the cumulative PSN.
The top-level test ``top_read_slot_deadlock`` builds the counterexample with
two responder slots at each end and three READs each (two slots and three
READs are the counterexample above, because a request at the expected PSN
is admitted into the last free slot), and it fails until the work-queue
fetch frees items at the SACK (see :doc:`known_issues`).

Sizes and runs
--------------

A run must finish inside its five-minute limit on a shared machine. Runs
that were too large were split into runs that share the rest of their
sizes. ``make model`` runs each with two threads (``THREADS`` in
``dv/murphi/Makefile``), so that its time depends less on how many cores
the other jobs leave free.

.. list-table::
   :header-rows: 1

   * - Run
     - Sizes
     - States
     - Rules fired
     - Time (s)
   * - ``retransmit_preempt``
     - preempt mode, W 2, 2 messages, link of 2 packets and 1 ACK
     - 2,850,573
     - 30,354,206
     - 178 (1 thread)
   * - ``retransmit_wait``
     - wait mode, otherwise as ``retransmit_preempt``
     - 3,063,619
     - 32,663,081
     - 189 (1 thread)
   * - ``retransmit_acks_preempt_1``
     - preempt mode, W 2, 2 messages of which the first has one packet, link
       of 1 packet and 2 ACKs
     - 1,272,485
     - 12,403,907
     - 70 (1 thread)
   * - ``retransmit_acks_preempt_2``
     - as ``retransmit_acks_preempt_1`` with a first message of two packets
     - 2,592,522
     - 25,653,775
     - 171 (1 thread)
   * - ``retransmit_acks_wait_1``
     - wait mode, otherwise as ``retransmit_acks_preempt_1``
     - 1,375,486
     - 13,452,231
     - 86 (1 thread)
   * - ``retransmit_acks_wait_2``
     - wait mode, otherwise as ``retransmit_acks_preempt_2``
     - 2,806,823
     - 27,853,198
     - 153 (1 thread)
   * - ``retransmit_wrap_preempt``
     - preempt mode, W 2, 4 two-packet messages alternating SEND and WRITE,
       no access error, no probe, link of 2 packets and 1 ACK
     - 2,540,700
     - 28,529,535
     - 295
   * - ``retransmit_wrap_wait``
     - wait mode, otherwise as ``retransmit_wrap_preempt``
     - over 2,750,000 (not finished, 14,683 queued)
     -
     - stopped at 300
   * - ``retransmit_w1``
     - both modes, W 1 (window smaller than a message), 2 messages, link of
       2 packets and 1 ACK
     - 266,306
     - 2,781,188
     - 14 (1 thread)
   * - ``retransmit_reorder_preempt``
     - as ``retransmit_preempt`` with a reordering allowance of 2
     - 2,900,035
     - 30,878,677
     - 125
   * - ``retransmit_reorder_wait``
     - as ``retransmit_wait`` with a reordering allowance of 2
     - 3,113,081
     - 33,187,552
     - 214
   * - ``retransmit_progress``
     - both modes, W 2, 2 messages, link of 1 packet and 1 ACK, retries not
       counted
     - 797,720
     - 5,763,252
     - 51
   * - ``ctx_pipeline_lines``
     - 2 records, 2 lines, 2 clients, up to 2 locks for client 0 and 1 for
       client 1
     - over 260,000 (not finished)
     -
     - stopped at 300
   * - ``ctx_pipeline_evict``
     - 2 records, 1 line, 2 clients, 1 lock each
     - over 180,000 (not finished)
     -
     - stopped at 300
   * - ``ctx_pipeline_one``
     - 3 records, 2 lines, 1 client with up to 3 locks
     - over 460,000 (not finished)
     -
     - stopped at 300
   * - ``ctx_pipeline_three``
     - 3 records, 2 lines, 2 clients, up to 2 locks for client 0 and 1 for
       client 1, no configuration pipeline, safety and deadlock only
     - over 180,000 (not finished, queue falling)
     -
     - stopped at 300
   * - ``ctx_pipeline_three_config``
     - as ``ctx_pipeline_three`` with the configuration pipeline and 1 lock
       for client 0
     - over 150,000 (not finished)
     -
     - stopped at 300
   * - ``ctx_pipeline_order``
     - 2 records, 2 lines, 2 clients with 1 lock each, response FIFOs two
       entries deep, safety and deadlock only
     - over 380,000 (not finished)
     -
     - stopped at 300
   * - ``read_slots_cumulative``
     - 1 slot and 2 READs at each end, slot freed at the cumulative PSN;
       fails its liveness check (see above)
     - 12,194
     - 50,163
     - 5 (earlier run)
   * - ``read_slots_sack``
     - as ``read_slots_cumulative``, slot freed at the SACK
     - 21,653
     - 93,705
     - 16 (earlier run)

Every retransmission run but the ``_reorder`` runs has a reordering allowance of 1, a late-duplicate
range of 4, a fence of 2 packets and a retry limit of 1, and every one but
the wrap runs has the tail-loss probe. Every pipeline run but
``ctx_pipeline_order`` has response FIFOs one entry deep, and in every
pipeline run client 0 locks as the builder does. Configuration snapshots
and writes are on in every pipeline run but ``ctx_pipeline_three``. The
``_w1``, ``_progress``, ``_lines``, ``_evict`` and ``_one`` runs check
liveness, and the others check safety and deadlock only.

The figures are wall-clock seconds on the shared 8-core machine while
other work held its load average at 30 to 45. The first six retransmission
runs and ``retransmit_w1`` ran with one thread, before ``make model`` was
set to two, and reported no error with every cover point reached. The
wrap runs with the probe did not finish inside the limit (2,800,000 states
with 98,585 still queued at 300 s with one thread), so they now leave the
probe out, which gives back the states of the earlier wrap runs.
``retransmit_wrap_preempt`` then finished in 295 s, and
``retransmit_wrap_wait`` was stopped at the limit with 14,683 states still
queued of about 2,778,000, so it needs a further split or a quieter machine.
The READ slot runs were not rerun, because that model did not change.

When the probe began to mark ``U``, ``retransmit_preempt``,
``retransmit_wait`` and ``retransmit_w1`` were run again with two threads
at a load average of 45 to 75. They found no error in exactly the state
counts of the table (153 s, 179 s and 30 s), because at a reordering
allowance of 1 the SACK rule has already marked every missing PSN below
the highest SACK, so the new mark never applies. The ``_reorder`` runs
reach it: a copy of ``retransmit_reorder_preempt`` with an assertion in
that branch failed after 27,628 states.

None of the context store pipeline runs finished inside the limit at that
load, where each thread explored only about 600 states a second. Each was
stopped at 300 s with no error reported, at the state counts in the table.
So the pipeline runs, including the restored run of two clients with three
records, do not yet meet the five-minute rule. ``ctx_pipeline_three``
without the configuration pipeline came closest: its queue was shrinking
when it was stopped. The next cuts are to run the other record pipeline
runs without the configuration pipeline, as ``ctx_pipeline_three`` now
does, and to check the configuration pipeline alone with one record and
one line.

What the runs cover
~~~~~~~~~~~~~~~~~~~

Earlier the protocol was checked in three runs that explored both modes
(``retransmit``, ``retransmit_acks`` and ``retransmit_wrap``, which took 476
s to 552 s while they ran side by side on the loaded machine), and the pipeline in one run of 3 records, 2 lines
and 2 clients with up to 2 locks for client 0 (``ctx_pipeline``, 641,966
states, 1,073 s, most of it in the liveness check).

- The retransmission runs lose nothing by the split. No rule changes the
  mode, so the states of the two modes are disjoint, and each pair of runs
  explores exactly the states of the old run. Before the probe was added,
  the state counts added up to the old counts: 5,405,896 for ``retransmit`` and 4,989,919 for
  ``retransmit_wrap``. The ACK runs are split once more by the length of
  the first message, which no rule changes either once it is chosen. Only
  the states before the first message starts are in both halves, so the
  four ACK runs hold 7,610,497 states, 6 more than the 7,610,491 of
  ``retransmit_acks``. The wait-mode cover point is checked in the wait
  runs, the only ones that can reach it.
- ``ctx_pipeline_three`` holds two clients and three records at once
  again, which covers a victim pointer that skips a line locked by the
  other client, a lock of client 1 that parks on two lines locked by client
  0, and a snapshot of a third record by one client that races an eviction
  between two lines caused by the other. It leaves out the liveness check,
  which is what made the earlier run of that size take 1,073 s, and the
  configuration pipeline, which ``ctx_pipeline_three_config`` checks at the
  same sizes with one lock for client 0.
  ``ctx_pipeline_one`` checks the victim choice, parking on a full cache
  and dirty eviction with two lines and one client, ``ctx_pipeline_evict``
  checks eviction, full parking and the SRAM bypass with two clients on
  one line, and ``ctx_pipeline_lines`` checks two clients racing on two
  cached records without eviction. Those three check liveness.
- ``ctx_pipeline_order`` is the only run in which a client can have two
  answers outstanding, so it is the one that checks the order of answers
  from the two pipelines and that they never push for one client in the
  same cycle.
- Two sizes between the old run and these were tried and dropped: 3
  records, 2 lines and 2 clients with one lock each, and the same with
  client 0 holding two locks and client 1 only taking snapshots. Both
  reached more than 120,000 states, and the liveness check proves only
  about 700 to 5,000 states a second on this model, so neither would finish
  inside two minutes.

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
  The ACK engine marks these PSNs when the NAK arrives instead, and every
  frame during the wait clears the marks of the PSNs it selectively
  acknowledges. Because nothing is sent during the wait, the PSNs resent
  after it are the same, so the model was not changed.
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
store note at these sizes. The extended pipeline runs had reported no
error where they had explored. The gap that the configuration pipeline
leaves after a configuration write is also checked in simulation: a copy
of the store without it returned an old configuration to a snapshot in
``ctx_store_config``. Every trace found while the models were written
was a fault of the model itself and was fixed there:

- The lock-owner invariant first missed a writeback accepted but not yet
  through stage L, which owns the lock for that cycle.
- Cover points that the small runs cannot reach (a packet behind the
  late-duplicate range needs seven PSNs) were reported as errors, so that
  cover point is checked in the wrap runs only.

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
  runs.
- The pipeline model holds one record type and no snapshot mismatch flag,
  and it does not model reset, the initialization sweep, the 16-cycle lock
  limit or throughput. A configuration record is reduced to its age, so
  the generation copy is checked only through the mismatch of locks.
- Only ``ctx_pipeline_order`` has FIFOs two entries deep, and it checks
  safety only. Liveness is checked only with one answer outstanding per
  client.
- Only one client at a time locks out of order. Two such clients could
  deadlock, and the design has one (the packet builder).
- Progress of a parked lock against a client that re-locks the same record
  at once after every writeback is not checked. Liveness here means that
  some path drains the store, not that every path does.
