Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported faults they could show. A second review of the fixed plan found
six more. Every finding below was fixed in the plan and is now part of
:doc:`interface` and :doc:`architecture`. The last column names the test or
run that covers it, and says so where that test is not written yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The gap tracker commits PSN 40, then placement refuses it for want of
       a receive descriptor. The ACK says 41, the sender completes the SEND
       as a success with nothing placed, and every later receive completion
       is off by one. A bounds fault fails the same way.
     - high
     - Admission runs beside the gap read, and only a packet that is both
       accepted and admitted is committed. A refused packet leaves the gap
       state alone and gets a NAK naming its PSN.
     - ``top_admission_refusal`` (SEND before its descriptor, bounds fault
       mid-message, CQE order and contents). Admission is
       also checked in ``placement_traffic``.
   * - 2
     - Two READs are swapped on the link. The responder serves the second
       first, and its response completes the first read at the requester
       before the first read's bytes arrive.
     - high
     - A READ_REQUEST is served only when the placed PSN passes it, and a
       READ_RESPONSE carries the read sequence, which must match the oldest
       outstanding read.
     - ``top_read_reorder``. Written; not yet passing.
   * - 3
     - A READ then a WRITE. The ACK covering both arrives before the read
       data, retirement stops at the READ, the timer is disarmed, and
       nothing reruns retirement when the read completes, so both hang.
     - high
     - A completed read sends a retire request to the ACK engine, which
       reruns in-order retirement.
     - ``top_read_then_write`` with a completion watchdog. Written; not yet
       passing. Retirement after a read is checked in
       ``ack_engine_tx``.
   * - 4
     - One staging read port serves both the checksum pass and the send
       pass, 128 reads per 109 cycles, which caps transmit near 85 Gb/s.
       Tags held through both passes need about 78, not 49.
     - high
     - Staging is two 1R1W banks by beat parity. Staging is allocated per
       packet apart from tags, and a tag is freed at its last R beat.
     - ``top_throughput`` (written; not yet passing) and
       ``tx_builder_throughput`` (142.8 to 145.7 Gb/s at the builder).
   * - 5
     - Departures chained off actual releases fall 3.7% short of the rate
       with a few cycles of lateness each, and anchoring the next burst on
       its ideal start then sends 30% above the peak.
     - high
     - Every departure comes from the ideal schedule, slots are read one
       slot early and entries released at their exact cycle, and the peak
       is checked as a leaky bucket with the 48 ns tolerance.
     - ``pacer_rates``, ``pacer_respecify`` and ``pacer_rates_full``
       (``make measure``): 1,024 connections at 90% of line rate for 10,000
       packets, largest lateness 14.97 cycles, worst rate error 0.000014%,
       no peak violation.
   * - 6
     - A connection is destroyed and re-created while an old packet is in
       the network. The old packet passes the window check, writes stale
       bytes and makes the new PSN a duplicate. An old ACK retires unsent
       descriptors.
     - high
     - Every incarnation takes a fresh 24-bit connection number, and the
       specification gives software a 1 s quiet time before a number is
       reused.
     - ``top_reincarnation`` (old data and ACKs counted as
       ``UNKNOWN_CONN``). Written; not yet passing.
   * - 7
     - One end is reset with a write burst half sent and reads outstanding.
       After the sweep a new burst's beats complete the old one, and a
       reused ARID takes the old read's data.
     - high
     - ``rst`` is also the reset of all four interfaces, so the interconnect
       and MAC reset with the block, and the bench's models abandon their
       transfers on it.
     - ``top_reset_traffic`` (reset of one end mid-traffic, access in the
       first cycle after reset, peer times out into error). Written; not yet
       passing. Reset and the first access after it are checked
       by ``top_init`` and every unit's reset test.
   * - 8
     - A lazy restart leaves an entry due at T+5 in slot T, so splicing at T
       fires it five ticks early, or checking each entry of a full slot
       takes 12 ticks.
     - high
     - Doubly linked slot lists with eager restart, far slots cascaded at
       least 1,024 ticks ahead, the splice at the tick is the firing, and
       each arming carries a count.
     - ``rto_timer_spread``, ``rto_timer_one_tick``, ``rto_timer_races``
       and the bounded SymbiYosys proof ``dv/formal/rto_timer`` (depth 64).
   * - 9
     - Both ends post 2,048 reads and fill both descriptor stores. No
       READ_REQUEST finds room for its response work, so no read completes.
     - high
     - Responder read work has its own partition of 1,024, and a
       READ_REQUEST is admitted only with a free slot, else RNR NAK not
       counted as a retry.
     - ``top_read_flood``.
   * - 10
     - The 48 ns bound cannot hold at the MAC port, because a payload read
       follows the release and about 40% of 4 KiB frames meet a frame
       already on the stream at 90% load.
     - high
     - The bound is specified at the release. Port lateness is measured and
       reported beside it. Holding prefetched frames to a launch time was
       rejected, because it adds its lead to every packet and still cannot
       beat serialization.
     - ``pacer_rates_full`` for the release figure. ``top_pacing`` for the
       port figure, which it reports beside the release figure.
   * - 11
     - 64-byte packets every 6 cycles with ranges open cost about 19 pool
       accesses per packet.
     - medium
     - The pool is 8 banks of 512, and slot k of connection c uses bank
       (k + c) mod 8, so one access per bank returns every range. Inline
       offsets with the pool reduced to a counter were rejected, because the
       requirements name a shared pool.
     - ``gap_tracker_rate``, ``gap_tracker_exhaust`` and the bounded
       SymbiYosys proof ``dv/formal/gap_tracker`` (depth 34).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - In wait mode a message longer than the 64-packet window loses a
       packet. The window closes, the message cannot go on, and its hole
       waits behind the message, so neither moves.
     - high
     - Pending retransmissions are sent whenever the primary message cannot
       send because the window is closed.
     - Murphi runs ``retransmit_wait`` and ``retransmit_w1`` (window
       smaller than a message), ``tx_builder_retransmit`` (window closed in
       wait mode) and ``top_wait_long_message`` (written; not yet
       passing).
   * - 2
     - ACKs are built, and READs served, from the gap tracker's admission
       state, ahead of the B responses of the writes they depend on. A
       sender can retire a message whose bytes are not in host memory.
     - high
     - Every admitted packet passes a write fence in admission order, and
       only a packet leaving it updates the responder record with the gap
       snapshot taken at its commit. ACKs, read service and CQEs use that
       record.
     - Murphi model of the retransmission protocol (fence of depth 2),
       ``placement_traffic`` (every placed event after all its bytes have
       their B responses) and ``top_fence_order`` (written; not yet
       passing).
   * - 3
     - READ_REQUESTs arriving out of order take every responder slot while
       the one at the expected PSN is refused, so no slot ever drains.
     - high
     - One slot is held back for a READ_REQUEST whose PSN is the expected
       PSN, and that request is served at once.
     - ``top_read_flood`` and
       ``wq_fetch_basic`` (the held-back slot rule, also asserted in the
       unit's checker).
   * - 4
     - A page walk in flight when its region is deregistered returns after
       the cache is invalidated and restores a stale translation.
     - high
     - Deregister blocks new walks and admissions for the region, waits for
       its outstanding walks and discards their results, then invalidates
       the cache and waits for the region's writes.
     - ``placement_dereg``: the region's pages are cached, then
       deregistered and registered again over new frames.
   * - 5
     - After a delay the pacer catches up on its ideal schedule and sends a
       burst above the peak.
     - high
     - A release more than 16 cycles late moves the connection's whole
       schedule later by the excess. Lateness within 16 cycles is recovered
       as planned.
     - ``pacer_backpressure`` (release port stalled 200 to 2,000 cycles,
       checked against the peak bucket) and ``pacer_race``.
   * - 6
     - A translation miss blocks the head packet for a host read, so at the
       required throughput the ingress buffer overflows.
     - high
     - Translation starts when the header enters the ingress buffer, through
       a look-ahead port, with at least eight walks outstanding. Placement
       itself stays in order after the CRC check.
     - ``top_throughput`` and ``top_rx_small`` (written; not yet passing).

Faults found later
------------------

These were found while tracing failures and reading the design after the
two reviews. They were not put to a review of their own.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run that covers it
   * - 1
     - A connection is moved to error by command, destroyed, or faulted by
       a receive fault or by the builder, while its packets wait in the
       builder. They leave after its messages were flushed. The builder's
       stop list took only the ACK engine's faults, eight at a time.
     - high
     - A per-connection stop table in the builder, written by every cause
       and checked at staging and at the send pass. The specification
       states the rule and a bound of 16 cycles.
     - ``top_stop_error``, ``top_stop_destroy``, ``top_stop_payload``,
       ``top_stop_receive``, ``top_stop_nak``.
   * - 2
     - Both ends post more READs than the other has free slots. Each takes
       the other's first request, refuses the next with RNR and sends its
       response behind the refused request. Neither response is
       acknowledged cumulatively, so no slot is ever freed.
     - high
     - None yet. Freeing a slot when its response is selectively
       acknowledged removes the case in the model. It is a change of the
       specification and of the work-queue fetch.
     - ``make model`` run ``read_slots_cumulative`` (fails) and
       ``read_slots_sack`` (passes). No top-level test yet.
   * - 3
     - A NAK arrives while an ordinary ACK request waits for the builder,
       and the request port's data changes under valid.
     - medium
     - The offered request stays until taken.
     - ``ack_engine_ackreq_hold``, ``top_read_flood_small_sva``.

Review of the work-queue fetch's take and retire pipelines
----------------------------------------------------------

The plan for moving the send side's take and retire out of the engine
(:doc:`arch/wq_fetch`, "Take and retire pipelines") was reviewed in the
same way before its RTL was written. Every finding changed the plan. The
map pipeline, the retire stream and the take pipeline are built, and the
rows of the retire pipeline name the test that it must pass when it is
built.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A take binds a fetched READ before the store read shows its opcode,
       so the ``MSG`` entry has no READ bit and a retire with no credit
       completes the READ before its response is placed. A malformed
       descriptor is bound the same way, and a second lookup hits it.
     - high
     - Each send descriptor is decoded when it is fetched, and a READ bit
       and a malformed bit are kept per send slot beside its link and read
       with the list head. A malformed head misses without binding.
     - Built, with the class (READ, SEND, malformed) kept with the link of
       each slot and with the list head. A malformed head is bound and
       missed, and the take pipeline's error copy is set in the same write.
       ``wq_fetch_retire_reads`` and ``wq_fetch_errors`` pass.
   * - 2
     - A take pops the last fetched descriptor of a connection in the
       cycle the fetch appends the next one and writes the old tail's link,
       so the new head is a stray slot.
     - high
     - Each list has one owner. The take pipeline keeps head, tail and
       count, and a fetched descriptor or an activation enters it as an
       append operation, ordered against takes by the same forwarding as a
       take after a take.
     - Built: operations of one connection wait while one is in stage B
       or C. The random unit tests cover appends and takes of one
       connection close together. The directed case in ``wq_fetch_rate``
       is not written.
   * - 3
     - A held READ cancels the operations behind it and nothing sweeps the
       read work behind it, so both ends refuse each other's
       READ_REQUESTs with RNR and stop.
     - high
     - The operations behind a held READ go on as sweep operations that
       remove only read work entries and free their slots, with
       ``q_swept`` in the retire state. The built retire stream stops and
       the engine then sweeps as before.
     - ``wq_fetch_read_hold``, ``top_read_flood`` and
       ``top_read_flood_small`` on the retire stream.
   * - 4
     - Two retires of one connection back to back. The second reads the
       retire state before the first has written it and loses done-index
       counts or READ credit.
     - high
     - A retire of a connection with a retire in flight waits until that
       one has written its state.
     - Holds in the built stream, where the engine serves one retire
       request at a time. Not built for the pipeline.
   * - 5
     - The send done index is written at the end of a long retire, so a
       doorbell taken in between is judged against a stale consumer index
       and ignored, and a query answers below its bound.
     - high
     - The done index is written in the cycle each outcome is decided and
       its CQE pushed, by the retire and by the walk.
     - Not built. The built stream keeps the index in the engine's working
       copy, which the query reads, and ``wq_fetch_basic`` checks the bound.
   * - 6
     - Retires of different connections every cycle leave the query no
       read cycle on the retire RAM, against the eight cycles of the
       specification.
     - medium
     - A second copy of the send done index is written with the first and
       read only by the query, as on the receive side.
     - Not built. The query checks of every unit test apply.
   * - 7
     - A take of generation 4 queued before a destroy and create reaches
       a take pipeline that keeps no generation, and binds the new
       incarnation's first descriptor.
     - high
     - The take and retire RAMs keep copies of the generation and error
       state, written by the engine under its hold at create, destroy and
       the start of a flush. Every shared structure is listed with its
       arbiter.
     - Built for the take state (create and hold operations of the engine).
       ``wq_fetch_destroy`` and ``wq_fetch_errors`` pass.
   * - 8
     - A retire streams signaled messages while ``m_cqe`` is held and the
       CQE queue is nearly full, so removed messages have nowhere to put
       their CQEs.
     - high
     - A message enters the map only while the CQE queue has room for it
       and for every completion still in flight. The built stream does
       this with an eight-entry queue.
     - ``wq_fetch_hang`` (CQEs held for 8,000 cycles) on the stream.
   * - 9
     - A fault's flush pushes its CQE ahead of a retire's pending
       ``SUCCESS`` CQE of an earlier message of the same connection.
     - high
     - A retire counts as in flight until its CQE is pushed and its done
       index written, and the engine waits for that before the walk.
     - Holds in the built stream, which ends only when its count of
       operations in flight is zero. ``wq_fetch_errors``.
   * - 10
     - Holding the takes and retires of a connection being flushed at the
       port stops every other connection behind them for the whole walk.
     - medium
     - From the cycle the fault is taken, takes of the connection miss and
       its retires are dropped, as the specification asks of a connection
       in error. Only operations already inside drain.
     - Built for takes. Retires are still served by the engine.
   * - 11
     - A take accepted in the cycle the engine takes a fault of its
       connection can hit in one build and miss in another.
     - low
     - A take accepted in or after the cycle of the fault misses, compared
       in the acceptance cycle.
     - Built. The bench's model applies a host read error after a lookup
       taken before it.
   * - 12
     - Takes every cycle, some of them retries into a full set, hold the
       retire that would free a way off the map, so the retries go on for
       ever, or hold off the flush walk.
     - medium
     - Fixed priority on the map: engine, then retire, then take.
     - Built as: the take pipeline's operation goes in, and no new lookup
       is taken while an engine operation waits, so the engine waits at
       most one cycle. ``wq_fetch_crowd`` passes.
   * - 13
     - The retire stream that was taken back lowered ``top_recovery``
       goodput below its target, and the plan rebuilt it unchanged.
     - medium
     - The stream is built again and the loss traced on it. The seed lost
       the last packet of a connection's last message, which only the
       retransmission timer recovers, and no fault of the stream was found
       (see the design note, "Retire").
     - ``top_recovery`` on seeds 1 to 6 in the team simulator (seed 2
       still misses), and ``top_recovery_tail``, which drops such a
       packet on purpose.
   * - 14
     - The send store has one port, and a take needs a read of the
       descriptor and a write of ``first_psn`` and the message id.
     - medium
     - The store is split by user: the body written by the fetch and read
       by the take, the completion fields read by the retire and the walk,
       and the binding fields in a RAM indexed by the map pointer.
     - Built with the body and bindings in the take pipeline and the
       completion fields in the engine. ``wq_fetch_rate`` measures 1.00
       cycles a take.
   * - 15
     - One take and one retired message a cycle need two map operations a
       cycle on one pipeline.
     - medium
     - The map is split into two banks by a set bit, each with its own
       pipeline. The target stays one of each a cycle.
     - Not built. The retire still runs in the engine, and the map has one
       pipeline shared by both. ``wq_fetch_rate`` measures both rates.
   * - 16
     - An operation two cycles behind another on the same set reads the
       old word and writes over the first one's entry.
     - low
     - The compare stage forwards the two words written last, newest
       first, and a cancelled operation writes nothing.
     - ``wq_fetch_map`` (random operations one a cycle on 16 sets) and the
       built stream, whose cancelled operations keep their entries.
   * - 17
     - A take in the cycle a descriptor is appended sees it in one build
       and not in another.
     - low
     - A take sees every append whose link and count were written before
       its first stage, and the fetch index is published last.
     - Built: an append and a take of one connection are ordered by the
       stage A hold. Activations enter the take pipeline directly, so a
       take after an activation sees it.
   * - 18
     - The take state and retire RAMs are not in the reset sweep, so a
       query after reset answers an old done index.
     - low
     - Both are cleared by the sweep, and every stage's valid bit is reset.
     - Built for the take state. ``wq_fetch_reset`` passes.
   * - 19
     - Removing the ``SQ`` kind takes away the last-way rule, and
       ``wq_fetch_map`` can no longer meet its pass condition.
     - low
     - The rule goes with the ``SQ`` kind, the specification's paragraph is
       rewritten, and the test's condition changes in the same change.
     - The unit no longer uses the ``SQ`` kind. The map module keeps the
       kind and the rule, and ``wq_fetch_map`` still checks them on the map
       alone.
   * - 20
     - With several takes in flight and ``m_sdesc`` not ready, the answers
       behind the first have nowhere to go.
     - medium
     - An answer queue as deep as the takes in flight, and a take is
       accepted only while it has room.
     - Built, eight entries. The builder model of the unit bench holds
       ready low at random, and the bound checker asserts at most eight
       lookups open.

Review of the context store's writeback port
--------------------------------------------

The writeback port of the context store (:doc:`arch/ctx_store`, "Writeback
port") was reviewed in the same way before its RTL was written. The ACK
engine's receive side held a responder lock past 16 cycles in the READ
floods, because the writeback of one event waited behind the next event's
lock offer at the same request port. The rows below are the cases we worked
through the new port. Every finding but the last changed the plan, and the
last was found in a top-level run after the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The ACK engine's receive side holds the lock of connection 7 and
       offers the lock of connection 11, while clients 2 and 3 offer a
       writeback every cycle. The writeback of 7 moves to the writeback port
       and wins class 1. In that cycle the client's lock at the request
       port still counts as class 3, so the credit logic takes a response
       credit for a lock that was not accepted. After four such cycles the
       client never enters class 3 again.
     - high
     - A credit is taken only in a cycle in which class 3 wins, or for a
       configuration snapshot.
     - ``ctx_store_overlap`` (a lost credit stalls its clients), the
       checker's ``a_within_credit`` and ``a_fifo_room``.
   * - 2
     - A client offers the lock of record X at the request port while the
       writeback of X is at its writeback port. The writeback wins class 1,
       the lock enters stage L a cycle later or more, finds the line
       unlocked and reads it through the cache bypass. Offered one cycle
       before the writeback, the same lock would be accepted as a lock of
       a record the client still holds, park, and be woken by its own
       writeback.
     - medium
     - The lock of a record may be offered from the cycle in which its
       writeback is at the writeback port, not earlier. The ACK engine and
       the builder already wait for the writeback of a connection before
       they lock it again.
     - ``ctx_store_overlap`` (same record in one cycle), the checker's
       ``a_no_relock``.
   * - 3
     - Every line is locked. A client's lock is parked for a full cache,
       its next lock waits at the request port, and it holds two other
       locks. Both writebacks go through the writeback port, which a parked
       client keeps, and the first one wakes the parked slot. With every
       response credit in use the lock at the request port is not a
       candidate, and the writebacks still go.
     - medium
     - A writeback at the writeback port is in class 1 whatever the client
       offers at its request port, parked lock or not.
     - ``ctx_store_small_overlap`` (four lines, every line locked at
       times).
   * - 4
     - Reset comes while a client offers a writeback at its writeback port
       and a lock at its request port. The store resets its tags and
       accepts nothing before ``init_done``, and the client drops both
       offers in the same reset. The bound checker's rule on acceptance
       before ``init_done`` covered only the request port.
     - low
     - The checker applies that rule, the handshake rule and the
       writeback bound to the writeback port too.
     - ``ctx_store_reset``, ``ack_engine_reset``, ``top_reset_traffic``.
   * - 5
     - One client's writeback port and request port are accepted in one
       cycle, the first by the record pipeline and the second, a
       configuration snapshot, by the configuration pipeline. The checker's
       one-request-a-cycle rule counted request ports only, so a second
       record acceptance from another client in that cycle would go unseen.
     - low
     - The checker counts the writeback port in the record pipeline's one
       acceptance a cycle. The writeback pushes no answer, so the response
       FIFO still takes one push a cycle.
     - ``ctx_store_overlap_config`` (cover point ``c_config_and_write``),
       the checker's ``a_one_accept``.
   * - 6
     - Over eight connections at one ACK frame per 64-byte packet, the
       receive side's writeback now goes ahead of its own waiting lock.
       Its locks park more often behind the builder's ACK locks and wait
       at the request port about twice as many cycles, and the ACK path
       sends one frame every 5.99 cycles against packets every 6.00
       instead of 5.89, so it no longer catches up on an early backlog.
     - medium
     - Not found. A round-robin pointer of its own for class 1 left the
       figure at 5.99, and so did holding the writeback for up to two
       cycles of its own lock offer's wait. Holding it for the whole wait
       gives back 5.89 but would bring back the wait that failed the READ
       floods.
     - ``top_ack_rate_conns`` (see :doc:`known_issues`).
