Known issues
============

Every failing test, missed target and missing piece is listed here with its
reason. Work can land with entries here, but a release has none that is a
missing feature, a data corruption or a hang. Failing tests stay in the
suite and are named in ``dv/known_failing.tsv``, so CI runs and reports them
without failing.

Failing tests
-------------

The entries below this list were written as each change landed. This list
gives what the last CI run showed on the merged design, and it overrides
any entry below that says otherwise.

- ``top_read_flood``, ``top_read_flood_small`` and their ``_sva`` rows fail
  in both simulators. Three to sixteen READs of a run never complete and
  their connections end with five retries. In ``top_read_flood_small`` seed
  1 the responder's releases of READ_RESPONSEs were reported with
  ``more`` clear, and after its last response the responder connection was
  never released again, although READs were still outstanding. The rows
  passed with the context store's writeback port alone and fail since the
  builder reports each release before its transmit check and its lock. A
  wake-up that lands between the early report and the writeback is
  suspected to be lost. This is a hang and blocks a release.
- ``top_recovery`` seed 1 fails in both simulators on the merged design.
  It was first seen in the last CI run and has not been traced.
- ``top_pace_pages_1`` passes in the team simulator and fails its end
  checks in its first Verilator run. Not traced.
- ``ctx_store_overlap`` and ``ctx_store_small_overlap`` pass in the team
  simulator, and in Verilator the context store checker's assertion at
  line 351 of ``vtr_ctx_store_chk.sv`` fires within 600 cycles. Not traced,
  so the writeback port is checked only in the team simulator.
- The cover statement ``c_config_and_write`` of the context store checker
  has no hit.


The results are from ``make test`` in both simulators. Every top-level row
runs in both (see :doc:`verification`, "Builds and runs").

- ``top_pacing`` passes in the team simulator since the fine wheel walks
  one entry a cycle (latest release 9 cycles late against 16, see
  :doc:`arch/pacer`). In its first Verilator run on that wheel, in the last
  ``.ci/run``, every release was within 13 cycles and none was refused,
  but the end check found one connection (996) with 113 data frames for
  112 releases that reported bytes, with no retransmission. Either a
  release left a frame without reporting its bytes or a frame was sent
  twice; it has not been traced, so the row stays listed for Verilator.
- ``top_read_slot_deadlock`` (built with two responder slots at each end,
  team simulator only, because another parameter corner in Verilator would
  add a build of the whole bench to CI): both ends post three READs at once.
  Each end admits the other's first two READ_REQUESTs into its two slots,
  refuses the third with RNR and sends the two responses at PSNs above its
  own refused request. The peer places them and acknowledges them
  selectively, but its cumulative PSN stays at the refused request, so
  neither end frees a slot and each resends its third request after every
  RNR wait (7 RNR NAKs from each end in 150,000 cycles), and one READ at
  each end never completes. This is the ``read_slots_cumulative``
  counterexample of the READ slot model. The specification now frees a slot
  when one frame selectively acknowledges every packet of its response, and
  the design does not yet (see Units).
- ``top_rx_small_send`` and ``top_rx_small_send_conns`` pass in the team
  simulator (see Missed targets) but have not been run in Verilator on the
  current admission, so they stay listed for Verilator alone.
- ``top_read_flood``, ``top_read_flood_small`` and their ``_sva`` rows
  pass in the team simulator on seeds 1 to 5, and
  ``top_read_flood_eight_sva`` (eight connections, 168 READs of 0 to 1,024
  bytes each way at 80 to 300 cycles of host latency) on seeds 1 to 6,
  since the ACK engine and the builder's record client write back through
  the context store's writeback port (see :doc:`arch/ctx_store`). They have
  not been run in Verilator on that design, so they stay listed for
  Verilator.
- ``wq_fetch_rate``: the work-queue fetch retires one message every 2.51
  cycles, against 1 (see Units). It takes one send descriptor every 1.00
  cycles, against 1, consumes one receive descriptor every 1.06 cycles and
  answers one receive lookup every 1.01, against 6, and refills one
  connection at 1 us with one receive descriptor every 5.84 cycles, against 6.
- ``top_desc_read_error`` and ``top_desc_read_error_once``: a send
  descriptor read answered SLVERR or DECERR moves the connection to error
  with ``HOST_ERROR``, but when every read of the descriptors fails, the
  block reads the same block of the ring again about every 350 cycles
  without end (80 to 85 reads in 30,000 cycles) and writes no CQE. When
  only the first read fails, every descriptor completes with ``FLUSHED``
  and none with ``HOST_ERROR``. One to four descriptors, seed 1 in the team
  simulator.
- ``top_probe_first``: a new connection's first packet, lost when it is
  the only one, gets no tail-loss probe. With an RTO of 40 ticks it is
  sent again only at the RTO expiry, 41.2 ticks after it left, with
  ``TIMEOUTS`` counting 1, against the probe's 10 to 11 ticks. Seen in the
  team simulator, seed 1, for WRITEs of 700 and 1,024 bytes.
- ``top_admission_causes``: a packet that fails two admission checks is
  refused as ``INVALID``, the highest cause, with an invalid NAK. A WRITE
  with a wrong key tag at offset 5 should be refused as ``ACCESS`` and a
  SEND with no receive descriptor at offset 17 as ``RNR``. Both senders
  enter error with ``REMOTE_INVALID`` instead. Seen in the team simulator,
  seed 1.
- ``top_host_errors``: ``HOST_ERRORS`` stays at zero after error responses
  to a payload read, a send descriptor read, a page walk, a placement
  write and a CQE write, although each moves its connection or CQ to error
  as specified. Seen in the team simulator, seed 1.
- ``top_release_count``: the release lateness histogram also counts
  releases that send nothing. One connection sending three WRITEs (six
  frames) and running out of work, four times over, ends with 30 counts
  for 24 data frames (7 for 6 after the first round). Seen in the team
  simulator, seed 1.
- ``top_coalesce_duplicate``: the ACK of a duplicate does not start the
  ``ACK_COALESCE`` count again. With ``ACK_COALESCE`` 2, a WRITE at E, a
  duplicate of it (answered by an ACK) and a WRITE at E+1, none of them
  with ACK_REQ, the receiver acknowledges E+1 although it is the only
  packet applied since the last ACK. Seen in the team simulator, seed 1.

- ``top_rx_refill_6``, ``top_rx_refill_8`` and ``top_rx_refill_12`` (team
  simulator) post 64 receive descriptors on each of six to twelve
  connections at a read-ahead of 64, wait 8,000 cycles and then offer one
  64-byte SEND every six cycles, in four rounds. The credits sum to 768 at
  most, within the 1,024 shared entries, yet some rings stop short of their
  credit in the first round and their SENDs get RNR NAKs. In later rounds
  the stopped rings are read again hundreds of times while nothing is
  freed. The first two rows place their connections 16 indices apart, the
  third draws them at random. Not traced.
- ``top_rx_small_send_pages`` and ``top_rx_small_send_pages_long`` (team
  simulator) offer 64-byte SENDs round robin over eight connections at 1 us,
  one every six cycles, into buffers that are consecutive for each
  connection on 4 KiB pages. With 1,200 SENDs the port keeps up but receive
  CQEs come one every 6.10 cycles, and with 4,000 the port takes one every
  6.46 cycles and CQEs come one every 6.58, after 55 page-table reads. The
  same load with the buffers of all connections interleaved runs at 6.00.
  Placement's translation of the receive buffers is suspected (the next-page
  hint remembers one page), and it has not been traced.

- ``top_rx_refill_6``, ``top_rx_refill_8`` and ``top_rx_refill_12`` post
  64 receive descriptors on each of six to twelve connections at a
  read-ahead of 64, wait 8,000 cycles and then offer one 64-byte SEND every
  six cycles, in four rounds. They pass in the team simulator with every
  ring read to its credit, no ring read again and no RNR NAK, and have not
  been run in Verilator.

- ``top_pace_pages_1`` and ``top_pace_pages_2`` (team simulator) pace one
  connection whose WRITEs read their sources from 4 KiB pages. The bursty
  case at 20 cycles of host latency has 49 of 448 releases 17 to 32 cycles
  late and runs 0.85% slow on the wire. The 50 Gb/s case with 4 KiB packets
  at 1 us has 97 of 192 releases more than 64 cycles late and carries 13.85
  bytes a cycle against 18.75. With the sources in 2 MiB pages the second
  case reaches its rate and the first has one release 28 cycles late.
  The pacer's next departure is suspected to wait for the builder's
  translation of the payload. Not traced.

- ``top_checker_short_frame`` (team simulator) ends with ``TEST PASSED``
  but fails on a bound checker that does not hold for correct behaviour.
  One-beat frames shorter than their headers (14 to 41 bytes, 61 on IPv6)
  are dropped and counted once, yet the CRC checker's ``a_range_order``
  fires on each, because ingress gives the CRC unit a start past the
  frame's end. The checker is to be mended, not relaxed.
- ``top_checker_modify`` passes in the team simulator since the context
  store's port model enters a cycle's snapshots before its configuration
  writebacks. It has not been run in Verilator, so it stays listed for
  Verilator.
- ``top_checker_modify`` (team simulator) ends with ``TEST PASSED`` but
  fails on a bound checker that does not hold for correct behaviour. Rate
  and RTO changes made while new connections send make the context store
  checker's ``a_lock_value`` fire for the builder (client 6), because the
  checker applies a configuration writeback before a snapshot accepted in
  the same cycle. The checker is to be mended, not relaxed.
- ``top_checker_short_frame`` and ``top_checker_modify`` (team simulator)
  end with ``TEST PASSED`` but fail on bound checkers that do not hold for
  correct behaviour. One-beat frames shorter than their headers (14 to 41
  bytes, 61 on IPv6) are dropped and counted once, yet the CRC checker's
  ``a_range_order`` fires on each, because ingress gives the CRC unit a
  start past the frame's end. Rate and RTO changes made while new
  connections send make the context store checker's ``a_lock_value`` fire
  for the builder (client 6), because the checker applies a configuration
  writeback before a snapshot accepted in the same cycle. Both checkers are
  to be mended, not relaxed.

Missed targets
--------------

- Receive rate for 64-byte SENDs: met in the team simulator. One connection
  at 100 cycles of host latency takes one SEND every 6.00 cycles and
  writes a receive CQE every 5.95 (``top_rx_small_send``), and 8
  connections at 1 us take one every 6.00 and write a CQE every 5.83
  (``top_rx_small_send_conns``). Both failed before (6.33 and 7.62
  cycles), because admission let only the two packets whose gap lookups
  the gap tracker held through its checks, and a SEND held S1 for its
  descriptor answer (see :doc:`arch/placement`, "Admission"). Neither row
  has been run in Verilator since.
- A SEND whose descriptor is posted but not yet read into the receive cache
  is refused with RNR, as the specification allows. After a translation
  walk admission catches up at one packet every four cycles, faster than
  the six the read-ahead is sized for. At the old largest credit of 32,
  ``top_rx_small_send`` refused 31 SENDs this way after the first walk (a
  trace in the team simulator, before the credit was raised), and the row
  now runs at a credit of 64. A lookup that waits for a posted descriptor
  instead of answering a miss would remove the case. It is not built.
- Admission hints the second page after each written access. A run of
  1 KiB SENDs on 4 KiB pages crosses a page every four packets, about 110
  cycles at line rate, so two pages ahead leave less than one walk at 1 us.
  No test measures this case.
- Recovery after a lost last packet of a connection's traffic, which shows
  no hole to the receiver, now takes the tail-loss probe, a quarter of the
  RTO (4 us in ``top_recovery``), instead of the whole RTO.
  ``top_recovery_tail`` reaches 98.6% of lossless with no timeout, against
  94.7% before, and seeds 1 to 6 of ``top_recovery`` reach 98.0%, 99.8%,
  101.8%, 99.6%, 99.5% and 99.7% (team simulator). Neither has been rerun in
  Verilator since the probe. The probe also fires where nothing was lost: at
  end 0 the lossless runs of seeds 5 and 6 resent 94 and 66 of their 4,096
  packets (see Units).
- One connection at 1 us of host latency gets 57.0 receive descriptors per
  host round trip, one every 5.84 cycles against one SEND every 6
  (``wq_fetch_rate``), at the ``DESC_CREDIT`` read-ahead of 64 (bits 22:16,
  raised from 32). The margin is small, and no top-level test offers SENDs
  of one connection at 1 us.
- Work-queue fetch retire rate (``wq_fetch_rate``), above.
- Timers with all 4,096 due in one tick, timed at ``m_expiry`` with the
  333-cycle tick: the expiry queue is popped one expiry a cycle, so the last
  one leaves 4,159 cycles (12.5 ticks) after its deadline tick starts and
  4,465 cycles after ``RTO x 333`` from its command, against one tick
  (``rto_timer_expiry_one_tick``). With 299 due in every tick
  (``rto_timer_expiry_spread``) every expiry leaves within the tick after
  its deadline tick, as the interface states the firing, but counted in
  cycles from the arming command the latest leaves 628 cycles (1.9 ticks)
  after ``RTO x 333``, because the deadline is first rounded up to a tick
  boundary and the expiry then waits in the queue. One tick counted in
  cycles is therefore missed too.
- Layout: placement misses hold, and the work-queue fetch and the builder
  are not laid out (see below).
- Coverage (``make coverage``, a CI step) was last measured over every unit
  row and every run of the two-instance bench in Verilator. Every unit and
  the whole RTL met 90% of lines and branches (the whole RTL 99.8% and
  99.0%, the lowest unit the completion unit at 99.6% and 97.4%). Two
  cover statements of the ACK engine's checker had no hit: a joined event
  whose stage B record has another generation, and a receive and a send
  write ending in one cycle. They are listed in ``dv/coverage_known.tsv``
  and reported as XFAIL until a test reaches them. ``vtr_ram_1r1w.v``'s two row guards,
  which the bound checker keeps from being false, are excluded with their
  reason in ``dv/coverage_exclusions.tsv``.
- The seed sweep (``make regress``, 3,247 seeds of 66 unit rows before it
  was stopped) failed ``ctx_store_random_few`` seed 24, ``csr_commands``
  seed 32 and ``gap_tracker_ranges2`` seeds 22, 32 and 37. Each was a fault
  of its bench's model or stimulus, and each is fixed with its seed as a row
  (see :doc:`verification`). Later calls ran every other unit row over 50
  seeds and 26 top-level rows over 10, with no failure. About 30 top-level
  rows, those with a limit of 1,500 s or more, have not been swept.
- CI at half an hour: not met after two attempts. The last ``.ci/run``, on
  a fresh clone with an empty HOME, took 60 minutes on the shared 8-core
  machine while a top-level seed sweep ran beside it at the lowest
  priority, against 4,832 s before the CPU-second time-outs, the compiler
  cache, parallel lint and unoptimized mutant builds. Its test step took
  3,604 s, with the two Verilator builds of the two-instance bench at
  1,171 s and 1,047 s and ``top_pacing`` in Verilator after them, and its
  total work, about 300 minutes of CPU, bounds the run at about 40 minutes
  on 8 cores. Half an hour needs less work, most of it in the team
  simulator's top-level runs, the pacing rows and formal. The limits stay
  at 6,300 s for the test step and 6,900 s for ``make ci``.

Units
-----

- ``vtr_wq_fetch`` still holds the send-side engine in a 2,332-line file
  for the send fetch, retire requests, faults, commands and the flush walk,
  against the rule of no module past about 600 lines of logic and no
  one-request-at-a-time engine where a rate is specified. Doorbells,
  wake-ups, responder slots, the query port, the message map, the take
  pipeline (``vtr_wq_take``, 824 lines) and the receive side are modules
  of their own. Takes and activations are served by the take pipeline, one
  a cycle for different connections and one every three cycles for one
  connection. The map takes one operation a cycle, and a retire streams
  its messages through it (2.51 cycles per message at 8 messages per
  request), but each request still spends about 12 cycles in the engine
  around its stream. The retire pipeline of the design note's plan and the
  split of the rest of ``vtr_wq_fetch.v`` are not built.
- ``make synth TOP=vtr_wq_fetch`` with the take pipeline, before the flag RAMs were merged, meets 3,000 ps
  (+97.7 ps, layout estimate) but has 532,614 cells, 113,568 of them
  registers, and 570,241 um2, about twice the run before the take pipeline.
  Which arrays take the registers has not been traced.
- The doorbell and wake-up queues take their head into an output register
  by a RAM update that uses the cycles the captures leave. While a doorbell
  or wake-up arrives in every cycle, no new
  connection is offered: in ``wq_fetch_doorbell`` and ``wq_fetch_wake``
  4,000 cycles of one a cycle gave 0 pops. The register block takes at
  least three cycles for a write, the engine pushes at most one wake-up per
  operation, and the receive side one recheck per lookup with one lookup in
  flight, so the subsystem never makes such a run, but nothing bounds the
  wait in the modules alone.
- The doorbell capture answers a drop from a copy of its flag RAM read in
  the cycle before, so the engine must hold ``drop_conn`` for that cycle
  and must not drop again while an earlier drop's clear still waits for a
  cycle with no doorbell. The engine does both, and the bound checker
  asserts them, but the rule lives in the engine's sequence, not in a port.
- A one-read, one-write RAM over 4,096 bits is two one-port macro banks
  with a live-value table of one flop per row, so the doorbell capture's
  two index RAMs and connection queue (4,096 rows each) still carry 12,288
  flops at full size, as they did before the flags moved. Synthesis of the
  capture alone counts 13,321 registers, 24,681 before.
- Placement's admission front (descriptor lookups overlapped, the gap
  lookup moved from S1 to S2), its next-page hints and the receive cache's
  back-to-back lookups with look index forwarding change the architecture
  and have not had a design review. No formal proof or Murphi model covers
  the look index forwarding. It is checked only by the unit and top-level
  tests, in which lookups of one connection meet in consecutive cycles.
- The admission hints changed the timing of the placement bench and brought
  out four faults, each now fixed with its seed as a row: the deregister
  block rose three cycles after the handshake (``placement_dereg``,
  Verilator seed 1), a fill run before the transmit rate phase could draw a
  bad key and leave a page uncached (``placement_dereg`` seeds 15 and 30,
  ``placement_reset`` seed 6), the deregister check asked for placed events
  where the specification asks for B responses (``placement_dereg`` seed
  16), and a run could send no packet of a stale generation
  (``placement_refusal`` seed 5). A packet whose walk failed on the host is
  now also refused under the block, found by reading while tracing seed 16
  and not seen to fail.
- A take into a full message set is retried by the builder until a
  message of that set is acknowledged, and the set can be full of other
  connections' bound messages, so a connection can wait on their
  acknowledgments with no bound. Fetched send descriptors no longer take
  map entries, so they never fill a set. No connection has map entries of
  its own and there is no overflow store, and no test builds the crossing
  in the whole unit.
- Seed 26 of ``wq_fetch_read_errors`` and seed 13 of
  ``wq_fetch_retire_reads`` were reported failing on an earlier state of
  the retire stream. Neither fails on the design as it stands, nor on the
  design without the stream, in either simulator, so their cause has not
  been traced. Both are now committed seeds.
- The receive fetch inserts reads in the order it issued them across all
  connections, so a read that the host answers late holds the inserts of
  every read issued after it. It has not been seen to cost a packet in a
  test.
- A connection caches at most 225 receive descriptors, the span of the
  eight page slots in its state word, and a descriptor past that is
  refused although shared entries may be free. With ``DESC_CREDIT`` at most
  64 this needs more than 161 SENDs of the connection found and not yet
  consumed. The rebuilt receive cache has not been synthesized, and its
  lookup answers and receive CQEs now leave the unit from the descriptor
  RAM's output through multiplexers.
- The receive cache refuses the inserts of a connection for the three
  cycles after one is refused, which covers exactly the inserts that the
  receive fetch can offer before it sees the refusal. A cookie is freed a
  fixed four cycles after its last insert, one more than the cache's answer
  latency. Both rest on that latency, and no assertion ties them to it.
- READ floods and responder slots. The retire walk frees a read
  response's slot once it is acknowledged cumulatively, without waiting for
  earlier READs, and both READ floods pass on seeds 1 to 3 in the team
  simulator. A READ_RESPONSE whose PSNs follow a READ_REQUEST refused with
  RNR cannot be acknowledged cumulatively until the peer takes that
  request, so two ends can hold every slot at once and deadlock (the READ
  slot model's ``read_slots_cumulative`` run, and ``top_read_slot_deadlock``
  above). The specification now frees a slot when one ACK or NAK frame
  selectively acknowledges every packet of its response, which the model's
  ``read_slots_sack`` run shows free of the deadlock. The ACK engine names
  the messages that each frame acknowledges wholly by SACK on ``m_rsack_*``
  (see :doc:`arch/ack_engine`, "Messages acknowledged by SACK"), but the
  work-queue fetch does not take that port yet, so the top level leaves it
  open. The fetch must free the responder item of each READ_RESPONSE named
  there and ignore the other sequences. ``vtr_ack_rsack`` has not been
  synthesized, so its timing at 333 MHz is not known.
- ``vtr_ack_tx.v`` holds about 612 lines of logic (non-blank, non-comment
  lines less declarations), at the limit of about 600, after the probe and
  the SACK message port were added. Its record update of stage 2 is the part
  to move into a module of its own.
- The tail-loss probe fires a fixed quarter of the RTO after the arming, and
  nothing measures the round trip. A connection whose ACKs come further
  apart than that while data is outstanding, for example a small share of
  the link with the 16 us RTO of the recovery tests, resends ``N - 1`` once
  per arming for nothing. Each such probe costs one packet and a duplicate
  at the receiver. The lossless runs of ``top_recovery`` (8 connections of
  one end sharing the link, 16 us RTO) resent 66 to 94 of 4,096 packets this
  way, which no test judges. A probe timeout taken from a measured round
  trip, or half the RTO, would send fewer.
- ``vtr_ack_engine``: an expiry marks ``U`` and every outstanding PSN above
  the highest SACK, so a run of dropped packets at the end of the window
  comes back after one timeout (``ack_engine_tail_drop``). The two PSNs
  just below the highest SACK can still take a timeout each at the end of
  a stream.
- ``vtr_ack_engine``: a placed packet of a connection that still waits at
  the fence exit, outside the engine, when a destroy or a move to error of
  that connection starts is applied after the command and can leave a
  pending entry. The entry holds one of the 32 shared entries until the next
  command on the index clears it, so a connection destroyed and never
  created again keeps it. Packets at the engine's own intake are now
  removed by the command (``ack_engine_rx_intake``). Dropping the rest needs
  the command's generation on the engine's command port. Found by reading,
  not seen in a test.
- ``vtr_ack_engine``: a builder arm that reaches the timer after the cancel
  sent by the ACK of its own packet still starts a timer with nothing
  outstanding. Its expiry now sends a cancel with reset-backoff, so it costs
  one expiry and no lasting backoff or retry (``ack_engine_late_arm``).
- ``vtr_tx_builder`` meets the small-packet rate in its unit bench (3.01
  cycles per 64-byte frame in ``tx_builder_small``, team simulator) with no
  slack. Each packet takes three turns of the context store's record
  pipeline (requester snapshot, lock and writeback), and the lock loop
  takes one packet every three cycles only when every lock is taken in the
  cycle it is offered. Any other client of the record pipeline costs the
  builder turns, for example the ACK engine's requester locks for incoming
  ACKs, so at the top level the small-packet rate will fall below the
  stream's when both directions carry small packets. No top-level test
  measures that case.
- ``vtr_tx_builder``: the stop table keeps one generation per connection,
  the last one stopped. A frame of an older generation that was also
  stopped is sent again if its connection was created and stopped once more
  while the frame still waited in the builder. Destroy and create take far
  longer than a staged frame waits in every run so far, and such a frame
  carries the old connection number, which the peer drops as
  ``UNKNOWN_CONN``. Found by reading, not seen in a test.
- ``vtr_tx_builder``: at full size the stop table is 4,096 x 9 bits, which
  the RAM wrapper maps to 32 ``fakeregfile_128x64`` macros of which 55 of
  64 bits are unused. They add about 8,800 um2 to the builder (``make synth
  TOP=vtr_tx_builder``). A table packed several connections to a row would
  need a read-modify-write on its one write port. The whole design has not
  been synthesized again with it.
- ``vtr_tx_builder`` holds up to 1,024 taken releases (``CONN_COUNT`` when
  smaller). With more connections paced than that, a burst of due releases
  can still be refused. A waiting release also holds back its report, and
  a connection whose next departure comes due before that report is then
  released late by the wait. In ``top_pacing`` the packets of one
  connection are at least 15,000 cycles apart and the wait stayed below the
  port lateness of 6,798 cycles, so this did not happen there.
- ``vtr_pacer`` releases one connection a cycle, and its fine wheel walks
  one entry a cycle (``pacer_walk``). A schedule that brings more than one
  departure due per cycle for a while is late at any wheel speed.
- The fine wheel walks a slot in list order, not in due order, and reads
  it two slots before it opens. When a slot holds more than about 12
  entries, an entry due early in the slot can reach its release queue
  after its departure, although the walk keeps one entry a cycle.
- An insert whose departure lies in a slot already read goes straight to a
  release queue, and can wait there behind an entry of a later slot at the
  head of the same queue, up to 16 cycles. Such a departure is less than 16
  cycles after the insert. Unless the insert waited in the pacer's insert
  queue (behind a long slot walk, for example), it is therefore less than
  24 cycles after the acceptance of its report or wake-up, and its bound
  is 40 cycles from acceptance. ``pacer_rates`` shows 9 cycles from
  acceptance, where the wheel that read one slot ahead showed 0.
- The due selection compares waits saturated at 255 cycles. Heads that
  have all waited longer, which happens only while the builder holds
  releases off, are taken by queue number, not by age.
- The fine wheel's two chains per slot, next-slot register and two-slot
  lead change the pacer's design, and they have not had a design review of
  their own. Their hazards are listed in :doc:`arch/pacer`.
- On the wheel that walks one entry a cycle, the first release of a
  connection, due when the connection is accepted, comes up to 17 cycles
  after acceptance in ``pacer_rates_full`` (9 on the previous wheel),
  inside the pacer's bound of 40 for such a release. Releases known in time
  are at most 5.22 cycles late there. Taken as lateness from an ideal
  departure at acceptance, those first releases are up to a cycle past the
  requirements' 16 cycles.
- ``vtr_csr``: the default arm of the table sequencer's decode cannot be
  reached, because the dispatch finishes unknown opcodes itself, so its
  lines stay uncovered.
- The register block bench draws its stimulus and its unit models' ready
  and delays from one generator (``rng``), and the models draw on the same
  clock edge at which the stimulus resumes. The two simulators order those
  draws differently, so a seed gives other traffic in each, and a failing
  seed reproduces only in the simulator that found it. ``csr_commands``
  seed 32 passed in Verilator before its fix for that reason, and its
  traffic parted from the team simulator's at the third command. A
  generator of their own for the unit models would give one traffic in
  both, and would change the traffic of every committed seed.
- ``vtr_ctx_store`` takes one record request per cycle and, beside it, one
  configuration snapshot per cycle. A locked read-modify-write (lock and
  writeback) therefore still costs two record turns, and the record
  pipeline is the limit of the builder's small-packet rate (above). A
  configuration write closes the configuration pipeline for one cycle.
- At one ACK frame per 64-byte packet over 8 connections
  (``top_ack_rate_conns``) the ACK frame path sends all 2,000 frames, one
  every 5.99 cycles, against one packet every 6.00 cycles, so the margin
  is small. Before the ACK engine's writebacks moved to the context
  store's writeback port it sent one every 5.89 cycles, and a packet
  waited 560.1 cycles on average for its covering ACK, against 712.7 now
  (731 and 730 at most). At 5.89 the ACK path caught up on its early
  backlog, and at 5.99 it only keeps pace with the packets. Holding the
  receive side's writeback while its own lock offer waits gives back 5.89,
  so the order of those two requests at the store is what changed, and
  holding it for at most two cycles of the lock's wait leaves 5.99. With
  the new order the receive side's locks park about twice as often behind
  the builder's ACK locks. A round-robin pointer of its own for writebacks
  in the store did not change the figure, and the cause has not been
  traced further. A trace with monitors on the context store showed what
  happens when the path falls behind, as it did with a lock loop of five
  cycles (one frame every 6.49 cycles). Its lock of a connection's
  responder record then meets the receive side's lock of the next packet
  of the same connection, and 1,985 of the 2,000 receive-side locks parked
  behind an ACK frame's lock, which slowed the receive port to one packet
  every 6.06 cycles. The lock loop now takes four cycles, but the two
  paths would fall into the same lock step again if the ACK path lost more
  store turns than it does in that test. On one connection
  (``top_ack_rate``, which reports the figure and does not judge it) 344
  ACK frames still leave for the 2,000 packets, one every 34.73 cycles,
  because a connection has at most one ACK request queued and the requests
  merge while one is built.
- Placement's page walks take the host port's shared read tags once their
  two own tags are in use, up to 32 walks in all. With ``READ_TAGS`` at 32
  and every transmit check missing, walks can therefore hold most of the
  28 shared tags for a walk latency, and payload and descriptor reads wait
  for them. Nothing waits in a loop, because a walk read always finds room
  in its R buffer, but no run has measured the payload rate in that case.
- At one 64-byte WRITE every 6 cycles (``top_rx_small``) the placement
  unit's 64-entry write fence averages 52.6 entries and is full 44% of the
  time, because each entry waits out the 333-cycle host write latency.
  The rate holds at 6.00 cycles, with about 10% margin. Offered one packet
  every 4 cycles in a trial (a probe outside the repository), admission
  committed one every 5.48 cycles, limited by the fence.
- The specification sets a refusal mark only on an access refusal. An
  invalid NAK also moves the sender to error, but packets above an
  invalid-refused PSN that were already on the wire are admitted and placed,
  as the specification says. ``top_invalid_nak`` shows it: after the
  refusal of one packet in mid-message, the 16 packets A had sent above it
  were all placed, the rest of the faulty message and the whole of the
  next message, which A then flushed. Bytes of messages that complete in
  error therefore reach host memory. A mark set on an invalid refusal too
  would stop that, and is a change of the specification that has not been
  made. Clearing the mark by a create is covered by
  ``top_refusal_recreate``, which passes.
- ``top_invalid_nak`` has pauses in A's sending that break no rule of the
  specification. A trace with monitors on A's transmit checks and page
  walks (team simulator, seed 1) found two kinds. The longest, about 3,500
  cycles, is the test's own wait for quiet after its first WRITE, with
  nothing posted. Inside the faulty message A sends bursts of eight 1 KiB
  packets with pauses of about 400 cycles, because every eighth transmit
  check misses the translation cache at the 4 KiB pages of this test (the
  walker prefetches one page ahead, so every other page misses) and the
  answer waits for the page-table read, about 340 cycles at this test's
  host latency. Checks are answered in order, as the specification says,
  so the builder holds the packets behind the missing check. The last
  frame left about 100 cycles before the NAK reached A.

Verification
------------

- Resets are tested at the top level alone (``top_reset_ports``) and in
  mid-traffic (``top_reset_traffic`` and its variants). In mid-traffic the
  only access in the first cycle after reset is a register read, so a
  doorbell, a command or a register write right after a reset with traffic
  in flight is not tested.
- The link model is reset with the instance it feeds, as the MAC is, so its
  first receive beat after a reset is driven from the first clock edge
  after reset and is seen in the second cycle, the earliest that AXI4-Stream
  allows. A beat already valid in the first cycle is not driven. Likewise
  the host memory model abandons its transfers in reset, so no B or R
  response can meet the first cycle. The bench checks instead that
  ``bready`` and ``rready`` are low in reset and that no request is issued
  before ``INIT_DONE``.
- The check that ``bready`` and ``rready`` are low in reset runs in every
  top-level row in both simulators.
- The specification says that the register port answers from the first
  cycle after reset but gives no latency, so the tests check that an access
  presented in that cycle completes with the right response and data, not
  the cycle in which it is accepted.
- The Verilator build of the top-level bench's default corner, with
  coverage and every checker, needs about 700 s of CPU. It took 1,113 s of
  wall time alone on the shared machine and 2,380 s in the last CI run,
  the rest being the load around it.
  The build depends on three measures against the size of the inlined environment:
  ``no_inline_task`` on each environment task, ``-Wno-IMPURE``, and the C++
  compiler's ``-fno-access-control``, because Verilator emits the forked
  branches of a task kept as a call as private members. With
  ``-fno-inline-funcs`` in their place, most top-level tests stopped in
  Verilator on the AXI4 memory model's protocol check (an ARID reused while
  its read was in flight). That was not traced, and the option is not used.
- The pacing rows have a time-out of an hour of CPU, because their
  Verilator runs take 20 minutes or more of it.
- Lateness at the MAC port is measured (``PORT_LATE_*``) but has no bound
  in the specification. The release is not seen at the top's ports, so the
  pacing tests watch the pacer's release and the builder's report inside
  instance A by hierarchical reference. On the old wheel ``top_pacing_64``
  passed in Verilator in 1,182 s of CPU and ``top_pacing`` failed in
  Verilator after 1,968 s of CPU.
- On the wheel that walks one entry a cycle every top-level row ran in both
  simulators in the last ``.ci/run``. ``top_pacing`` fails its end check in
  Verilator (see Failing tests), and the other pacing rows pass in both.
- The formal proofs are bounded (gap tracker at depth 34, timer wheel at
  depth 64), and the unbounded attempts did not finish. The same
  properties have not yet been run as concurrent SVA in the team simulator
  apart from the units' bound checkers.
- The installed SymbiYosys reads the ``--`` line of ``gap_tracker.sby`` as
  a task with no mode and stops the whole call with an error, so a call
  without a task name never ran the gap tracker proof. ``make formal`` now
  runs each default task by name.
- The context store's pipeline model holds the configuration pipeline,
  configuration writes, the order of answers and a client that locks as the
  builder does. Its run of two clients with three records is split into
  ``ctx_pipeline_three`` (no configuration pipeline) and
  ``ctx_pipeline_three_config`` (one lock for client 0). None of the six
  pipeline runs finished inside the five-minute limit of ``make model`` on
  the shared machine at a load average of 30 to 45, with two threads each.
  Each reported no error up to 150,000 to 460,000 states, and
  ``ctx_pipeline_three`` was closest to the end (see :doc:`models`, "Sizes
  and runs"). ``retransmit_wrap_wait`` also reached the limit, with 14,683
  of its states still queued. ``make model`` therefore fails on these seven
  runs until they are cut further or run on a quieter machine.
- The port proofs of the context store, host port and completion unit are
  bounded (see :doc:`verification`), and no unbounded attempt was made. The
  context store runs with two of its four clients active, and its ``bmc``
  task stops at depth 10, before step 12, where the ``reach`` task first finds
  a lock answered after a writeback of the watched record. Only the
  ``forward`` task (depth 13, matching generations, no
  configuration records) reaches that case, so forwarding behind a
  generation mismatch or a configuration write is not proved.
- The proofs were timed only on the shared machine at a load average of
  about 130 on 8 cores, where each took 10 to 25 minutes of wall time. The
  context store's ``forward`` task spent 360 s in the solver and the
  completion proof 582 s, so both may exceed the 5-minute CI budget even on
  a quieter machine.
- Progress of a parked lock is not proved. The context store proof checks
  that every response answers one snapshot or lock of its client in order,
  so none is answered twice, but a lock that is never answered is not seen
  within a bounded depth. The snapshot bound is proved.
- The context store proof compares bits 1:0 of the returned record and not
  the zero bits above the record. The bound checker compares the whole
  response in simulation.
- The host port proof does not check that descriptor and walk reads take
  their own tags before shared ones, because the pool is chosen at the grant
  and a reserve tag can be freed before the AR is taken. W beats following
  AW order and data routing are not checked.
- At the completion unit's ports a CQE write waits for no B response. The
  rule that a CQE follows the B responses of the placement writes it covers
  is kept upstream of the unit and is not part of this proof. The proof
  covers event messages on a vector that no CQ uses and the message of one
  arm doorbell on a CQ with a moderation count of 1 and no moderation time.
- The completion checker judges a message in simulation only when its
  vector is unambiguous (an event vector that no CQ uses, or the vector of
  one CQ with no event request open), and it assumes that each arming raises
  at most one message and that a vector's messages leave in order. Over the 15
  runs of the unit bench it judged 2 to 22 event messages and 13 to 178
  armed messages per run in the team simulator, and 0 to 37 and 6 to 151 in
  Verilator (none in ``completion_rate``).
- Mutant ``m033`` (the ACK receive path's shift for a duplicate, drawn to
  replace ``m014``) survives ``ack_engine_rx`` and is waived as equivalent
  by reading: ``shift_full`` feeds only ``shift_in``, which is 0 for a
  duplicate with either value. It is not proved. eqy split ``vtr_ack_rx``
  into 4,996 partitions and had proved 336 of them after 12 minutes on the
  loaded machine, and Yosys's ``equiv_simple`` over the whole module was
  just as slow, so both were stopped. ``make mutants`` can run the eqy
  proof of a waived row whose note says ``equivalent (eqy)``.
- The test plan's cover points (see :doc:`verification`) are checked by
  the tests' own counters and model events, not by cover statements, so
  ``make coverage`` reports only the cover statements of the bound
  checkers.
- Under the load that the whole team puts on the shared machine (a load
  average of 100 to 130 on 8 cores), both formal proofs ran past their
  limit of 3,000 s in ``make formal`` (the timer wheel had reached depth 59
  of 64, and the gap tracker was still in Yosys's read). They are
  reported as undecided, which fails the step.

Timing and layout
-----------------

The last layout round added a hold and setup repair on extracted
parasitics after detailed routing (see :doc:`layout`). It overrides the
entries below where they differ.

- ``make synth`` at full size stops on the merged design: the builder's
  record update output queue grew from four to eight entries of 1,033 bits
  to keep releases on time behind page walks, and its 8,264 bits in flops
  pass the 4,096-bit limit for an array outside the RAM wrapper. The queue
  must move to RAM storage. ``make pnr-synth`` and ``make pnr-gate`` stop
  for the same reason, so neither the whole design nor its gate-level smoke
  test has been run on this design.
- Ten units meet every layout check at 256 connections: ``vtr_cc``,
  ``vtr_gap_tracker``, ``vtr_completion``, ``vtr_csr``, ``vtr_host_port``,
  ``vtr_rx_parser``, ``vtr_rto_timer`` and ``vtr_ctx_store`` in the last
  round, and ``vtr_ack_engine`` and ``vtr_pacer`` in the round before it.
- ``vtr_placement`` misses hold by about 600 ps at WC after the clock tree
  and by 676.1 ps after global routing, with over 100,000 hold buffers,
  because its 2,193 input bits are timed from the ideal clock edge against
  a clock tree of about 600 ps. Its layout was stopped in global routing.
- ``vtr_wq_fetch`` and ``vtr_tx_builder`` are not laid out.
- The timer wheel's head RAM is never read and written in one cycle, so the
  second bank of its two-bank RAM is never written and holds two
  ``fakeram7_2048x39`` macros to no use. Synthesis keeps them, so that the
  equivalence check has a partner for every macro of the RTL.


- The whole design meets 3,000 ps at full size by 37 ps by the synthesis
  layout estimate (``make synth``: 1,503,868 cells, 340,008 of them
  registers), on a path in the receive fetch into its retry queue, once the
  SACK message port's two 64-step chains became parallel prefixes. Before
  that change the port missed by 705 ps. This run came before the ACK
  engine's ready-path change and the reset of the banked RAM's bank table,
  and it has not been repeated since. Unit figures are in
  :doc:`architecture`, "Timing at full size".
- ``make pnr`` has routed eight of the thirteen units at 256 connections
  with no router violation and no unrouted net, setup and hold met at WC
  and BC, and each routed netlist proved equal to its RTL: the congestion
  control unit, the completion unit, the host port, the register block,
  the receive parser, the gap tracker, the timer wheel and the context
  store (``make pnr TOP=<unit> SDC=syn/unit_ports.sdc
  PNR_DIR=build/pnr-<unit>``, figures in :doc:`layout`). The RAM wrappers use the one-port ``fakeram7`` macros
  alone, and a 1R1W array is two one-port banks with a live-value table,
  because no layout with the register-file macros routed clean.
- The ACK engine is not laid out. Its synthesis at 256 connections with
  every port budgeted (``make synth TOP=vtr_ack_engine
  SYNTH_PARAMS=CONN_COUNT=256 SDC=syn/unit_ports.sdc``) missed the clock by
  10.1 ps by the layout estimate, from the receive drain queue's read
  pointer through the completed-read valid to ``s_ack_in_ready`` (an
  earlier run missed by 10.8 ps to ``s_expiry_ready``). That valid no
  longer gates either ready output (see :doc:`arch/ack_engine`, "Sender
  side"), and the same synthesis now meets the clock by 58.1 ps. ``make
  pnr`` has not been rerun on the ACK engine. At full size it now meets the
  clock by 56.4 ps (``make synth TOP=vtr_ack_engine``), against 105.3 ps in
  the run quoted above, and the paths behind that change were not read.
- The pacer, placement, the work-queue fetch and the transmit builder are
  not laid out, for lack of time in this round. The last three are several
  times the size of any unit laid out so far. With the ACK engine, five of
  the thirteen units have no layout after the second attempt with the
  one-port macro approach, and this is recorded as the layout's miss. The
  best figure is the eight clean units above.
- The whole design at 256 connections synthesizes to 1,026,296 cells and
  318 macros and meets the clock by 40.2 ps by the layout estimate. It is
  not laid out whole, because it is far past 40,000 cells.
- The gate-level smoke test (``make pnr-gate``) passes on the netlist of
  the whole design at 256 connections since the live-value table of the
  banked ``vtr_ram_1r1w`` is reset (see :doc:`layout`, "Gate-level
  test"). It is one seed of one test, and it is not part of CI.
- The four-state RTL run of ``top_smoke`` passes its own checks but exits
  with an error from bound checkers. The work-queue doorbell's peek RAM is
  read at an unknown address in most cycles, because the read is enabled
  in every cycle at ``drop_conn``, which is only defined in the cycle
  before ``drop_valid``. Placement's fence entry queue and the context
  store's first response queue return words with unknown bits. None of
  these was traced. None reached a valid or ready of the netlist in the
  gate-level smoke test.
- A four-state run is not a test row. The RTL rows start from random
  two-state values, so only the gate-level test sees a register or RAM
  entry that decides control without a reset.
- The gate-level shell checks ``m_axi_wlast`` and ``m_axis_tx_tlast`` only
  while their valids are asserted. Both ride in data queues that are not
  reset and are unknown after reset while their valids are low, which the
  AXI reset rules allow.
- Every one-port macro type routed clean alone in the harness. Of the
  register files only ``fakeregfile_128x64`` was laid out, and it did not
  route clean. The two smaller ones have no trial. The first trial of
  ``fakeram7_64x28`` stopped in the clock tree step, when the second hold
  repair reached its buffer limit in a harness of more ports than cells.
  The hook now lets that stop pass to the final report, and the rerun met
  everything.
- The ``fakeram7_2048x39`` harness layout misses hold at BC by 1.7 ps, from
  a register into the macro's write data (``make pnr TOP=vtr_macro_harness
  RTL_FILELIST=syn/harness/harness.f
  RTL_TOP_FILE=syn/harness/vtr_macro_harness.v PNR_PARAMS=MACRO_TYPE=8
  SDC=syn/unit_ports.sdc CORE_UTILIZATION=3 PNR_DIR=build/pnr-h8``). That
  trial repaired hold to zero. Hold is now repaired to a 20 ps margin
  (``HOLD_SLACK_MARGIN``), and every unit laid out since met hold at both
  corners, but the harness trial itself has not been rerun.
- A 1R1W array built from two banks holds twice its bits in macros, and its
  live-value table adds one flop per row: 31,040 flops at 256 connections
  and 122,944 at full size. The table read sits in front of the bank
  address. The full-size timing above was measured with the register-file
  macros and has not been rerun with the banked arrays.
- The ``fakeram7_128x64`` harness layout misses hold at its input ports
  (worst -115.5 ps at WC). It was laid out before the second hold repair was
  added, and the resizer's own buffer limit stopped at 139 buffers in a
  block with more ports than cells. The harness serves routing trials only.
