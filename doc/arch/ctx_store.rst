Context store
=============

The context store (``vtr_ctx_store``) keeps three records for every
connection: the configuration, the requester record and the responder
record. Each record type lives in its own SRAM indexed by the local
connection index. Requester and responder records that are in use also sit
in a 64-line fully associative cache, and every locked read-modify-write goes
through that cache. Configuration records never enter the cache.

Several clients share the store, each with its own request port, writeback
port and response port. The store has two pipelines. The record pipeline serves
requester and responder records and configuration writes, and the
configuration pipeline serves configuration snapshots. Each takes one
request per cycle from its own arbiter, so in one cycle the store can accept
a record request from one client and a configuration snapshot from another.
Neither pipeline stalls. A request that cannot proceed (a lock on a locked
record, or a lock miss with every line locked) is parked at its client and
retried later.

Operations
----------

Every request names an operation, a record type, a connection index and a
generation.

.. list-table::
   :header-rows: 1

   * - Operation
     - Record
     - Effect
     - Response
   * - snapshot
     - configuration
     - reads the configuration SRAM in the configuration pipeline
     - record and mismatch flag
   * - snapshot
     - requester, responder
     - reads the cache line on a hit, the record SRAM on a miss
     - record and mismatch flag
   * - lock
     - requester, responder
     - takes the lock and returns the record, filling a line on a miss
     - record and mismatch flag
   * - writeback
     - configuration
     - writes the whole configuration record and its generation copy
     - none
   * - writeback
     - requester, responder
     - writes the locked line, marks it dirty and frees the lock
     - none
   * - release
     - requester, responder
     - frees the lock and leaves the data unchanged
     - none

The mismatch flag is set when the request's generation differs from the
connection's generation as read in the same pass. A configuration snapshot
compares with the generation field of the record it reads. A snapshot or
lock of a requester or responder record compares with the generation copy,
a RAM of one generation per connection that every configuration write
updates in stage L. A
lock answered with the mismatch flag holds no lock, so its client must not
write it back. Its data is the record as it stood when the lock took
effect, and another client can lock and write back the record before this
answer is taken from the response port. Writebacks and releases do not
check the generation, because the lock they end was granted under a
matching one.

A lock on a configuration record, and a release of one, are not allowed. The
store treats the first as a configuration snapshot and the second as no
operation, and the checker flags both.

Records are returned in the low bits of the 512-bit response data, and the
bits above the record are zero.

Creating a connection
---------------------

The command path creates a connection by writing its configuration with the
new generation, then locking the requester and responder records with that
generation and writing back their initial values. A lock taken under the old
generation before the configuration write is still served in order, and the
command path's own lock waits for its writeback.

Record pipeline
---------------

The record pipeline has three stages. Request acceptance is stage A, the tag lookup
and every change of tag state is stage L, and the data stage is stage R. A
response enters its client's response FIFO at the end of stage R, so it is
valid on the response port two cycles after stage L at the earliest.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - A
     - picks one request among the clients and registers it
   * - 1
     - L
     - compares the tags, picks a victim, updates valid, tag, lock and dirty
       bits, issues the RAM reads and writes the generation copy
   * - 2
     - R
     - takes the read data through the bypasses, checks the generation,
       writes the cache data RAM, the evicted record and the configuration
       SRAM, undoes a lock on a generation mismatch and pushes the response
   * - 3
     - out
     - the response is valid on the response port if its FIFO was empty

Stage A
~~~~~~~

Each client offers at most one candidate, from one of three classes. A
single round-robin pointer serves every class, and the highest class with a
candidate wins.

1. A writeback or release at the client's writeback port, or else one at
   its request port.
2. The client's parked lock, once it has been woken.
3. A snapshot or lock of a requester or responder record at the request
   port, if the client has no parked lock, has a free response credit, and
   has no lock in stage L.

A configuration snapshot at the request port never enters these classes. It
is a candidate of the configuration pipeline under the same conditions as
class 3 (see below).

A request from the port is accepted (``s_req_ready``) in the cycle it wins
in either pipeline, and one from the writeback port (``s_write_ready``) in
the cycle it wins class 1. A parked lock that wins leaves its parking slot
and enters stage L again.

Each client has ``RESP_DEPTH`` credits (default 4), one per entry of its
response FIFO, shared by both pipelines. A credit is taken when a snapshot
or lock is accepted at the port and returned when its response is accepted at the response port, so a
parked lock keeps its credit and the FIFO never overflows.

A client with a lock in stage L is not offered in class 3 because that lock
may park there, and a later snapshot or lock from the same client must not
overtake it. Its writebacks and releases are still offered, since a parked
client may hold other locks that it has to return.

Writeback port
~~~~~~~~~~~~~~

A request must hold its valid and fields until it is accepted, so a lock
offered at the request port cannot be withdrawn. A client that keeps several
locks in flight would otherwise have to hold the writeback of an earlier
lock behind its next lock offer, and that offer waits as long as other
clients' writebacks and a full response credit keep class 3 out. The
writeback port is a second request lane for writebacks and releases of
requester and responder records, so a lock offer never blocks its own
client's writeback.

* A writeback at the writeback port is in class 1 whatever the client
  offers at its request port, and is accepted within ``CLIENT_COUNT - 1``
  cycles.
* When a client offers a writeback at both ports, the writeback port is
  taken first.
* A lock or snapshot at the request port takes no response credit in a
  cycle in which the store accepts the client's writeback port.
* The configuration pipeline can accept a configuration snapshot from the
  client's request port in the cycle that the record pipeline accepts its
  writeback port. The writeback pushes no answer, so the response FIFO
  still takes one push a cycle.

Configuration writes stay on the request port. The register block, the
receive parser and the builder's snapshot and ACK clients hold at most one
lock at a time and tie their writeback ports off.

Stage L
~~~~~~~

The connection index and record type are compared against all 64 tags. The
result selects one of the following actions.

.. list-table::
   :header-rows: 1

   * - Request
     - Condition
     - Action in stage L
   * - configuration write
     -
     - write the generation copy
   * - snapshot
     - hit
     - read the line, read the generation copy
   * - snapshot
     - miss
     - read the record SRAM, read the generation copy
   * - lock
     - hit, unlocked
     - set the lock bit, read the line, read the generation copy
   * - lock
     - hit, locked
     - park
   * - lock
     - miss, an unlocked line exists
     - allocate the victim line (new tag, valid, locked, clean), read the
       victim's data, read the record SRAM, read the generation copy
   * - lock
     - miss, every line locked
     - park
   * - writeback
     - hit (always, as the line is locked)
     - clear the lock bit, set the dirty bit, wake matching parked locks
   * - release
     - hit (always)
     - clear the lock bit, wake matching parked locks

All changes to valid, tag, lock and dirty bits take effect at the end of
stage L, so the request that follows in the next cycle sees them. This is
what keeps two locks of one record apart, with no comparison between stages.

The victim is the first invalid line if there is one. Otherwise it is the
first unlocked line at or after a rotating pointer, which then moves past the
chosen line. A locked line is never a victim. The victim's data is written to
its record SRAM in stage R only when the line was valid and dirty.

Stage R
~~~~~~~

The cache data RAM is written only in stage R, either with the fill data of a
lock miss or with the data of a writeback. Evicted records are written to
their record SRAM only in stage R. The configuration SRAM is written only in
stage R, because its one port belongs to the configuration pipeline's reads
in every other cycle (see below).

A lock granted in stage L whose generation turns out not to match in stage R
has its lock bit cleared at the end of stage R, and parked locks on the same
record are woken. A line filled by such a lock stays valid and clean.

Bypasses
~~~~~~~~

The RAMs return old data when a read and a write of one address fall in the
same cycle. Two bypasses cover the cases where this can happen. Each
compares in stage L and registers the write data, and the registered copy
replaces the RAM output in stage R.

* Cache data RAM. A line read in stage L in the cycle that stage R writes the
  same line takes the stage R write data. This forwards a writeback to a lock
  of the same record that enters stage L in the next cycle, so the waiting
  lock gets the written-back value without an SRAM read. It also covers a
  snapshot of a line that is being filled and the eviction of a line whose
  writeback is being written.
* Record SRAMs. A record read in stage L in the cycle that stage R writes the
  same record as an eviction takes the evicted data. This covers a snapshot
  or lock miss on a record evicted one cycle earlier.

A read issued one cycle or more after a write sees the write in the RAM
itself, so no other bypass exists. The generation copy is written and read
only in stage L, one request a cycle, so it needs none either.

Parking and waking
~~~~~~~~~~~~~~~~~~

Each client has one parking slot that holds the lock's record type,
connection index and generation. A parked slot is woken at the end of a cycle
in which a writeback or release of its record passes stage L.

A generation mismatch undo in stage R frees a lock taken one cycle earlier,
so the only lock that can be waiting on it is one that parks in stage L in
that same cycle. Such a slot is woken at once. A slot parked for a miss with
every line locked is woken by any writeback, release or undo, whatever record
it names. A woken slot competes in class 2 of stage A and, if
the record is still locked when it reaches stage L again, parks again.

Configuration pipeline
----------------------

The configuration pipeline (``vtr_ctx_config``) has the same three stages
as the record pipeline, so an answer reaches the response FIFO the same
number of cycles after acceptance in either pipeline.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - A
     - picks one configuration snapshot among the clients, round-robin
   * - 1
     - L
     - reads the configuration SRAM
   * - 2
     - R
     - checks the generation field and pushes the response
   * - 3
     - out
     - the response is valid on the response port if its FIFO was empty

A client is a candidate when it offers a configuration snapshot, has no
parked lock, has a free response credit, and has no lock in stage L of the
record pipeline. These are the conditions of class 3, and they keep each
client's answers in the order of acceptance. A client's port takes one
request a cycle and both pipelines are equally long, so the two pipelines
never push an answer for one client in the same cycle.

Configuration writes go through the record pipeline. A write accepted in
cycle ``w`` updates the generation copy in stage L (cycle ``w + 1``) and the
configuration SRAM in stage R (cycle ``w + 2``). The SRAM has one port, so
the configuration pipeline accepts nothing in cycle ``w + 1``, while the
write is in stage L, and no snapshot reads in cycle ``w + 2``. This gives
the ordering below.

* A configuration snapshot accepted in cycle ``w`` or earlier returns the
  record before the write.
* No configuration snapshot is accepted in cycle ``w + 1``.
* A configuration snapshot accepted in cycle ``w + 2`` or later returns the
  record after the write.

A lock or snapshot of a requester or responder record accepted in cycle
``w + 1`` or later is checked against the new generation, as before the two
pipelines were split.

Timing of one record's lock loop
--------------------------------

A lock accepted in cycle 0 reaches stage L in cycle 1 and its response is
valid in cycle 3. A writeback accepted in cycle ``w`` frees the lock at the
end of cycle ``w + 1``. A second lock of the same record accepted in cycle
``w + 1`` reads the line in stage L in cycle ``w + 2`` while the writeback's
data is written, so it is bypassed, and its response is valid in cycle
``w + 4``. A client that writes back ``k`` cycles after the response becomes
valid can therefore lock one record every ``4 + k`` cycles, which gives the
receive path two cycles of its own in a six-cycle packet slot. A second lock
that was already parked is woken at the end of cycle ``w + 1``, wins stage A
in cycle ``w + 2`` and reads the line in cycle ``w + 3``.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Wrapper
     - Accesses per cycle
   * - configuration SRAM
     - ``CONN_COUNT`` x 512
     - ``vtr_ram_1p``
     - one read in the configuration pipeline's stage L, or one write in the
       record pipeline's stage R
   * - generation copy
     - ``CONN_COUNT`` x 8
     - ``vtr_ram_1r1w``
     - read or write in the record pipeline's stage L
   * - requester SRAM
     - ``CONN_COUNT`` x 448
     - ``vtr_ram_1r1w``
     - read in stage L, eviction write in stage R
   * - responder SRAM
     - ``CONN_COUNT`` x 320
     - ``vtr_ram_1r1w``
     - read in stage L, eviction write in stage R
   * - cache data
     - 64 x 448
     - ``vtr_ram_1r1w``
     - read in stage L, write in stage R
   * - tags
     - 64 x (valid, record type, index, lock, dirty)
     - flops
     -
   * - response FIFOs
     - ``RESP_DEPTH`` x 513 per client
     - ``vtr_fifo`` in flops
     -

At the default size the three record SRAMs hold about 5 Mbit and map to the
platform's one-port RAMs and register files through the wrappers. The cache
data RAM maps to register files.

Reset and initialization
------------------------

Reset clears the tags, the parking slots, the credits and the response
FIFOs. After reset falls, the store writes zero to every entry of the three
record SRAMs and the generation copy, one index per cycle, and then raises ``init_done``. No request is
accepted before ``init_done``. The cache data RAM is not cleared, because
every line is invalid after reset.

Ports
-----

``N`` is ``CLIENT_COUNT`` and ``W`` is ``$clog2(CONN_COUNT)``. Per-client
fields are packed with client 0 in the low bits.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Meaning
   * - ``clk``
     - 1
     - in
     - clock
   * - ``rst``
     - 1
     - in
     - synchronous reset, active high
   * - ``init_done``
     - 1
     - out
     - initialization sweep finished
   * - ``s_req_valid``
     - N
     - in
     - request valid
   * - ``s_req_ready``
     - N
     - out
     - request accepted
   * - ``s_req_op``
     - 2N
     - in
     - operation (``VTR_CTX_OP_*``)
   * - ``s_req_rec``
     - 2N
     - in
     - record type (``VTR_CTX_REC_*``)
   * - ``s_req_conn``
     - W N
     - in
     - connection index
   * - ``s_req_gen``
     - 8N
     - in
     - generation
   * - ``s_req_data``
     - 512N
     - in
     - writeback data, record in the low bits
   * - ``s_write_valid``
     - N
     - in
     - writeback port valid
   * - ``s_write_ready``
     - N
     - out
     - writeback accepted
   * - ``s_write_op``
     - 2N
     - in
     - ``VTR_CTX_OP_WRITEBACK`` or ``VTR_CTX_OP_RELEASE``
   * - ``s_write_rec``
     - 2N
     - in
     - ``VTR_CTX_REC_REQ`` or ``VTR_CTX_REC_RSP``
   * - ``s_write_conn``
     - W N
     - in
     - connection index
   * - ``s_write_data``
     - 512N
     - in
     - record in the low bits
   * - ``m_rsp_valid``
     - N
     - out
     - response valid
   * - ``m_rsp_ready``
     - N
     - in
     - response accepted
   * - ``m_rsp_data``
     - 512N
     - out
     - record, zero above its width
   * - ``m_rsp_mismatch``
     - N
     - out
     - generation mismatch, no lock taken

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``CONN_COUNT``
     - 4096
     - connections, 64 to 4,096, a power of two
   * - ``CLIENT_COUNT``
     - 5
     - clients, 4 or more
   * - ``LINE_COUNT``
     - 64
     - cache lines (tests may shrink it)
   * - ``RESP_DEPTH``
     - 4
     - response FIFO entries per client, a power of two

Rules for clients and verifiers
-------------------------------

* Responses of one client come back in the order of its snapshots and locks.
* A snapshot returns the value of the record after every writeback accepted
  before it, from any client. A snapshot of a locked record returns the last
  written-back value.
* A configuration snapshot returns the configuration after every
  configuration write accepted in an earlier cycle, and before any write
  accepted in its own cycle. No configuration snapshot is accepted in the
  cycle after a configuration write is accepted.
* A lock is answered with the value left by the last writeback of the
  record, from whichever client held it.
* A client must accept a writeback or release of every lock it holds within
  16 cycles (``VTR_CTX_LOCK_CYCLES``) of accepting the lock's response, and
  should accept lock responses promptly, because the record stays locked
  meanwhile.
* A client must not lock a record it already holds, and must not write back
  or release a record it does not hold. It may offer the lock of a record
  from the cycle in which it offers that record's writeback at the
  writeback port, because the writeback is then taken first.
* A client that uses its writeback port sends every writeback and release
  of a requester or responder record there.
* A client must not wait for anything outside the store while it holds a
  lock, except the store's own responses.
* Locks held together must be taken in one order by every client (requester
  record before responder record, lower index first), because a lock that
  waits for another client's lock would otherwise deadlock.
* At most two requests are accepted in one cycle, a configuration snapshot
  and one other request. They come from two clients, or from one client's
  request port and writeback port. Acceptance order is the order in which
  requests take effect, except that a parked lock takes effect when it
  later passes stage L, and a configuration snapshot accepted in the cycle
  of a configuration write takes effect before it.

Throughput
----------

Each pipeline takes one request per cycle and never stalls. A locked
read-modify-write is two requests (the lock and its writeback), so on hits
the record pipeline sustains one new lock every two cycles across clients,
with the other cycle taken by a writeback. The unit bench measures the
figures below in both simulators.

.. list-table::
   :header-rows: 1

   * - Traffic
     - Figure
     - Test
   * - five clients locking and writing back their own records, hits
     - 1.00 requests and 0.50 locked updates per cycle
     - ``make test T=ctx_store_throughput``
   * - two clients locking and writing back, two clients taking
       configuration snapshots, one client writing the configuration of the
       same four connections every 2 to 12 cycles
     - 1.55 requests per cycle (1.53 in Verilator), 0.88 of them
       configuration snapshots
     - ``make test T=ctx_store_config``

The configuration snapshots stay below one per cycle because every
configuration write closes the configuration pipeline for one cycle. One client can lock
one record every six cycles when it writes back two cycles after the
response, which is the receive path's budget.

Timing
------

``make synth TOP=vtr_ctx_store SYNTH_DIR=build/synth/vtr_ctx_store`` at full
size gives 71,758 cells, 13,555 of them registers, 214,378 um2 and 455
macros (32 ``fakeram7_256x256``, 416 ``fakeregfile_128x64`` and 7
``fakeregfile_64x64``). The generation copy takes 32 of the register files.
The worst slack by the layout estimate is 212.8 ps at 3,000 ps, still on
the path from the victim pointer through the victim choice and the cache
bypass compare into the 512-bit forward register. The configuration
pipeline is not among the worst paths. These figures were taken before the
writeback port was added, which widens the stage A selection from one to
two sources per client.

Verification
------------

The unit bench (``vtr_ctx_store_tb``) runs several clients against a
reference model of the three record types, with random response
backpressure and random initial state. The model updates a record when its
writeback is accepted, answers a snapshot with the record as it stood at
acceptance, and answers a held lock with the record as it stands when the
response is taken. A lock answered with the mismatch flag holds nothing, so
the model takes any value the record held between the lock's acceptance
and its response, because a lock that parked takes effect later than its
acceptance. It also tracks the holder of every lock. Each client of the
random tests sends its record writebacks and releases to the writeback
port or the request port, chosen per client and seed. The tests are listed
below.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``random_few``
     - every client on three connections, parking, bypasses, creates under
       traffic
   * - ``random_many``, ``full_random``
     - random traffic over all connections at 256 and 4,096 connections
   * - ``thrash``
     - connections in rotation, more records than lines, dirty evictions
       and the record SRAM bypass
   * - ``forward``
     - a parked lock answered with the written-back value, the writeback
       bypass, a snapshot of a locked record, the six-cycle receive loop
   * - ``generation``
     - mismatch on snapshots and locks, the undo of a parked lock, a lock
       parking behind an undo
   * - ``lock_timeout``
     - a lock held past 16 cycles is reported by the checker
   * - ``throughput``
     - requests and locked updates per cycle on hits
   * - ``config``
     - configuration snapshots beside record traffic, the order of a
       snapshot against a configuration write in its own cycle and in the
       cycles around it, and the rate of both pipelines
   * - ``reset``
     - resets in mid-traffic, the sweep length, a request waiting from the
       first cycle after reset, every record zero after the sweep
   * - ``overlap``
     - clients that offer the next lock before writing back the last one
       at the writeback port, a writeback and a lock of one record in one
       cycle, against other clients' writebacks every cycle and a full
       response credit
   * - ``overlap_config``
     - as ``overlap``, with configuration snapshots that are accepted in
       the cycle of their own client's writeback and configuration writes
       of the same connections

The ``small`` variants run with 64 connections and 4 lines, so every line
can be locked at once and misses are frequent.

Not built
---------

* A second issue slot for writebacks. It would let locks enter every cycle,
  but a writeback and a fill would then compete for the cache data RAM's
  write port.

* No lock timeout in hardware. A lock held past its limit is a client fault,
  caught by the checker in simulation.
* No least-recently-used replacement. The rotating victim pointer is enough
  because lines are recycled as connections go idle.
* Progress of a parked lock relies on class 2 beating new requests and on
  round-robin order among clients. It is not proved in the presence of a
  client that re-locks the same record at once after every writeback.
