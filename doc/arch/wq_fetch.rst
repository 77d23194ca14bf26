Work-queue fetch
================

The work-queue fetch (``vtr_wq_fetch``) reads send and receive descriptors
from the host rings, holds them on chip and hands them out. The packet
builder takes send work by transmit message sequence, admission looks up
receive descriptors by receive sequence, and the ACK engine retires and
consumes them. The unit also holds the responder read work items, writes
nothing to host memory and produces the completion of every descriptor it
holds.

We keep five stores:

* the queue state, one word per connection with the ring bases and sizes,
  the producer, fetch and consumer indices, the retire counters and the
  error state;
* the take state, one word per connection with the lists of fetched send
  descriptors and of activated read work, the bind sequence and copies of
  the generation and error state;
* the send slots, 2,048 send descriptors, and beside them the read work
  store, 1,024 responder read work items;
* the message map, a set-associative table that finds a bound send
  descriptor or read work item by connection and transmit message sequence,
  with no search;
* the receive cache, 1,024 shared receive descriptors that any connection
  can take and one entry of each connection's own, found by connection and
  receive sequence through per-connection pages.

The receive cache, the receive done index and the receive consume belong to
the receive side (``vtr_wq_recv``), which has its own pipeline beside the
engine. The receive ring fetch (``vtr_wq_rfetch``) issues the receive
descriptor reads and inserts what they return, with a pipeline and a ring
state RAM of its own. Builder lookups and read work activations go to the
take pipeline (``vtr_wq_take``), which owns the take state. Everything else
is served by the engine.

Queue state
-----------

Ring indices are free-running 16-bit counts, as on the host side. For the
send queue we keep the producer index (doorbell), the fetch index (next
descriptor to read) and the done index (descriptors completed). The
fetched descriptors not yet bound are the take pipeline's send list, so no
take index is kept. For the receive queue the
engine keeps the producer index in the queue state, because the doorbell
rule is applied there. The receive fetch keeps its own copy of the
producer index with the fetch index, and the receive side keeps the done
index, which is also the next receive sequence to complete. Each is in a RAM
of its own. The engine reads the done index beside the queue state word and
never writes it. The queue state keeps the next message sequence to retire,
and the take state the next to bind. Retirement also keeps the newest
acknowledged limit and the READ credit (see Retire below).

Send descriptors held by a connection are ``fetch - done``, bounded by
``DESC_CREDIT`` bits 6:0. On the receive ring the receive side also keeps a
look index, the receive sequence after the newest descriptor that a lookup
has hit, which only moves forward. Receive descriptors read ahead are
``fetch - look``, bounded by bits 22:16, so a descriptor stops counting
once admission has found it and not only when it is consumed. The credit
is read when a fetch is issued, so a lower credit applies from the next
fetch.

Message map
-----------

Every entry holds a connection, a generation, the transmit message
sequence, a pointer into the send slots (0 to 2,047) or the read work store
(2,048 up), and a READ bit. The map holds bound messages only. Fetched send
descriptors and activated read work items wait in the take pipeline's
lists until a take binds one.

The set is the low bits of the key, XORed with the connection index
bit-reversed, so the consecutive keys of one connection fall in different
sets and connections with nearby indices fall in distant stripes. We use
512 sets of 8 ways (4,096 entries for at most 3,072 live ones).

A take sends one insert. The map answers with the entry already bound to
the sequence when there is one, and otherwise inserts the take's candidate
when the set has a free way. A full set therefore holds bound messages
only, each of which leaves when it is acknowledged. The map module keeps a
second kind of key and a rule that saves the last way of a set for bound
messages, which its own bench exercises. The unit uses only the bound kind.

The map is a pipeline on a RAM with one read and one write port. It takes
one operation a cycle, reads the set in that cycle, compares and decides in
the next, writes the set in the third, and answers in order two cycles
after taking the operation. The take pipeline and the engine share it. An
operation of the take pipeline always goes in, and the take pipeline takes
no new lookup while an engine operation waits, so the engine waits at most
one cycle. The two operations ahead of one can still be
writing its set, because the RAM returns the old word for a set written in
the cycle it is read. The compare stage therefore takes the set from the
newer of their write registers when the set matches.

Operation
---------

The engine serves descriptor beats, doorbells, fetch issue, retires,
faults and commands, one at a time, picked round robin among the waiting
inputs, so the queue state has no read-modify-write hazard. An operation
reads the queue state word in its first cycles and writes it in its last.
Acting on a doorbell takes about 7 cycles, a retire of 8 messages about 20
and a descriptor beat about 10.

Builder lookups and read work activations go to the take pipeline
(``vtr_wq_take``), which takes one operation a cycle (see Send lookup and
take). The engine passes it every fetched send descriptor and every change
of a connection's take state, and reads its bind sequence.

Eight paths stay outside the engine. Doorbells and wake-ups must never wait
for it, the receive side (admission lookups and consumes) needs two
operations every six cycles whatever the send side has queued, the receive
fetch must insert a descriptor every six cycles on one connection, the
builder's takes need one a cycle, and the done-index query (see below) must
not delay traffic. The responder read work (``vtr_wq_rwork``) owns the read
store's write port and the read free list, and answers a slot request in
one cycle.

Doorbell
  A doorbell is taken in every cycle outside reset, whatever the engine is
  doing. The capture writes the index into a per-ring table and sets the
  ring's pending flag and the connection's queued flag. The three flags of
  16 connections share a RAM row, and the update is a read-modify-write one
  cycle behind the capture that forwards the row written last, so
  back-to-back doorbells on one connection or one row see each other. A
  connection whose queued flag was clear is pushed into the connection
  queue, so it waits there at most once. A second doorbell on a ring before
  the engine acts on the first replaces it.

  The head of the connection queue is taken into an output register ahead
  of the engine. The take is an update of its own that reads the
  connection's flags into the register and clears them in the RAM, so the
  engine's pop reads no RAM. A doorbell for the connection in the register
  is merged there, and one that arrives in the cycle the engine takes that
  connection goes with it, its index forwarded past the table. Takes use
  the cycles that doorbells leave, so while a doorbell arrives in every
  cycle the engine is offered no new connection. The register block takes
  at least three cycles for a write, so this cannot happen in the
  subsystem. Rows not written since reset read as zero (one flop per row),
  so the RAM needs no sweep and a doorbell is taken in the first cycle
  after reset.

  A drop answers in its own cycle from a second copy of the flag RAM, which
  is read at ``drop_conn`` in every cycle. The engine therefore holds the
  connection in the cycle before the drop, as it does through a whole
  command. The drop's clear waits for a cycle that no doorbell uses, or for
  an update of its row, and is applied to every read of that row until
  then. A second drop must not come while the first still waits, which
  holds because the engine drops at most once per command. The bound
  checker (``vtr_wq_doorbell_chk``) asserts both rules.

  The engine later reads both
  pending indices of the connection and applies the rule to each: the new
  producer index ``q`` replacing ``p`` with done index ``c`` is taken when
  ``(p - c) <= (q - c) <= 2^n``. A doorbell for a connection that is not
  created, or that breaks the rule, is ignored and pulses ``db_ignored``. A
  taken doorbell queues the connection for a fetch. A destroy drops the
  doorbells that still wait for its connection, and a create drops them too
  and counts them as ignored.

  The doorbell must not wait for the engine, because the engine waits for
  the completion unit to take CQEs, and the completion unit can wait for a
  CQ doorbell that software writes only after this one is answered. With
  64 connection pairs the engine also waited for the pacer to take a
  wake-up while the pacer waited for the builder, which is why the
  wake-ups have a queue of their own.

Wake-ups
  Wake-ups go through a queue that holds each connection at most once. A
  wake-up for a connection already waiting there is merged into its entry,
  also when that entry leaves in the same cycle, because the lookup it
  causes is served after the operation that woke it. The queue therefore
  never refuses one and nothing waits for the pacer. Every wake-up comes
  from the take pipeline, when a fetched descriptor or an activation enters
  a list, or when a take finds its set full. The pacer
  acts on the connection, not on the cause, and the entry keeps the cause
  it was queued with. The queued flags sit 32 connections to a RAM row and
  are updated like the doorbell flags, with the head taken into an output
  register ahead of the pop and a wake-up for the connection there merged
  into it. The receive side's recheck queue is the same module. At full
  size each copy holds exactly 4,096 bits, which the RAM wrapper would keep
  in flops, so the module names the macro (``fakeram7_128x64``).

Fetch issue
  A connection waits in the fetch queue (one entry per connection at most).
  When it leaves, one read is issued for the send ring if it has posted
  descriptors, no read in flight and credit left. A read covers at most 256
  bytes (4 send descriptors), ends at the next 256-byte boundary of the ring
  and never passes the ring end, so it never crosses 4 KiB either. The
  connection is queued again while the ring still has work. Each send ring
  has at most one read in flight. Receive reads are issued by the receive
  fetch (below), and the two share the descriptor read port in turn, the
  choice holding while the port waits. A receive read has bit 7 of its
  cookie set, and its beats go to the receive fetch.

Fetch data
  Each R beat of a send read holds one send descriptor. It takes a free send
  slot, and the engine writes the completion fields (work id, flags, opcode,
  length, ring index) into its own store and passes the descriptor to the
  take pipeline as an append. The take pipeline writes the body into its
  own store, decodes the class (READ, SEND, malformed), links the slot to
  the end of the connection's send list and wakes the pacer (``DOORBELL``).
  When the send slots are used up, the descriptor is dropped, the fetch
  index is wound back to it and the ring is parked (see below). Beats
  of a read whose connection was destroyed since (generation or state
  differs) are discarded.

Send read errors
  The first error beat on a connection not in error moves it to error with
  ``HOST_ERROR``, and its descriptor is the one the error names. The rest of
  the read is discarded, and the fetch index is wound back to the failed
  descriptor, or stays at an earlier one of the read that found no send
  slot. The queue state keeps a mask of the descriptors of that 256-byte
  block whose read failed (every error beat of the read sets its bit), the
  ring index of the named descriptor and whether it still owes its
  ``HOST_ERROR``.

  While the mask is set every read covers one descriptor, and the read of
  a masked descriptor completes it at once, whatever the host returns:

  * a clean beat completes it with the fields it holds;
  * an error beat completes it with its ring index and zero work id, byte
    count and opcode.

  The named descriptor completes with ``HOST_ERROR`` and every other with
  ``FLUSHED``. An error beat on an unmasked descriptor of a connection
  already in error sets its bit and winds the ring back to it, with no
  report. A descriptor whose read failed is therefore read again exactly
  once, and a block of four whose reads always fail takes five reads.
  Reads are single while the mask is set because a later
  masked descriptor of a longer read could otherwise be discarded behind an
  unmasked one that failed, and be read a third time. When the walk finds
  a malformed descriptor that the take pipeline had bound, ``LENGTH`` is the
  cause and the failed descriptor completes with ``FLUSHED``.

Send lookup and take
  A lookup finds the bound entry of (connection, sequence). When it misses
  and ``take`` is set, the next work item is bound to the sequence. A lookup
  of a connection in error, or with a stale generation, is answered with a
  miss, also when the sequence is still bound, because the connection must
  send nothing more. Read work and send descriptors take turns when both
  wait: after a send descriptor the oldest activated read work item goes
  first, and after a read work item the next send descriptor goes first if
  it has been fetched. This keeps a peer that sends a stream of
  READ_REQUESTs from starving the local send queue. The take records
  ``first_psn`` and the message id (``send_seq`` for a SEND, ``read_seq``
  for a READ, the sequence for a WRITE, the item's read sequence for a read
  response). A second take of a bound sequence returns the bound item.
  When nothing is queued, or the set is full, the answer is a miss. A full
  set also wakes the pacer (``DOORBELL``), so the builder asks again.

  The send descriptor is classed when it is fetched. A descriptor with an
  unknown opcode, reserved flag bits set or a length of 2^31 or more is
  bound, answered with a miss and reported on ``m_error`` with ``LENGTH``
  by the take pipeline, which stops taking for the connection at once. The
  engine then walks the connection, and the descriptor completes with
  ``LENGTH``.

Take pipeline
  The take pipeline keeps one word per connection in a RAM with a read and
  a write port: valid, error and generation, the head, tail and head class
  of the send list, the head and tail of the activated read list, the bind
  sequence, the kind of the item bound last, and the sequence of a
  malformed descriptor bound. The send list is linked through a RAM of one
  word per send slot, holding the next slot and its class, and the read
  list through a RAM of one word per read slot. A take therefore reads its
  candidate at a list head and needs one map operation.

  An operation is taken in stage A, where the state is read. Stage B
  forwards the word written in the cycle before, picks the candidate and
  sends the map operation. Stage C reads the list links at the heads.
  Stage D takes the map answer, pops the list when the candidate was bound
  and writes the state, the bind sequence copy and the binding (message id
  and ``first_psn``, in a RAM by map pointer). It also reads the body, the
  read store and the binding of a hit. Stage E pushes the answer into an
  answer queue of eight entries, and the builder gets it from there, in the
  order of the lookups.

  An operation waits in stage A while one of its connection is in stage B
  or C, so every operation reads the state after the one ahead has written
  it, from the RAM or from the forward. Lookups of different connections
  are taken one a cycle and those of one connection one every three. A
  lookup is taken only while the answer queue has room for it and for every
  lookup in flight, and while the two queues of malformed descriptors
  (to the engine and to ``m_error``) have room for four more.

  The engine goes first, then activations, then lookups. A lookup of a
  connection is refused while the engine serves a retire of it, so the
  read work swept behind a held READ is gone before the next lookup. A
  lookup taken in or after the cycle the engine takes a fault, a command
  or an error beat of its connection misses, and its map operation is a
  find. When such a take finds work queued on a live connection, it wakes
  the pacer (``DOORBELL``), because a fault of an older generation changes
  nothing and no other wake-up would follow. An activation of a stale generation or of a connection in error
  gives its slot back through a small queue to the read free list.

  The engine's operations are a create (the state cleared with the new
  generation), an append of a fetched send descriptor, a hold, which
  returns the bind sequence and the sequence of a malformed descriptor
  bound and sets the error copy, and pops of the send and read lists for
  the walk. A create, a hold and a pop are answered, and the engine waits
  for the answer. The engine takes no new operation while one passed to the
  take pipeline waits there, because the pipeline reads the connection and
  the descriptor from the engine's registers.

Receive fetch
  The receive fetch keeps one ring state word per connection: valid, error,
  generation, ring base and size, receive CQ, producer and fetch indices,
  and parked and queued bits. The engine passes it every change of the
  ring: a create, a taken receive doorbell (the new producer index), and the
  start of a walk, which turns the ring to flushing for an error or closes
  it for a destroy. It takes one operation a cycle, from these changes, a
  wind-back queue, the recheck queue, the park queue and its own retry
  queue, in that order. An operation reads the ring state and the look
  index in its first cycle, decides in the second and writes in the third,
  and the two words written last are forwarded by connection, so operations
  on one connection follow each other with no stall.

  In the second cycle a read is issued when the ring has posted
  descriptors, a free cookie (16 of them) and credit, and the descriptor
  read register is free. It covers at most eight descriptors and ends at
  the next 256-byte boundary of the ring and at the ring end. A read that
  the credit would cut short waits for the next lookup that returns credit,
  unless nothing of the ring is read ahead, because reads of one or two
  descriptors would use up the host port's descriptor beats in flight
  (32). A ring that still has work after its read, or found no free cookie,
  waits in the retry queue, at most once.

  Reads of any number of rings are in flight at once. Their beats are kept
  per cookie in a 64 x 384 beat buffer, and the reads are inserted in the
  order they were issued, which is ring order on each connection. Once all
  beats of the oldest read are in, its descriptors are offered to the
  receive side one a cycle, each as an insert, or as a completion with
  ``FLUSHED`` when the connection is in error. A cookie is freed four cycles
  after its last descriptor is taken, when the cache has answered all its
  inserts.

  An insert that finds the store full is refused, and the cache also
  refuses the inserts of the same connection in the three cycles after it,
  because the receive fetch learns of the refusal three cycles late and a
  later descriptor must never be cached while an earlier one is missing.
  The refusal winds the ring back to the refused descriptor, parks it and marks
  every read of the connection in flight as dropped. A beat with an error is
  taken only in the cycle in which the engine takes it as a fault of the
  connection, so the connection enters error at the beat, as it did when the
  engine took every beat. The engine reports it on ``m_error`` with
  ``HOST_ERROR``, also when the read's data had already been dropped.

  Each cookie keeps a mask of its beats that came with an error. When a
  read with an error beat reaches the head of the order before its
  connection is flushing, it is dropped and the ring is wound back to its
  first descriptor, so its descriptors are read again once the connection
  is in error. A read of a flushing connection is never wound back for an
  error beat. Its descriptors complete with ``FLUSHED`` as they stand, and
  those of a failed beat carry their ring index and a zero work id. A
  receive descriptor whose read failed is therefore read again at most
  once, and the ring is not read after its last descriptor completes.

  Flushing is applied by the engine's walk, which starts after the engine
  has passed the error to the receive fetch. The reads in flight are then
  marked to complete at once, and inserts of the connection are held with
  its lookups while the walk runs. A destroy marks them dropped, and the
  command completes only after every read of the connection that was in
  flight when the ring was closed has been freed. A create clears the ring
  state.

Parked rings
  A parked ring is not fetched. Its connection waits in the park queue, at
  most once, with its parked bits and a queued bit in the queue state.
  Receive rings park in the receive fetch instead (see Receive unpark). A
  send ring is parked only when the send slots
  are used up. Each send slot freed adds one credit (saturating at 252), and each credit lets the connection at
  the head of the park queue go: its parked bits are cleared and it is
  queued for a fetch if it needs one. A descriptor is therefore read again
  at most once per freed slot. A create clears the parked bits and keeps
  the queued bit, so the park queue entry is used up by a later unpark. The
  walk of an error also clears the parked bits, because a connection in
  error completes what it reads at once and must not wait for a freed
  entry. Since fetched descriptors no longer take map entries, ``crowd``
  seed 1 read no send descriptor again in 1,606 reads, and
  ``crowd_errors`` seed 1, whose takes come every sixteen cycles on average,
  read 504 again in 2,109 (simulator). While fetched descriptors were kept in the
  map, ``crowd`` seed 2 read 313 again in 705 reads.

Receive unpark
  A receive ring parks only when its descriptor was refused, which needs
  every shared entry in use and its own entry busy. It waits in the
  receive fetch's park queue, at most once, and the receive side reports
  every freed entry with its connection and whether it was an own entry.

  * An own entry freed unparks its own ring at once, through a queue of
    its own that holds each connection at most once. The ring keeps its
    place in the park queue, and when that place comes up the credit it
    spends there is given back.
  * A shared entry freed adds one unpark credit, and each credit lets the
    ring at the head of the park queue go.
  * The credit never exceeds the rings stopped, which are the park queue
    and the refusals still on their way to it (``stopped_reg``). A shared
    entry freed while no ring is stopped adds nothing.

  Every credit therefore comes from an entry freed after the ring that
  spends it stopped. A ring is read again at most once per such entry, and
  never while nothing is freed. A ring that is refused again parks again
  and waits for a later free. The bound checker asserts that the credit
  never exceeds ``stopped_reg``.

Retire
  ``sdesc_retire`` carries a limit (``seq + count``, the end of the messages
  that the cumulative ACK has passed) and ``reads``, the READs of the
  connection whose responses have all been applied since the ACK engine's
  previous request. The queue state keeps the newest limit and a READ
  credit, the count of answered READs not yet retired. A request adds its
  ``reads`` to the credit and moves the limit, and the bound messages are
  then freed in transmit sequence order up to the limit:

  * a send descriptor completes with ``SUCCESS`` (a CQE only when signaled)
    and advances the send done index, and a READ also takes one credit;
  * a READ found with no credit stops the walk and stays bound, so the later
    send descriptors of its connection wait until a request brings credit,
    with a count of zero when nothing new is acknowledged;
  * a read work item frees its slot with no completion.

  The map removes a retired entry unless its READ bit is set and the
  request found no credit, so a held READ costs one map access and the
  completion fields are read only for a message that retires. A limit behind the
  current one or past the bound messages is ignored. Create and destroy
  clear the limit and the credit, and a connection in error ignores
  retire requests because its walk completes everything.

  The messages of a request go through the map as a stream, one a cycle.
  The map decides each removal in sequence order against the credit left
  by the messages ahead, so a READ that retires has taken its credit
  before the next message is compared. A READ kept for want of credit
  raises a stop that cancels the operations behind it in the map, and they
  keep their entries. The completion fields are read for each removed send
  descriptor as its answer comes, and the completion is pushed with the
  done index two cycles later. A message enters the stream only while the
  CQE queue (eight entries) has room for it and for every completion still
  in the stream, because the stream cannot wait once started.

  When the stream stops at a held READ, the engine sweeps on from the
  next message to the limit, one map access at a time. A read work item
  found there frees its slot and loses its map entry, and send descriptors
  and READs are left for the stream, which later finds no entry for a
  swept item and steps over it. The queue state keeps the end of the last
  sweep (``q_swept``), so a message is looked up by the sweep at most once
  per hold and the next sweep starts there. A swept item costs two map
  accesses and any other message one.

  The stream was once taken back because ``top_recovery`` fell to 94.8%
  of lossless on seed 2 in the team simulator, against 100.1% without it.
  We traced that seed with monitors on both ends. In both runs every
  builder lookup of a bound message hit, no retire carried READ credit and
  the same completions were written, so no message was freed early and no
  credit was lost. The runs differ in one retransmission timeout. With the
  stream the link's random loss fell on the last data packet of the last
  message of one connection (instance A, connection 39, cycle 181,723),
  so no later packet showed the hole and only the timer recovered it, and
  the run took 4,780 cycles longer. Without the stream the same draws fell
  on other frames. The stream changes which frames the random loss hits,
  not how a loss is recovered. ``top_recovery_tail`` drops such a packet
  on purpose and nothing else. It took 5,438 cycles longer than the
  lossless run, 94.1% of lossless (team simulator), so one such loss costs
  more than the 5% margin. Before the receive fetch's latest changes the
  same run gave 4,286 cycles and 95.3%.

  The sweep is needed for progress. Without it ``top_read_flood_small``
  stopped with every slot taken at both ends, each end refusing the other's
  READ_REQUESTs with RNR. At one end 938 of the 1,015 bound read work items
  had been acknowledged but sat behind that end's own READs in the walk,
  and those READs waited for responses that the peer could not queue.

Responder slots
  ``rslot_alloc`` is granted when more than one slot is free, or when one is
  free and the request's PSN is the expected PSN. The item is written at
  once and becomes visible to the builder only by ``rwork_activate``, which
  the take pipeline appends to the connection's activated list (linked
  through a 1,024 x 10 next-slot RAM, head and tail in the take state) and
  which wakes the pacer (``READ_REQ``). An activation whose generation is
  stale, or that finds the connection in error, frees the slot. The ACK
  engine must therefore pass on every activation, whatever the connection's
  state, because a slot granted to a connection that was destroyed before
  its activation is freed only by that activation. A lookup taken after an
  activation sees it. The read store has one writer, the slot allocator,
  because the ``first_psn`` of a bound item is kept in the take pipeline's
  binding RAM.

Receive consume
  ``rdesc_consume`` removes the cached descriptor of the sequence, completes
  it with the byte count given and advances the receive done index. It is
  served by the receive side (below), not by the engine. A consume that
  misses, for a stale generation or a sequence not cached, does nothing.

Receive side
  The receive side takes one cache operation a cycle from four clients.
  Admission lookups (up to four in flight), consumes and the engine's
  requests (walk the ring, clear the done and look indices on create) take
  turns, and the receive fetch's descriptors (insert, or complete at once
  with ``FLUSHED``) take the cycles they leave. The cache
  (``vtr_wq_rcache``, below) gives each result three cycles after it takes
  the operation, in order.

  A lookup that hits writes the look index when its sequence plus one is
  ahead of it. The old value is read at the lookup's take from a second
  copy of the look index RAM, and the receive fetch reads the first copy
  beside its ring state. Lookups are taken back to back, so the read at a
  take misses the writes of the three cycles before the result. The last
  three writes (connection and value) are kept, and at the result the
  newest one of the same connection replaces what was read. A create
  clears the look index with the done index, and its write is forwarded
  the same way.

  A lookup is taken only while the lookups in the cache and the answers
  not yet taken number fewer than eight, so every result finds a place in
  the eight-entry answer queue. An answer goes out in the cycle of the
  cache result when no answer waits ahead of it, and otherwise queues.

  A result that completes a descriptor offers its CQE and writes the done
  index in the same cycle. The CQE goes out at once when none waits ahead
  of it and ``m_cqe`` takes it, and otherwise enters the receive side's own
  CQE queue (four entries). An operation that can complete one is taken
  only when the queue has room for it and for the operations ahead of it,
  so the result never waits. Each lookup that moves the look index queues its connection, at
  most once, for the receive fetch to look at again, because the lookup
  returned receive credit and a fetch may now be due. Send and receive CQEs are
  merged onto
  ``m_cqe`` in turn, and the choice holds while ``m_cqe`` waits.

  A walk starts once no write of the done index is in flight, reads the
  done index from a second copy of its RAM and removes the cached
  descriptors in ring order up to the producer index given by the engine,
  stopping at the first that misses. Consumes wait while it runs.
  Admission lookups, consumes and inserts of a connection also wait from the cycle
  the engine takes a fault, a command or a descriptor beat with an error of
  that connection until the operation ends, so one taken after them sees
  the walk they cause. Those of other connections go on. A create
  completes (``m_cmd_done``) only after the receive side has cleared the
  done index.

Receive cache
  The rule the cache follows is that a fetched receive descriptor takes any
  free shared entry, and its connection's own entry only when all shared
  entries (``RECV_SETS`` x ``RECV_WAYS``, 1,024) are in use. A search of
  1,024 entries is not possible at the rate, so the shared entries are
  found through an index of their own. We rely on two facts of the
  receive side:

  * descriptors of a connection are inserted in ring order, and a refused
    one is the next to be inserted again;
  * consumes and the walk remove them in ring order, from the done index.

  A connection's cached descriptors are therefore one run of consecutive
  receive sequences ``[low, high)`` of one generation. The cache keeps one
  state word per connection, and a page maps 32 consecutive sequences of a
  connection to shared entries.

  .. list-table::
     :header-rows: 1

     * - Field of the state word
       - Bits
       - Meaning
     * - generation
       - 8
       - generation of the run
     * - low, high
       - 16, 16
       - the run; empty when equal
     * - own, own sequence
       - 1, 16
       - the own entry holds the descriptor of that sequence
     * - page slots
       - 8 x 17
       - per slot: valid, page number, shared entries of the run in it

  Sequence ``s`` uses slot ``(s / 32) mod 8``. A run is limited to
  ``7 x 32 + 1`` (225) descriptors, so its pages never share a slot, and
  an insert that would pass that is refused like one that finds the store
  full. With ``DESC_CREDIT`` at most 64, a run passes 225 only while more
  than 161 SENDs of the connection have been found and not yet consumed.

  The operations:

  * A lookup hits when the generation matches and ``s - low < high - low``
    (modulo 2^16). The descriptor is in the own entry when ``s`` is the own
    sequence, and otherwise in the shared entry that the page names.
  * An insert extends the run at ``high``, or starts a run when it is
    empty. It takes a shared entry while the live count is below 1,024,
    with a new page when its slot is empty, and otherwise the own entry.
    It is refused when the own entry is busy too, for another generation
    while a run is cached, out of ring order, past the span, and in the
    three cycles after a refused insert of the same connection.
  * A consume or a walk step hits only at ``low`` and moves it by one. A
    shared entry goes back to its free bitmap, and a page whose count
    reaches zero goes back to its own.
  * A flush is the walk, which removes from the done index to the
    producer index and stops at the first miss. Since the run starts at
    the done index, the walk empties it.

  Entries and pages are taken from free bitmaps, not by a RAM search. A
  page in use always holds at least one shared entry, so pages never run
  out while an entry is free. The live count, not the bitmap, decides
  between a shared and the own entry, so an entry being given back is
  counted free from the cycle its removal is decided.

  The next entry and the next page to take are held in registers, each
  with a valid bit that is clear only while its bitmap is empty. An
  operation takes the held index, so no search lies in front of the RAM
  addresses. Each bitmap has a first-free search written as a balanced
  tree of 2:1 nodes (ten levels for 1,024 bits), and the register is
  loaded as follows:

  .. list-table::
     :header-rows: 1

     * - Cycle
       - Held index next cycle
     * - take
       - the first free index other than the one taken
     * - give, register empty
       - the index given back
     * - neither, register empty
       - the first free index
     * - otherwise
       - unchanged

  A take and a give of the same bitmap never fall in one cycle, because
  each is made by one stage for its one operation. The search on a take
  skips the held index, so the index taken is never held again, and an
  empty register takes a given index directly because the search sees the
  bitmap a cycle late. The index chosen is not always the lowest free
  one, and nothing outside the cache depends on which one it is.

  The cache is a pipeline of four stages, one operation a cycle:

  #. take: the state RAM and the own descriptor RAM are read by
     connection;
  #. compare: the state word is forwarded, the operation decided and the
     new state word built; a page is taken or given back, the live count
     updated and an own descriptor written; the page RAM is read at the
     slot's page for a lookup or removal that hits (inserts never read it);
  #. write: the state word is written; an insert takes a free entry and
     writes it into the page and the descriptor RAM; a removal gives its
     entry back; the descriptor RAM is read at the entry;
  #. result: hit, own, refused, the context and the descriptor.

  We checked the pipeline against back-to-back operations of one
  connection, which admission sends for a run of SENDs:

  * The state RAM returns the old word for a row written in the cycle it
    is read, so the two words written last are forwarded by connection,
    the newer first, as for the sets before. The connection is compared
    with those of the three operations ahead at the take, and the compare
    stage uses the registered match bits for this forwarding, the own
    descriptor's and the refusal window.
  * The page RAM is read in the compare stage and written in the write
    stage, so a lookup right behind an insert of the same page and offset
    takes the insert's entry number from a register instead of the RAM.
  * The page RAM has one port. A read has it first, and an insert's write
    that meets a read is held in a register and written in the next cycle
    without a read. An insert never reads the page RAM, so that cycle
    comes at the latest in the compare stage of the next insert, before
    its write, and one held write is enough. A read of the held row takes
    the held entry number. Two banks with a live-value table would have
    needed 32,768 registers for the table at this depth.
  * The own descriptor is read at the take and written in the compare
    stage, so only the write of the operation just ahead is forwarded.
  * An entry given back is taken again at the earliest in the write stage
    of the next operation, after the removal has read it for its CQE, and
    a lookup never names a free entry, because the run says which
    sequences are cached.
  * Back-to-back lookups of one connection move the look index at the
    result, three cycles after the take, and each reads the index at its
    take, so the receive side forwards the last three writes (see Receive
    side). A lookup behind a lookup changes no cache state.

  The bound checker (``vtr_wq_rcache_chk``) asserts that an insert always
  finds a free entry and page, that each held index is free and its valid
  bit set exactly while its bitmap has a free bit, that no entry is given
  back twice, that an own entry is taken only with every shared entry
  in use, and that no page write comes while another is held.

Done-index query
  ``s_query`` names a connection, and ``m_query`` answers with its send and
  receive done indices, the descriptors completed on each ring with flushed
  ones included. The register block returns them as the consumer indices
  of ``CONN_QUERY``. The query (``vtr_wq_query``) holds one request and
  reads the queue state RAM in a cycle in which the engine leaves the port
  free. The engine drives the port from a register and never uses it in two
  cycles in a row, so the read goes out at most two cycles after the
  request, the answer is valid three to four cycles after it, and the
  engine never waits for the query. The read data is taken only in the
  cycle after the query's own read, and the engine takes its own read data
  only in the cycle after its read, so neither sees the other's data.

  The receive done index is read from the receive side's RAM in the same
  cycle, at the same address. The receive side writes it in the cycle of
  the completion, so the rules below hold for it with no forwarding.

  The engine keeps a connection's state in registers from its read to its
  write, and a long operation (a retire of many messages, a flush walk, or
  one held by a full CQE queue) can move the done indices many times in
  between. When the engine holds the queried connection, the answer
  therefore takes the engine's working copy instead of the RAM word. The
  engine's write reaches the RAM in the cycle after ``S_QWR``, when it is
  already idle, so the working copy is used until the end of that first
  idle cycle. Every operation that moves a done index ends with the write,
  which the bound checker asserts.

  This gives the order between a query and a completion in flight. A
  completion moves its done index in the same cycle in which its CQE is
  pushed into the CQE queue, and the answer reflects the indices of one
  cycle between the request and the answer. Hence:

  * every completion whose CQE was offered on ``m_cqe`` before the request
    was taken is counted, and so is every unsignaled completion before it
    in the ring;
  * a completion counted can still have its CQE in the send CQE queue
    (eight entries) or the receive CQE queue (four entries) or behind it,
    not yet written to the CQ;
  * the indices of one connection never go back between two queries of
    one incarnation.

  The query does not check that the connection is created. A destroyed
  connection answers with its last indices, and one never created since
  reset with zero.

Errors and flush
----------------

A connection enters error through a transmit fault from the builder, a
fault from the ACK engine, a receive fault, a host read error on its own
descriptor fetch, or the move-to-error command. We then flush it in one
walk: the bound messages from the retire sequence up (the one named by the
fault gets its status, every other ``FLUSHED``), the unbound send
descriptors in ring order, the activated read items (freed with no
completion) and the cached receive descriptors in ring order (``FLUSHED``).
After the walk the rings keep being fetched with no credit limit, and every
descriptor read completes at once with ``FLUSHED``, except one whose read
failed on the send ring (see Send read errors). Send CQEs therefore keep
posting order, and error CQEs are written whether signaled or not. Our own
host read errors and malformed descriptors are also reported on
``m_error`` so the connection state and the event can be set elsewhere.

The walk runs in the engine, and its receive part on the receive side,
which the engine starts and waits for. It starts with a hold operation on
the take pipeline. The hold comes after every operation of the connection
already in the pipeline, sets the error copy so that later lookups miss,
and returns the bind sequence, which ends the walk of bound messages. When
the take pipeline had already bound a malformed descriptor of the
connection, the hold returns its sequence, and the walk names it with
``LENGTH`` whatever fault started it. Such a walk reports nothing on
``m_error``, because the take pipeline reported the descriptor. The unbound
send descriptors and the activated read items are then popped from the
take pipeline's lists one at a time. A receive lookup from admission that
was taken before the fault can still hit a descriptor that the walk then
flushes. Admission must therefore drop packets of a connection in error by
its context state, as the specification requires, and not rely on the
cache.

Lookups and consumes of a connection are held on the receive side from the
cycle the engine takes a fault, a command, a malformed descriptor from the
take pipeline or a descriptor beat with an error of that connection until
the operation ends. Builder lookups taken over the same span miss. A
receive lookup taken after one of them therefore misses, because the receive walk comes near the end of
the flush and would otherwise find the descriptor still cached. Lookups of
other connections go on.

Destroy runs the same walk with no completions, marks the queue state free
and then waits until every descriptor read that was in flight when the
command started has returned its last beat. The command then completes.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Wrapper and macro class
   * - Queue state
     - ``CONN_COUNT`` x 344
     - ``vtr_ram_1p``, SRAM
   * - Take state
     - ``CONN_COUNT`` x 91
     - ``vtr_ram_1r1w``, SRAM
   * - Bind sequence copy
     - ``CONN_COUNT`` x 16
     - ``vtr_ram_1r1w``, SRAM
   * - Receive done index, two copies
     - 2 x ``CONN_COUNT`` x 16
     - ``vtr_ram_1r1w``, SRAM
   * - Send completion fields
     - 2,048 x 128
     - ``vtr_ram_1p``, SRAM
   * - Send descriptor bodies
     - 2,048 x 232
     - ``vtr_ram_1r1w``, SRAM
   * - Send list links
     - 2,048 x 14
     - ``vtr_ram_1r1w``, SRAM
   * - Bindings of send descriptors and read work
     - 2,048 x 40, 1,024 x 24
     - ``vtr_ram_1r1w``, SRAM
   * - Read work store
     - 1,024 x 240
     - ``vtr_ram_1r1w``, SRAM
   * - Activated read list links
     - 1,024 x 10
     - ``vtr_ram_1r1w``, SRAM
   * - Take answers, malformed descriptors and stale activations
     - 8 x 274, 2 x 8 x 20, 8 x 10
     - ``vtr_fifo`` in flops
   * - Message map
     - 512 x 8 x 52
     - ``vtr_ram_1r1w``, SRAM
   * - Receive cache state words
     - ``CONN_COUNT`` x 193
     - ``vtr_ram_1r1w``, SRAM
   * - Receive cache pages
     - 32,768 x 10
     - ``vtr_ram_1p``, SRAM
   * - Receive cache shared descriptors
     - 1,024 x 202
     - ``vtr_ram_1r1w``, SRAM
   * - Receive cache own descriptors
     - ``CONN_COUNT`` x 202
     - ``vtr_ram_1r1w``, SRAM
   * - Receive cache free entries and pages
     - 2 x 1,024
     - flops
   * - Send and read free lists
     - 2,048 x 11, 1,024 x 10
     - ``vtr_fifo`` in RAM
   * - Fetch queue
     - ``CONN_COUNT`` x 12
     - ``vtr_fifo`` in RAM
   * - Send read cookies
     - 8 x 50
     - flops
   * - Receive ring state
     - ``CONN_COUNT`` x 123
     - ``vtr_ram_1r1w``, SRAM
   * - Receive read cookies
     - 16 x 52
     - flops
   * - Receive beat buffer
     - 64 x 384
     - ``vtr_ram_1r1w``, SRAM
   * - Receive retry and park queues
     - 2 x ``CONN_COUNT`` x 12
     - ``vtr_fifo`` in RAM
   * - Doorbell indices
     - 2 x ``CONN_COUNT`` x 16
     - ``vtr_ram_1r1w``, SRAM
   * - Doorbell, wake-up, park and receive recheck queues
     - ``CONN_COUNT`` x 12, 15, 12 and 15
     - ``vtr_fifo`` in RAM
   * - Doorbell flags, two copies
     - 2 x ``CONN_COUNT`` / 16 x 48
     - ``vtr_ram_1r1w``, SRAM
   * - Wake-up and recheck queued flags
     - 2 x ``CONN_COUNT`` / 32 x 32
     - ``vtr_ram_1r1w``, SRAM named at full size
   * - Flag rows written since reset
     - ``CONN_COUNT`` / 16 + 2 x ``CONN_COUNT`` / 32
     - flops

After reset the unit clears the queue state, the take state and its bind
sequence copy, the receive ring state, the receive done index, the map and
the receive cache's state words, one address a cycle for ``max(CONN_COUNT,
MAP_SETS, RECV_SETS)`` cycles, and fills both free lists beside it, one slot a
cycle. It then raises
``init_done``. Every input is held off until then.

Ports
-----

``W`` is ``$clog2(CONN_COUNT)``. Every stream is valid/ready and a field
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
     - clock, synchronous reset, sweep finished
   * - ``cfg_send_credit``, ``cfg_recv_credit``
     - in
     - 7, 7
     - ``DESC_CREDIT`` bits 6:0 and 22:16
   * - ``s_cmd_*``
     - in
     - op 2, conn W, gen 8, sq_base 64, sq_log 4, rq_base 64, rq_log 4,
       send_cq 10, recv_cq 10
     - op 0 create, 1 destroy, 2 move to error
   * - ``m_cmd_done_valid``, ``m_cmd_done_status``
     - out
     - status 2
     - one pulse per command when it is complete; status 0 done, 1 the
       connection was not created
   * - ``s_db_*``
     - in
     - recv 1, conn W, index 16
     - send (0) or receive (1) queue doorbell
   * - ``db_ignored``
     - out
     -
     - pulse per ignored doorbell
   * - ``m_desc_ar_*``
     - out
     - addr 64, bytes 9, cookie 8
     - descriptor read, to the host port's desc client
   * - ``s_desc_r_*``
     - in
     - cookie 8, data 512, last, error
     - its beats
   * - ``m_wake_*``
     - out
     - conn W, cause 3
     - ``DOORBELL`` or ``READ_REQ`` wake-up to the pacer
   * - ``s_sdesc_*``
     - in
     - conn W, gen 8, seq 16, take, first_psn 24, send_seq 16, read_seq 16
     - builder lookup
   * - ``m_sdesc_*``
     - out
     - hit, read_response, opcode 8, length 32, laddr 64, lkey 32, raddr 64,
       rkey 32, msg_id 16, first_psn 24
     - its answer; for a read response ``laddr``/``lkey`` are the source and
       ``raddr``/``rkey`` the echoed sink
   * - ``s_rdesc_*``
     - in
     - conn W, gen 8, seq 16
     - admission lookup of a receive descriptor
   * - ``m_rdesc_*``
     - out
     - hit, addr 64, key 32, length 32
     - its answer
   * - ``s_rslot_*``
     - in
     - conn W, gen 8, expected, psn 24, msg_id 32, key 32, vaddr 64, len 32,
       sink_key 32, sink_vaddr 64
     - responder slot request from admission
   * - ``m_rslot_*``
     - out
     - granted, slot 10
     - its answer
   * - ``s_rdesc_consume_*``
     - in
     - conn W, gen 8, seq 16, byte_count 32
     - receive completion from the ACK engine
   * - ``s_rwork_activate_*``
     - in
     - conn W, gen 8, rslot 10
     - read work made visible
   * - ``s_sdesc_retire_*``
     - in
     - conn W, gen 8, seq 16, count 16, reads 16
     - messages acknowledged, ``[seq, seq + count)``, and READs answered
       since the previous request
   * - ``s_tx_fault_*``
     - in
     - conn W, gen 8, seq 16, status 8
     - builder fault on message ``seq``
   * - ``s_ack_fault_*``
     - in
     - conn W, gen 8, seq 16, status 8
     - ACK engine fault on message ``seq``
   * - ``s_rx_fault_*``
     - in
     - conn W, gen 8, status 8
     - receive-side fault, no message named
   * - ``m_cqe_*``
     - out
     - conn W, gen 8, cq 10, recv, opcode 8, status 8, wr_id 64,
       byte_count 32, ring_index 16
     - completion to write, in posting order per ring; opcode in CQE coding
   * - ``m_error_*``
     - out
     - conn W, gen 8, status 8
     - the unit moved the connection to error (host read error)
   * - ``s_query_*``
     - in
     - conn W
     - done-index query, one at a time
   * - ``m_query_*``
     - out
     - sq_done 16, rq_done 16
     - its answer

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``CONN_COUNT``
     - 4096
     - connections
   * - ``MAP_SETS``, ``MAP_WAYS``
     - 512, 8
     - message map, at least two ways
   * - ``RECV_SETS``, ``RECV_WAYS``
     - 256, 4
     - receive cache, whose shared entries number their product
   * - ``COOKIES``
     - 8
     - descriptor reads in flight, at most 16
   * - ``SEND_SLOTS``, ``READ_SLOTS``
     - 2048, 1024
     - send slots and responder slots, powers of two, ``READ_SLOTS`` at
       most 1,024

Rules for verifiers
-------------------

- Nothing is accepted before ``init_done``, and a doorbell is accepted in
  every cycle after it.
- Wake-ups of one connection merge while they wait, so a connection gets at
  least one wake-up after each send descriptor fetched and after each
  activation, but not one for each.
- A descriptor read names only posted descriptors, at most 256 bytes, inside
  one ring lap and one 4 KiB page. Send reads keep ``fetch - done`` within
  ``DESC_CREDIT`` bits 6:0 and receive reads keep ``fetch - look`` within
  bits 22:16, except in error.
- A cookie is not reused before the last beat of its read.
- A take returns the items of a connection in the order given above, and
  every lookup of a bound sequence returns the same item, ``first_psn`` and
  message id until it is retired.
- A message retires only when a retire limit has passed it and every READ
  up to it has taken a credit. A READ takes one credit, and credits count
  the ``reads`` of the requests since the connection was created.
- Send completions of a connection come in ring order. A signaled
  descriptor gets one, an unsignaled one only with an error status. Receive
  completions come in ring order with the byte count of ``rdesc_consume``,
  or zero when flushed. Send and receive completions can pass each other.
- A consume taken before a fault, command or error beat of its connection
  completes with ``SUCCESS``, and one taken after it misses, because the
  walk has flushed the descriptor. Likewise a receive lookup taken after
  one of them misses.
- After an error every posted descriptor not yet completed completes with
  ``FLUSHED``, except the one named by the fault.
- ``rslot_alloc`` grants exactly when two slots are free, or one and the
  request is at the expected PSN.
- A destroy completes only when no descriptor read of the connection is in
  flight, and writes no completion.
- A receive descriptor is refused only while every shared entry is in use
  and its connection's own entry is busy, or when its connection would
  cache more than 225. A refused ring is read again at most once per entry
  freed after it stopped, and never while nothing is freed.
- A query is answered within eight cycles of the request when ``m_query``
  is ready. Its send done index lies between the count of send completions
  seen on ``m_cqe`` before the request (unsignaled ones before them
  included) and the count of send descriptors whose outcome is decided by
  then (retired, flushed or named by a fault), and likewise for receive
  descriptors. At rest both equal the decided counts exactly.

Tests
-----

The unit bench (``dv/wq_fetch``) drives every port from models of host
memory (reads answered with random latency, interleaved across reads, random
ready and optional error beats), the builder, admission and the ACK engine.
A reference model written from this note predicts every lookup answer,
completion, wake-up, error report and slot decision, and checks every
descriptor read against the posted rings and the credit. The build uses 64
connections, 256 send slots, 32 responder slots, a 64 x 8 map and a
receive cache of 128 shared entries, so the map sets and the store fill.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``basic``
     - the reserved responder slot, then eight connections with random
       posts, ring wraparound, doorbells during service, ignored doorbells,
       takes, lookups, retires, receive lookups and consumes, read work
   * - ``errors``
     - builder, ACK engine and receive faults, host read errors, malformed
       descriptors and move-to-error, with flushes checked in ring order,
       faults, retires and consumes with a stale generation, commands on a
       free index; connections in error are destroyed and created again
   * - ``retire_reads``
     - READ credit in one retire request of six, so READs are held with
       later messages acknowledged and released by later credit while other
       connections retire. In twelve rounds a connection is destroyed and
       created again, alternately with credit left for READs not yet
       acknowledged and with a READ held behind the limit. Traffic goes on
       in steps of 500 cycles, at most seven, until some connection is in
       the state its round needs. The test fails unless each of these cases
       occurred
   * - ``read_hold``
     - no READ credit for 15,000 cycles and fewer slot requests, none in
       the last 3,000, so READs stay held while read work behind them is
       acknowledged. The slots are then filled down to the reserved one,
       which fails unless every swept slot came free. Run against the design
       before the sweep, it fails
   * - ``read_errors``
     - error beats in about one R beat in seven, often before clean beats
       of the same read, whose descriptors must be dropped and read again;
       connections in error are destroyed and created again. Seeds 115 and
       132 have the error beat of a dropped receive read arrive after the
       clean beats of the read that replaced it, which decides the work id
   * - ``desc_read_error``
     - 32 rounds of four connections at once, each posting 1 to 4 send
       descriptors behind one doorbell while the host fails reads of some
       of them: every beat of those descriptors, only the first read that
       covers each, or every beat of every read that covers one. Each
       round checks that every descriptor completes once, with
       ``HOST_ERROR`` on the first that failed and the fields or the ring
       index alone as above, that no descriptor is read more than once
       after a failed read, and that the ring then stays quiet for 2,000
       cycles. The random tests check the same rules for every error beat
   * - ``recv_read_error``
     - 24 rounds of the same on receive rings, whose reads the host fails
       every time or only the first time. Every descriptor must complete
       once with ``FLUSHED``, with a zero work id when its last read failed,
       no descriptor may be read more than once after a failed read, and
       the ring must then stay quiet. Before reads of a flushing ring kept
       their descriptors, the rings whose reads always fail were read again
       every 31 to 40 cycles without end
   * - ``stale_fault``
     - seeds 26, 53 and 60 of ``errors``, on which a take meets a transmit
       fault of an old generation and misses
   * - ``read_errors_late_lookup``
     - the same on seeds 15 and 40, on which a receive lookup taken after a
       host read error hit a descriptor that the walk then removed, before
       lookups were held during the walk (team simulator)
   * - ``errors_held_take``
     - ``errors`` on seed 9, on which a take arrived while the engine served
       a fault that named an older generation of its connection, and missed
       as every builder lookup over that span does. The model accepts such
       a miss, but when read work was queued a wake-up of the connection
       must follow within 64 cycles of the end of the hold. Without the
       take's own wake-up this seed fails that check. On seed 132 a lookup
       of a bound message misses over such a span, which the model also
       accepts
   * - ``destroy``
     - destroy with descriptor reads outstanding (150 to 400 cycles of host
       latency), then create again; old data must not reach the new
       incarnation
   * - ``reset``
     - reset in mid-traffic, a command offered in the first cycle after
       reset, traffic again
   * - ``crowd``
     - all 64 connections at once with the largest credits and a take
       offered every cycle
   * - ``crowd_errors``
     - the same with takes every sixteen cycles on average, so the send slots
       run out, and with error beats on the later beats of reads (30 per
       mille), so an error beat often follows a descriptor of its read that
       found no place. It fails unless that happened, and it fails on the
       design that ignored such an error beat
   * - ``hang``
     - the pacer takes no wake-up for 8,000 cycles, then the completion
       unit also takes no CQE for 8,000 cycles, while traffic goes on; every
       doorbell must be taken within two cycles, and everything completes
       after both resume

In every test a register block model also queries a random connection
about every eight cycles, with random ready on the answer, and checks the
bounds above and that the indices never go back. Queries of a connection
that a lookup in flight, a destroy or a malformed descriptor holds in the
model are counted as skipped. After the last drain every created connection
is queried at rest and must match the model exactly, and ``reset`` offers a
query in the first cycle after reset, which must wait for the sweep and
answer zero. A query answer took at most 12 cycles from request to
handshake, random ready included (``make test T=wq_fetch_``). With the
forwarding from the working copy removed, the bench failed on the lower
bound in Verilator in ``wq_fetch_errors`` (all three seeds),
``wq_fetch_basic`` seed 1 and ``wq_fetch_hang`` seed 2, so it sees a stale
answer.

A small bench (``vtr_wq_queues_tb``, test ``wq_fetch_queues``) drives the
doorbell capture and the wake-up queue alone with random traffic on 8
connections for 200,000 cycles and checks them against reference models,
including about 2,400 doorbells that meet the pop of their connection. Its
drops hold the connection in the cycle before, as the engine does.

Two further benches (``vtr_wq_doorbell_tb`` and ``vtr_wq_wake_tb``, tests
``wq_fetch_doorbell`` and ``wq_fetch_wake``) check each queue alone against
a reference model of the connections waiting, in order, with their flags
and indices, on 64 and 128 connections. They run 60 segments of 400
cycles, each with its own offered rate (30, 70 or 100%), pop rate and
spread: any connection, two connections of one row, or one connection.
The doorbell bench also drops connections under the engine's rules, and
drops twice in one row with no doorbell-free cycle between, which the
capture merges into one held clear (47 times on seed 1). Each
bench starts from a random RAM state, resets twice in mid-traffic, offers
an operation (and for the doorbell a drop) in the first cycle after every
reset, and checks that nothing is offered in that cycle and that a drop
there finds no flag set. A last phase offers one operation in every cycle
for 4,000 cycles. The results on seed 1 in the simulator (``make test
T=wq_fetch_doorbell`` and ``T=wq_fetch_wake``) are below.

.. list-table::
   :header-rows: 1

   * - Result
     - Doorbell
     - Wake-up
   * - Taken in 4,000 cycles of one a cycle
     - 4,000 (1.000 a cycle)
     - 4,000 (1.000 a cycle)
   * - Pops during those 4,000 cycles
     - 0
     - 0
   * - Operations taken
     - 19,478
     - 19,623
   * - Back to back on one connection, on one row
     - 6,697 and 4,017
     - 6,600 and 4,174
   * - Doorbells in the cycle of their connection's pop
     - 295
     -
   * - Drops, with a flag set
     - 223, 167
     -

Both fail unless each hazard case was reached. With the forwarding of the
row written last removed from a copy of the doorbell capture, seed 1
reported 6,660 failures, and with the drop's answer taken without the
update stage's row, 16. The four benches passed on seeds 1 to 100 in the
simulator (``make regress T='^wq_fetch_(doorbell|wake|rcache|queues)$'
REGRESS_SEEDS=100,1 SIM=sim``).

The receive cache bench (``vtr_wq_rcache_tb``, test ``wq_fetch_rcache``)
drives the cache alone with 64 connections, 32 shared entries and pages of
4 sequences in 4 slots (a span of 13) against a model of the runs and the
own entries, including the refusal of an insert in the three cycles after
a refused insert of its connection. It first builds the crossing: one
connection fills its span and is refused past it, other connections take
the remaining shared entries, connection ``a`` is then taken into its own
entry, its next descriptor is refused while the own entry is busy, and it
is taken into the shared entry that another connection's consume frees. It
then runs 40,000 random inserts in ring order, consumes, lookups, inserts
of another generation and passes, in stretches of 1,000 on two
connections, on eight, and on eight with fewer inserts, with a reset and
sweep halfway. It fails unless own entries were taken, hit and refused
and the span was reached at least ten times each. On seed 1 in the
simulator it made 11,656 inserts, 3,250 of them into own entries, refused
3,709 with the store full and 48 at the span, and hit own entries 3,894
times. With the forwarding of the page RAM's entry number removed from a
copy, seed 1 reported 395 failures, with the older forwarded state word
removed 22,242, with the own descriptor forwarding removed 141, and with
the held page write no longer forwarded to a read of its row 95.

A directed bench (``vtr_wq_recv_store_tb``) runs the unit on rounds of
posts, idle time and SENDs, on 64 connections with a receive cache of 128
shared entries, a credit of 16 and host latency of 20 cycles up to a
random bound of 40 to 340. Each round posts 16 receive descriptors on
every connection, waits 3,000 cycles with nothing freed, and then sends
one SEND every six cycles, connections in turn, each a lookup and a
consume. A SEND whose lookup misses is offered again 200 cycles later, as
after an RNR NAK. The connections are even-numbered, so their first
descriptors fell in the same half of the old cache's sets. It fails when
a descriptor is read between 1,000 and 3,000 cycles into the idle time,
when a round reads more descriptors again (reads that start below the end
of an earlier read of the ring) than it frees entries, and when a receive
completion is out of order or names the wrong descriptor.

.. list-table::
   :header-rows: 1

   * - Test
     - Connections
     - Also fails when
     - Before
     - After, seeds 1 to 3
   * - ``wq_fetch_recv_store``
     - 8, credits summing to the 128 shared entries
     - a SEND is refused, a descriptor is read again while idle, or a ring
       is not read up to its posts
     - 7 to 22 SENDs refused a round (seed 1)
     - no SEND refused, no read again, 16 reads a round
   * - ``wq_fetch_recv_unpark``
     - 12, credits summing to 192, so rings stop
     - no ring is read again
     - 138 to 142 reads in 2,000 idle cycles in rounds 1 to 3, 224 to 235
       reads again for 192 entries freed (seed 1)
     - no read while idle, 42 to 69 reads again in four rounds for 768
       entries freed

The "before" column is of the design with the set-associative cache and
the banked unpark credit. ``wq_fetch_recv_unpark`` passed on the unpark
credit alone, before the cache was rebuilt.

A small bench (``vtr_wq_map_tb``, test ``wq_fetch_map``) drives the message
map alone, 16 sets of 4 ways, with 40,000 random finds, inserts, removes
and retires over about twice as many keys as it has places, and checks
every answer against a model of the sets. It starts with two connections
whose fetched descriptors fill each other's ``MSG`` sets and checks that
both messages still find a way. It fails unless fetched descriptors were
refused with one way free, messages took the last way and READs were held
at least 100 times each. The map before the rule fails it on the first
refusal.

A second bench (``vtr_wq_fetch_rate_tb``, test ``wq_fetch_rate``) measures
the rates on directed traffic: 16 connections with 8 send and 8 receive
descriptors each, every operation offered as soon as the port allows, and
every completion counted. Takes are offered back to back and their answers
counted as they come, because the builder may have several lookups in
flight. The take rate is timed from the first offer to the last
acceptance, and every answer must come and hit. The last answer came 5
cycles after the last acceptance. The first half of the consumes runs while a send lookup is always
offered or in service, so the engine is never idle, and the second half
with the engine idle. It fails while any rate misses its target, and is
listed in ``dv/known_failing.tsv``. The figures of ``make test
T=wq_fetch_rate`` are the same in both simulators.

.. list-table::
   :header-rows: 1

   * - Operation
     - Cycles each
     - Target
   * - Doorbell, back to back
     - 1.00
     - 1
   * - Take, connections in turn
     - 1.00
     - 1
   * - Retired message, 8 per retire
     - 2.51
     - 1
   * - Receive consume, send lookups waiting
     - 1.06
     - 6
   * - Receive consume, connections in turn
     - 1.06
     - 6
   * - Receive descriptor inserted, cycles offered
     - 1.00
     - 1
   * - Receive descriptor, one connection at 1 us
     - 5.84
     - 6
   * - Receive lookup, back to back
     - 1.01
     - 6

The receive descriptor rows come from one more connection with 600 posted
receive descriptors and 333 cycles of host latency. Its ring is first read
up to the credit (64) with nothing else offered, and every insert of that
phase was taken in the cycle it was offered. Lookups then repeat until
they hit, and each hit is consumed beside them. The connection got 57.0
descriptors per host round trip with at most 11 reads in flight. At the
old largest credit of 32 it got 23.7, one every 14.06 cycles. The last
row offers 200 lookups of that connection back to back with every answer
taken at once. The figures are from the team simulator.

Every test runs on fixed seeds in Verilator and in the simulator, with the
bound checkers (``vtr_wq_fetch_chk`` and ``vtr_wq_recv_chk``) and the
library checkers. The receive side's checker asserts that a completion or
a recheck is never pushed into a full queue, that no consume is taken
during a walk, and that the engine has one receive operation at a time. The five
first tests passed on seeds 1 to 50 in Verilator and 1 to 9 in the
simulator before the doorbell capture was added. With it, every test passes
on the seeds of ``dv/wq_fetch/tests.tsv`` in both (``make test T=wq_fetch_``).
Every doorbell now counts as a check that it waited at most two cycles.
With the retire stream and the drop bit of a send read, before the
receive fetch was merged, every test of ``vtr_wq_fetch_tb`` then in the
list passed on seeds 1 to 12 in both simulators and on seeds 13 to 50 in
Verilator. After the merge the committed seeds pass in both.

With the receive side split out, each test also ran on seeds 4 to 11 in
the simulator, and ``read_errors`` on seeds 4 to 40. These runs found a
race in the bench: it entered error at a host read error beat although a
take of the same connection, taken before the beat, still waited for its
answer, and then expected the read work item of an emptied queue. The
model now applies such an error after the answer. They also found that
``retire_reads`` (simulator seed 7, Verilator seed 2 of the list) could
end without a destroy with READ credit left, so its rounds now wait for
that state. With both changes every one of these runs passed. On seeds
12 to 40 of ``read_errors`` the design before the split also failed seeds
15 and 40 on a receive lookup taken after a host read error that hit a
descriptor the walk then flushed, which the walk hold now prevents.

With the receive fetch, every test passed on its committed seeds in both
simulators, and ``basic``, ``errors``, ``read_errors``, ``retire_reads``,
``read_hold``, ``destroy``, ``reset``, ``crowd`` and ``hang`` passed on seeds
4 to 15 in the simulator, ``errors``, ``read_errors``, ``destroy``,
``crowd``, ``reset`` and ``basic`` on seeds 16 to 27, and ``errors``,
``read_errors``, ``crowd``, ``retire_reads`` and ``hang`` on seeds 28 to 40.
The last set ran on the design as committed, and the first two while the
check for a second read after a whole one and the drop of reads at a
create were being fixed. Seed 26 of ``read_errors`` and seed 13 of
``retire_reads``, listed as failing on the design before the receive fetch,
passed. Seed 1 of ``crowd``
refused 115 inserts for full sets, each winding its ring back, and the
cache refused 116 inserts behind them. Seed 1 of ``read_errors`` had 101
first error beats on receive reads, wound 88 rings back at the head of the
read order and completed 518 descriptors at once with ``FLUSHED``. The bound
checker of the receive fetch (``vtr_wq_rfetch_chk``) asserts that its retry,
park, wind-back and read order queues never refuse and that a read never
takes a busy cookie.

With the take pipeline, every test passed on its committed seeds in both
simulators (``make test T=wq_fetch_``). Its bound checker
(``vtr_wq_take_chk``) asserts that the answer, malformed descriptor and
free queues never refuse, that no two operations of one connection are in
stages B to D at once, and that the engine never withdraws an operation.
The unit checker now allows up to eight lookups open instead of one. The
first runs on the take pipeline found three faults, each fixed: the
engine's answer registers were overwritten by appends of other
connections before the engine read them, so a walk freed a slot twice;
an activation taken by the engine reached the lists a few cycles after a
lookup that the model ordered after it, which is why activations now go
straight to the take pipeline; and a lookup could hit read work that the
retire being served was about to sweep, which is why lookups of a
connection wait while its retire runs.

Every unit row then ran on seeds 1 to 20 in the simulator (``make regress
T=^wq_fetch_ REGRESS_SEEDS=20,1``): 259 runs passed, the 20 of
``wq_fetch_rate`` failed as listed, and ``crowd_errors`` seed 4 failed its
coverage condition, with 64 descriptors read again and no error beat after
a drop. Its takes now come every sixteen cycles instead of eight, so more
descriptors find the send slots used up, and seeds 1 to 20 of
``crowd_errors`` then passed with 3 to 20 such error beats each. Seed 4 is
a committed seed.

Wake-ups of a connection can merge, so the bench checks that a connection
gets a wake-up after its last doorbell and after its last activation, and
that it never gets more ``READ_REQ`` wake-ups than activations.
Coverage of the unit's files in Verilator on the test list (``make
coverage T=wq_fetch_``), with the receive side split out, is 99.5% of
lines and 85.4% of branches. ``vtr_wq_fetch.v`` alone has 99.3% and
78.7%, ``vtr_wq_recv.v`` 99.4% and 77.9%, and ``vtr_wq_rcache.v`` 100% of
both. The lines not reached are a retire or walk that finds no map entry,
the engine's default state, and the receive side's decode of a walk as a
cache operation, which a walk never is.

With the flags in RAM and the own cache entries, every row of
``dv/wq_fetch/tests.tsv`` passed on its committed seeds in both simulators
(``make test T=wq_fetch_ SIM=all``) but ``wq_fetch_rate``, which is listed
as failing, and every row passed on seeds 1 to 20 in the simulator
(``make regress T=^wq_fetch_ REGRESS_SEEDS=20,1 SIM=sim``), again but
``wq_fetch_rate``. The new benches also passed on seeds 1 to 30 in
Verilator, and ``basic``, ``errors``, ``crowd``, ``crowd_errors``,
``destroy``, ``reset`` and ``hang`` on seeds 1 to 10 there. At the top level ``top_smoke``, ``top_traffic``,
``top_commands``, ``top_reset_traffic`` and ``top_destroy_reads`` passed
on their committed seeds in the simulator, with the doorbell and wake-up
checkers bound. Other top-level rows and the Verilator top-level build
were not run. The runs of ``make test T=wq_fetch_ SIM=all`` followed by
``make coverage`` gave 99.8% of the
unit's lines and 98.7% of its branches. ``vtr_wq_doorbell.v``,
``vtr_wq_wake.v`` and ``vtr_wq_rcache.v`` each reached 100% of both. The
doorbell's merge of two held drops of one row was reached only after its
bench allowed two drops of one row with no doorbell-free cycle between
them.

With the receive cache rebuilt as a shared store and the receive unpark
credit, every row of ``dv/wq_fetch/tests.tsv`` passed on seeds 1 to 30 in
the simulator (``make regress T='^wq_fetch' REGRESS_SEEDS=30,0``) but
``wq_fetch_rate``, which is listed, and ``errors`` seed 9, which passed
once the model accepted a take missed over a fault's span (see
``errors_held_take``). Every row then passed on its committed seeds in
both simulators. At the end of every ``vtr_wq_fetch_tb`` run on the
committed seeds, every shared entry and page of the cache was free again.
Coverage in Verilator on the committed seeds (``make test T=wq_fetch_
SIM=verilator COVERAGE=1``, then ``make coverage``) was 99.8% of the
unit's lines and 98.2% of its branches. ``vtr_wq_rcache.v`` and
``vtr_wq_recv.v`` reached 100% of both, and ``vtr_wq_rfetch.v`` 100% of
lines and 98.2% of branches.

With reads of a flushing receive ring kept and the take's wake-up after a
held miss, every row passed on seeds 1 to 30 in the simulator but
``wq_fetch_rate``, which is listed. The random error rows (``errors``,
``read_errors``, ``recv_read_error``, ``crowd_errors`` and
``desc_read_error``) then failed three runs of seeds 1 to 150, each on the
bench's model (see ``read_errors`` and ``errors_held_take``). Once the model
was mended, all 750 runs passed (``make regress
T='^wq_fetch_(errors|read_errors|recv_read_error|crowd_errors|desc_read_error)$'
REGRESS_SEEDS=150,0``), and every row of the main bench and the receive
store bench passed on its committed seeds in both simulators.

Synthesis
---------

The unit with the take pipeline was synthesized once at full size
(``make synth TOP=vtr_wq_fetch SYNTH_DIR=build/synth/vtr_wq_fetch
JOBS=2``).

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - Cells
     - 532,614, of them 113,568 registers
   * - Area
     - 570,241 um2, of it 415,878 um2 in 124 ``fakeram7_2048x39``
   * - Slack at 3,000 ps, layout estimate
     - +97.7 ps
   * - Slack at 3,000 ps, unbuffered nets
     - -505.5 ps

Its worst path is the receive fetch's, from its operation's connection
register to the retry queue's ready. The take pipeline's worst path, from
its wake-up connection register to the wake-up queue's count, has 143.2 ps
to spare. The area and the register count are about twice those of the run
before the take pipeline, and we have not yet traced which arrays take the
registers. The runs below are of earlier states of the unit.

We synthesized the unit alone at full size once, with the READ credit in
place and before the receive side was split out (``make synth
TOP=vtr_wq_fetch SYNTH_DIR=build/synth/vtr_wq_fetch``).

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - Cells
     - 132,215, of them 23,832 registers
   * - Area
     - 218,817 um2
   * - Slack at 3,000 ps, layout estimate
     - +92.0 ps
   * - Slack at 3,000 ps, unbuffered nets
     - -871.8 ps

The layout estimate counts the buffers that layout adds to wide nets, and
the unbuffered figure does not, so we go by the first. Its worst path runs
from the send fetch index through the fetch size to ``is_end_reg``, in one
engine cycle. The unit has not been placed and routed on its own.

The receive side was then synthesized alone at full size (``make synth
TOP=vtr_wq_recv SYNTH_DIR=build/synth/vtr_wq_recv``).

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - Cells
     - 32,447, of them 7,460 registers
   * - Area
     - 39,320 um2
   * - Slack at 3,000 ps, layout estimate
     - +302.9 ps
   * - Slack at 3,000 ps, unbuffered nets
     - -3,921.1 ps

Its worst path in the layout estimate runs from the cache result through
the recheck queue's per-connection flags to the queue's count, not through
the way match. The worst unbuffered path starts at the walk's connection
register, which addresses a done-index RAM of 4,096 words. A run before
the per-connection hold gave +10.4 ps and -1,036.6 ps with 38,462 cells.

The whole unit was synthesized again at full size with the receive side,
the look index credit and the sweep behind a held READ (``make synth
TOP=vtr_wq_fetch SYNTH_DIR=build/synth/vtr_wq_fetch``).

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - Cells
     - 154,454, of them 29,963 registers
   * - Area
     - 263,842 um2
   * - Slack at 3,000 ps, layout estimate
     - +110.7 ps
   * - Slack at 3,000 ps, unbuffered nets
     - -4,188.3 ps

The worst path in the layout estimate is still the one from the send fetch
index through the fetch size to ``is_end_reg``.

With the pipelined map and the retire stream the same run gave the
following. The map's set RAM now has a read and a write port, and the
compare stage forwards from two write registers.

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - Cells
     - 176,070, of them 31,076 registers
   * - Area
     - 262,334 um2
   * - Slack at 3,000 ps, layout estimate
     - +16.5 ps
   * - Slack at 3,000 ps, unbuffered nets
     - -4,251.1 ps

The worst path in the layout estimate is the same one, now with 16.5 ps
to spare.

The receive fetch was synthesized alone at full size (``make synth
TOP=vtr_wq_rfetch SYNTH_DIR=build/synth/vtr_wq_rfetch``).

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - Cells
     - 12,967, of them 2,184 registers
   * - Area
     - 38,377 um2
   * - Slack at 3,000 ps, layout estimate
     - +5.4 ps
   * - Slack at 3,000 ps, unbuffered nets
     - -226.3 ps

Its worst path runs from the ring state RAM through the forwarding, the
credit and fetch size and the retry decision to the retry queue's ready.

The receive side was synthesized again with the insert client and the
lookup answer taken from the cache result (``make synth TOP=vtr_wq_recv
SYNTH_DIR=build/synth/vtr_wq_recv``): 29,518 cells, of them 7,510
registers, 57,027 um2, +223.6 ps of slack in the layout estimate and
-4,012.3 ps on unbuffered nets. Its worst path in the layout estimate still
runs from the cache result to the recheck queue's per-connection flags.
The whole unit with the receive fetch (``make synth TOP=vtr_wq_fetch
SYNTH_DIR=build/synth/vtr_wq_fetch``) has 165,878 cells, of them 31,912
registers, and 295,445 um2, with +5.3 ps of slack in the layout estimate
and -4,560.1 ps on unbuffered nets. Its worst path is now the receive
fetch's path to the retry queue above.

The whole unit was also synthesized at full size with the retire stream,
the drop bit of a send read and the receive fetch with whole reads, before
the receive fetch's latest changes (``make synth TOP=vtr_wq_fetch
SYNTH_DIR=build/synth/vtr_wq_fetch``).

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - Cells
     - 171,418, of them 33,034 registers
   * - Area
     - 292,906 um2
   * - Slack at 3,000 ps, layout estimate
     - +46.2 ps
   * - Slack at 3,000 ps, unbuffered nets
     - -4,369.8 ps

The worst path in the layout estimate is the receive fetch's, from the
ring state RAM to the read address. The worst path that ends in the
engine's registers has 311.6 ps to spare. By the synthesis's own count the
doorbell capture, with its 3 x ``CONN_COUNT`` flags and their decoders, is
the largest part of the logic.

The doorbell capture, the wake-up queue and the receive cache were
synthesized alone at full size with their flags and own entries in RAM
(``make synth TOP=vtr_wq_doorbell SYNTH_DIR=build/synth/vtr_wq_doorbell``,
and the same for ``vtr_wq_wake`` and ``vtr_wq_rcache``). The earlier
designs, with the flags in flops and no own entries, were synthesized the
same way from a file list naming their sources.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Registers
     - Area (um2)
     - Slack, layout estimate
     - Slack, unbuffered nets
   * - ``vtr_wq_doorbell``
     - 63,445
     - 13,321
     - 51,657
     - +34.8 ps
     - +302.3 ps
   * - ``vtr_wq_doorbell``, flags in flops
     - 123,152
     - 24,681
     - 57,425
     - +71.2 ps
     - +797.3 ps
   * - ``vtr_wq_wake``
     - 17,483
     - 4,516
     - 16,795
     - +217.6 ps
     - +230.6 ps
   * - ``vtr_wq_wake``, flags in flops
     - 37,622
     - 8,279
     - 18,771
     - +430.1 ps
     - +1,023.9 ps
   * - ``vtr_wq_rcache``
     - 31,381
     - 8,048
     - 118,298
     - +205.4 ps
     - +40.7 ps
   * - ``vtr_wq_rcache``, no own entries
     - 9,536
     - 2,685
     - 23,527
     - +404.6 ps
     - +992.1 ps

The doorbell capture's worst path runs from the update stage's row
register through the row forwarding and the queued flag to the connection
queue's count. Its remaining registers are mostly the live-value tables of
the two index RAMs and the connection queue, one flop per row of each. The
own entries add a 4,096 x 202 descriptor RAM (24 macros of 2,048 x 39 in
its two banks, 80,493 um2) and a 256 x 400 tag RAM (4 macros of 256 x 256)
to the receive cache, and most of its added registers are the descriptor
RAM's live-value table.

The whole unit was synthesized at full size with these changes (``make
synth TOP=vtr_wq_fetch SYNTH_DIR=build/synth/vtr_wq_fetch``), and the
design they were made on the same way from a file list naming its sources.

.. list-table::
   :header-rows: 1

   * - Result
     - Flags in RAM, own entries
     - Before
   * - Cells
     - 378,416
     - 440,640
   * - Registers
     - 81,763
     - 95,295
   * - Area
     - 560,934 um2
     - 475,268 um2
   * - Slack at 3,000 ps, layout estimate
     - +109.3 ps
     - +60.7 ps
   * - Slack at 3,000 ps, unbuffered nets
     - -476.7 ps
     - -492.5 ps

The area grows by the own entries' RAMs. The worst path in the layout
estimate runs from ``init_done_reg`` through the receive side's choice of
operation to the enable of the own entries' descriptor RAM, and before the
change it ran through the receive fetch to its retry queue's ready.

Not built
---------

- ``vtr_wq_fetch.v`` is a 2,332-line file that still holds the engine: send
  ring fetch and descriptor beats, retire with its stream and sweep,
  commands, faults and the flush walk. It should be split along those
  jobs, as the take pipeline (``vtr_wq_take``), the doorbell capture, the
  wake-up queue, the responder slots (``vtr_wq_rwork``), the receive side
  and the receive fetch were.
- The retire still runs in the engine. A retire streams its messages
  through the map one a cycle, but each request spends about 12 cycles in
  the engine around its stream, and a sweep behind a held READ takes one
  map access at a time, so retires of different connections do not
  overlap (2.51 cycles a message in ``wq_fetch_rate``, against 1).
- The map is set-associative with no overflow store, and no connection
  has map entries of its own. A take into a full set
  answers a miss and wakes the pacer, so the builder asks again until a
  message of that set is acknowledged, with no bound on the number of
  tries. It reads no host memory. A set can be filled by the bound
  messages of other connections, so a connection can wait on their
  acknowledgments. Bounding the wait needs an overflow store or entries of
  each connection's own, and neither is built.
- The receive cache with shared entries found through pages meets the
  clock alone (``make synth TOP=vtr_wq_rcache SDC=syn/unit_ports.sdc``)
  and within the whole design at 256 connections (``make pnr-synth
  TOP=vtr_top``). The work-queue fetch alone at full size has not been
  synthesized since the cache's free searches became trees. Its state words (``CONN_COUNT`` x 193) and page
  RAM (32,768 x 10) replace the sets and the own entries' tags, and its
  next free entry and page are held in registers loaded from search trees
  over 1,024 flops each. The lookup answer and the receive CQE now leave in the cycle of the
  cache result, so ``m_rdesc`` and ``m_cqe`` are driven from the
  descriptor RAM's output through multiplexers.
- A connection caches at most 225 receive descriptors, the span of its
  eight page slots, and a descriptor past that is refused although shared
  entries may be free.
- Lookups of one connection are taken one every three cycles, because an
  operation waits while one of its connection is in stage B or C instead of
  taking the list head forwarded from it.
- The receive credit (``DESC_CREDIT`` bits 22:16, at most 64) bounds one
  connection to 64 descriptors per host round trip, which meets one SEND
  every six cycles at 1 us of host latency with little margin (57.0
  descriptors per round trip in ``wq_fetch_rate``). Admission catching up
  after a stall takes one SEND every four cycles, faster than that, and a
  SEND whose posted descriptor is not cached yet is refused with RNR.
- The receive fetch inserts the reads in issue order across all
  connections, so a read that comes back late holds the inserts of the
  reads issued after it, on any connection.
- The doorbell and wake-up queues take their head into the output
  register only in cycles that no capture uses, so while an operation
  arrives in every cycle the engine is offered no new connection (0 pops
  in 4,000 such cycles in ``wq_fetch_doorbell`` and ``wq_fetch_wake``).
  A second update port, or a capture buffer that lets a waiting take go
  after a few cycles, would bound it. The subsystem never makes such a
  run, because the register block takes at least three cycles for a
  write.
- The doorbell capture's drop relies on two rules of the engine's
  sequence: ``drop_conn`` is held in the cycle before the drop, and a drop
  does not come while an earlier drop's clear still waits for a cycle with
  no doorbell. The bound checker asserts both.

Take and retire pipelines
~~~~~~~~~~~~~~~~~~~~~~~~~

The take and the retire were planned to leave the engine together, and the
plan was reviewed by working concrete cases through it (see
:doc:`../design_review`, "Review of the work-queue fetch's take and retire
pipelines"). The take pipeline is built as described under Send lookup and
take. It differs from the plan in these points:

- The send list links keep the class of the next slot (READ, SEND,
  malformed) beside the next slot, 2,048 x 14, and the take state keeps
  the class of the head, so the map operation is sent in the cycle the
  state is read. The SEND bit picks the message id.
- A malformed head is bound and answered with a miss, as before the split,
  and the take pipeline sets its error copy in the same write, so no later
  lookup hits it. The walk then finds it among the bound messages.
- No take index or list count is kept. A list is empty when its valid bit
  is clear, and the ring index of each descriptor is in its completion
  fields.
- An operation of a connection waits while one of that connection is in
  stage B or C instead of taking the new list head forwarded from stage D,
  so lookups of one connection are taken one every three cycles.
- Activations go straight to the take pipeline, not through the engine, so
  a lookup taken after an activation sees it, as before the split.
- Lookups of a connection wait while the engine serves a retire of it, so
  a lookup never sees read work that the retire is about to sweep.
- The map is not split into banks. The take pipeline and the engine share
  it, the take pipeline first, and the take pipeline takes no new lookup
  while an engine operation waits.

The retire pipeline of the plan is not built. Its points stand:

- The retire pipeline keeps the retire sequence, the limit, the READ
  credit, ``q_swept``, the send done index, the send CQ and copies of the
  generation and error state. Its messages go through the map one a cycle,
  each READ decided against the credit left by the messages ahead. After a
  held READ the operations behind it go on as sweep operations, which
  remove read work entries and free their slots and leave other entries
  alone. A retire of a connection with a retire in flight waits until that
  one has written its state.
- A message enters the map only while the CQE queue has room for it and
  for every completion still in flight, and the done index is written in
  the cycle each outcome is decided and its CQE pushed. A second copy of
  the done index, written with the first, is read only by the query.
- Commands, errors and the flush walk stay in the engine. From the cycle
  the engine takes a fault or a command of a connection, its retires are
  dropped, and the engine waits until the retire pipeline holds no
  operation of it, counting a retire until its CQE is pushed and its done
  index written.
- The reset sweep clears the retire RAM with the others.
- Every step must keep both READ floods and ``top_recovery`` on seeds 1 to
  6 passing.
