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
       mid-message, CQE order and contents). Written; not yet
       passing (see :doc:`known_issues`). Admission is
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
     - ``top_read_flood``. Written; not yet passing.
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
       port figure is written and not yet passing.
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
     - ``top_read_flood`` (written; not yet passing) and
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
