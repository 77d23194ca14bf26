Known issues
============

Every failing test, missed target and missing piece is listed here with its
reason. Work can land with entries here, but a release has none that is a
missing feature, a data corruption or a hang. Failing tests stay in the
suite and are named in ``dv/known_failing.tsv``, so CI runs and reports them
without failing.

Failing tests
-------------

The results are from ``make test`` in both simulators. Every top-level row
runs in both (see :doc:`verification`, "Builds and runs").

- ``top_pacing`` (1,024 connections at a 1 KiB MTU, averages of 0.0195 to
  0.156 Gb/s, 90 Gb/s in all, peaks a quarter above): 413 releases are more
  than 16 cycles late, the latest by 114 cycles (team simulator). Every
  connection's rate at the release is within 0.1% of its average (largest
  error 0.0045%), no release is ahead of the peak's leaky bucket, nothing
  is resent and every byte matches the model. The ideal schedule of this
  load, computed by the test from the programmed rates and each
  connection's first release, brings up to 278 departures due in 1,000
  cycles and 760 in 10,000, where the stream sends 55.6 and 555.6 frames.
  In a few clusters dozens of connections fall due within a few wheel
  slots. The test also reports how late one release a cycle alone makes
  this schedule: at most 9 cycles, none more than 16. So the target holds
  for this load at one release a cycle, and the fine wheel's walk of one
  entry every two cycles (see Units) is what is left to fix.

  Traces with monitors bound into the design found the first late release
  in the first such cluster, about 50,000 cycles after the first release.
  Before the builder held taken releases, it was 17 cycles late, with the
  8-entry release queue and all 16 set-up entries full, the entries
  waiting for descriptor lookups (about one answer every 10 cycles), and
  the packet queue and staging empty. Later in that wave the packet queue
  and all 32 staging slots were full and the stream carried a beat every
  cycle, one frame every 18 cycles. With the builder's release queue the
  first late release is 19 cycles late and the builder refused no release
  up to it. Releases left one every two cycles, the rate at which the fine
  wheel walks a slot list, and lateness grew by a cycle in two. Port
  lateness reaches 6,834 cycles, because the released frames wait for the
  stream, which sent at most 56 data frames in any 1,000 cycles. The same
  test at 64 connections (``top_pacing_64``) passes, with every release
  within 7 cycles.
- ``top_rx_small_send`` (2,000 64-byte SENDs on one connection, offered one
  every 6 cycles, 100 cycles of host latency): every SEND is admitted, with
  no RNR, and the port takes one frame every 6.00 cycles, but the receive
  CQEs come one every 6.33 cycles, about 600 cycles behind at the end, and
  the test allows 64. A trace in the team simulator counted packets placed,
  receive descriptors consumed and CQEs written, and the three stayed
  within two of each other all through the run, while placement fell
  behind the port by about 130 packets, which the ingress buffer held. So
  the CQEs follow placement, which commits one SEND every 6.33 cycles.
  Lookups never waited and their answers were taken at once. The stage
  that sets the 6.33 cycles has not been traced (see
  ``top_rx_small_send_conns``).
- ``top_rx_small_send_conns`` (the same SENDs over 8 connections in turn,
  1 us host latency): every SEND is admitted and every receive CQE is
  written, with no drop, but the port takes one frame every 7.62 cycles and
  the CQEs come one every 8.08. Receive descriptor lookups never waited and
  their answers were taken at once. The gap tracker's verdict waited in
  8,505 cycles of the run (4,777 on one connection), in every one of them
  because placement's admission had no packet in its deciding stage, and
  admission's lookup stage was busy 4.0 cycles per packet. The limit is
  therefore ahead of admission's later stages and outside the work-queue
  fetch, and it has not been traced further.
- ``wq_fetch_rate``: the work-queue fetch takes one descriptor every 21.0
  cycles and retires one message every 2.51, against 1 and 1 (see Units).
  It consumes one receive descriptor every 1.06 cycles, against 6.

Missed targets
--------------

- Pacing at the top level with 1,024 connections at 90% of the line rate
  (``top_pacing``): releases up to 114 cycles late against 16. The rate
  and peak targets are met at the release. With 64 connections
  (``top_pacing_64``) every target is met at the top level. Holding taken
  releases in the builder brought the worst release from 7,807 to 114
  cycles late. The test's figure for one release a cycle is 9 cycles, so a
  fine wheel that walks one entry a cycle, or reads its slots further
  ahead, should meet it. Neither has been built.
- Receive rate for 64-byte SENDs: no SEND is dropped any more, and one
  connection at 100 cycles of host latency takes one every 6.00 cycles, but
  its receive CQEs come one every 6.33 (``top_rx_small_send``), and 8
  connections at 1 us take one every 7.62 cycles (``top_rx_small_send_conns``),
  against 6. 64-byte WRITEs on one connection meet it (``top_rx_small``, 6.00
  cycles), and so do mixed WRITE, READ_REQUEST and SEND packets on one
  connection at one SEND every 24 cycles (``top_rx_mixed``), with RNR
  retries allowed by the specification.
- Recovery goodput depends on whether the random loss hits the last
  packet of a connection's last message. Such a loss shows no hole to the
  receiver and is recovered only by the retransmission timeout (16 us in
  ``top_recovery``, about 6% of its run). On the merged design the
  committed seed of ``top_recovery`` gives 100.1% of lossless in the team
  simulator and 99.4% in Verilator. Before the last merges, seed 2 reached
  94.8% against 95%, because its loss draws hit such a packet (see
  :doc:`arch/wq_fetch`, "Retire", for the trace), and seed 1 reached 92.8%
  with the builder's release queue alone, which was not traced.
  ``top_recovery_tail`` loses only one such packet and reaches 94.7% in the
  team simulator and 93.4% in Verilator, so it fails. Nothing sends a probe
  or asks for an ACK earlier than the timeout when a connection's last
  packet goes unacknowledged, and that is a change to the retransmission
  protocol and its model, not made here.
- One connection at 1 us of host latency gets 23.7 receive descriptors per
  host round trip, one every 14.06 cycles against one SEND every 6
  (``wq_fetch_rate``), because ``DESC_CREDIT`` bits 21:16 allow at most 32
  descriptors read ahead and about 60 are needed. The receive fetch has 16
  reads of eight descriptors and the host port 32 descriptor beats in
  flight, enough for 64.
- Work-queue fetch take and retire rates (``wq_fetch_rate``), above.
- Layout: ``make pnr`` has not routed clean (see below).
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
  (see :doc:`verification`). No top-level row had been reached.
- CI at half an hour: not met. The last ``.ci/run`` on main took 4,832 s on
  the shared machine. Its two-instance builds took 2,380 s and 1,387 s
  there, but the default corner's build needs about 700 s of CPU, so on a
  machine of its own it takes three to four minutes. The run is bound by
  ``top_pacing`` in Verilator after it, which needed 33 minutes of CPU, and
  by its total work, which the parts measured since put at 19,100 to 26,500
  CPU seconds, 40 to 55 minutes on 8 cores (see
  :doc:`verification`). The limits stay at 6,300 s for the test step and
  6,900 s for ``make ci``.

Units
-----

- ``vtr_wq_fetch`` is still one engine in a 2,512-line file for the send
  fetch, take, retire requests and command paths, against the rule of no
  module past about 600 lines of logic and no one-request-at-a-time engine
  where a rate is specified. Doorbells, wake-ups, responder slots, the
  query port, the message map and the receive side are modules of their
  own, and doorbells never wait. The map takes one operation a cycle, and
  a retire streams its messages through it (2.51 cycles per message at 8
  messages per request), but each request still spends about 12 cycles in
  the engine around its stream. A take sends its three map operations one
  after the other (21.0 cycles), and the lookup port holds one lookup at a
  time. The take and retire pipelines of the design note's plan, the send
  list per connection, the split of ``vtr_wq_fetch.v`` and the move of the
  4 x ``CONN_COUNT`` doorbell and wake-up flags into a RAM are not built.
- A full set in the message map or receive cache parks the ring until an
  entry is freed, so reads are bounded by freed entries, but the wait has
  no bound in time, and a take into a full message set is retried by the
  builder until a message of that set is acknowledged. Every map set keeps
  its last way for a bound message, so fetched descriptors alone never fill
  a set and the takes of two connections cannot wait on each other's.
  ``wq_fetch_map`` checks the rule on the map alone, and no test has built
  that crossing in the whole unit.
- Seed 26 of ``wq_fetch_read_errors`` and seed 13 of
  ``wq_fetch_retire_reads`` were reported failing on an earlier state of
  the retire stream. Neither fails on the design as it stands, nor on the
  design without the stream, in either simulator, so their cause has not
  been traced. Both are now committed seeds.
- The receive fetch inserts reads in the order it issued them across all
  connections, so a read that the host answers late holds the inserts of
  every read issued after it. A full receive cache set still parks its ring
  until an entry of any connection is freed, with no bound in time, and no
  connection has entries of its own. Neither has been seen to cost a
  packet in a test.
- The receive cache refuses the inserts of a connection for the two cycles
  after one is refused, which covers exactly the inserts that the receive
  fetch can offer before it sees the refusal. A cookie is freed a fixed three
  cycles after its last insert, the cache's answer latency. Both rest on
  that latency, and no assertion ties them to it.
- READ floods and responder slots. The retire walk frees a read
  response's slot once it is acknowledged, without waiting for earlier
  READs, and both READ floods pass on seeds 1 to 3 in the team simulator.
  A READ_RESPONSE whose PSNs follow a READ_REQUEST refused with RNR still
  cannot be acknowledged cumulatively until the peer takes that request, so
  its slot stays held. The READ slot model (``make model``, run
  ``read_slots_cumulative``, see :doc:`models`) shows that two ends can hold
  every slot this way at once, with one slot at each end and two READs
  each: each end takes the other's first READ_REQUEST, refuses the second
  with RNR, and sends the response of the first after the refused request,
  so neither slot is ever freed and both ends resend the refused request
  forever. The same model with a slot freed when its response is
  selectively acknowledged (``read_slots_sack``) finds no such state. The
  specification frees a slot only at the cumulative PSN, so this is a fault
  of the specification, and the fix (free the item when its last packet is
  selectively acknowledged, or send no READ_RESPONSE behind a refused
  request) is a change of the work-queue fetch that has not been made. The
  top-level READ floods, with 1,024 slots, have not reached the state, and
  no top-level test builds the counterexample yet.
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
- ``vtr_tx_builder`` meets the small-packet rate in its unit bench (3.02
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
  port lateness of 6,834 cycles, so this did not happen there.
- ``vtr_pacer`` releases one connection a cycle, and its fine wheel walks a
  slot list at one entry every two cycles, starting one slot ahead of the
  slot's opening. Each connection beyond about four due in one slot
  therefore reaches the release queues two cycles after the one before it.
  A schedule that brings more than one departure due per cycle for a while
  is late at any wheel speed.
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
  every 5.97 cycles, against one packet every 6.00 cycles, so the margin is
  small. A trace with monitors on the context store showed what happens when
  the path falls behind, as it did with a lock loop of five cycles (one
  frame every 6.49 cycles). Its lock of a connection's responder record then
  meets the receive side's lock of the next packet of the same connection,
  and 1,985 of the 2,000 receive-side locks parked behind an ACK frame's
  lock, which slowed the receive port to one packet every 6.06 cycles. The
  lock loop now takes four cycles, but the two paths would fall into the
  same lock step again if the ACK path lost more store turns than it does
  in that test. On one connection (``top_ack_rate``, which reports the
  figure and does not judge it) 344 ACK frames still leave for the 2,000
  packets, one every 34.73 cycles, because a connection has at most one ACK
  request queued and the requests merge while one is built.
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
  instance A by hierarchical reference. ``top_pacing_64`` passed in
  Verilator in 1,182 s of CPU. ``top_pacing`` failed in Verilator as listed,
  after 1,968 s of CPU.
- The formal proofs are bounded (gap tracker at depth 34, timer wheel at
  depth 64), and the unbounded attempts did not finish. The same
  properties have not yet been run as concurrent SVA in the team simulator
  apart from the units' bound checkers.
- The installed SymbiYosys reads the ``--`` line of ``gap_tracker.sby`` as
  a task with no mode and stops the whole call with an error, so a call
  without a task name never ran the gap tracker proof. ``make formal`` now
  runs each default task by name.
- The context store's pipeline model now holds the configuration pipeline,
  configuration writes, the order of answers and a client that locks as the
  builder does, and a run of two clients with three records is back. None
  of its five runs has finished: they were started once on the shared
  machine while it ran more than 100 jobs on 8 cores, had reported no error
  after about 20 minutes, and have not been shown to fit the five-minute
  limit (see :doc:`models`).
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

- Every unit meets 3,000 ps at full size by the synthesis layout
  estimate, and so does the whole design, by 90.5 ps on a path from the
  ACK engine's receive drain queue into the parser's field FIFO (``make
  synth``). The ACK engine's receive
  drain, which set the whole design's worst path (a miss of 76.2 ps into
  the work-queue fetch's request key), now leaves through a two-entry
  register slice. Of the units changed last, the work-queue fetch meets by
  110.7 ps alone, placement by 21 ps, the builder by 88.2 ps and the ACK
  engine by 105.3 ps (both rerun on the units as they stand). Figures in :doc:`architecture`, "Timing at full
  size".
- ``make pnr`` has routed one unit clean, not the whole block. The RAM
  wrappers now use the one-port ``fakeram7`` macros alone, and a 1R1W array
  is two one-port banks with a live-value table, because no layout with the
  register-file macros routed clean (two attempts with flow settings, then a
  lone ``fakeregfile_128x64`` in the macro harness, which left 137 to 318
  violations per router round, 314 of the last 318 on M4 at its pin edge
  against its own supply pins). The congestion control unit at 256
  connections then routed with no violation and no unrouted net, met setup
  and hold at WC and BC (worst 329.1 ps setup and 6.1 ps hold), and its
  routed netlist was proved equal to the RTL (``make pnr TOP=vtr_cc
  SDC=syn/unit_ports.sdc PNR_DIR=build/pnr-cc JOBS=2``). Figures in
  :doc:`architecture`, "Layout".
- The whole block at 256 connections was not laid out with the new RAMs, and
  its synthesis at that size was stopped by the one-hour limit of ``make
  synth`` on a loaded machine (317 s of processor time in that hour), so
  there is no netlist of the whole design with these RAMs. The gate-level
  smoke test and the run from X (``make pnr-gate``) have therefore not been
  run. The macro count of about
  300 at 256 connections is worked out from the RAM sizes and the tiling
  rule, not read from a netlist.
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
  SDC=syn/unit_ports.sdc CORE_UTILIZATION=3 PNR_DIR=build/pnr-h8``). Hold
  is repaired with no margin, and the routed parasitics took the last
  picoseconds back. A hold margin in the config (``HOLD_SLACK_MARGIN``) is
  the likely cure but has not been tried, because it would change the
  congestion control unit's layout, which has not been redone.
- A 1R1W array built from two banks holds twice its bits in macros, and its
  live-value table adds one flop per row: 31,040 flops at 256 connections
  and 122,944 at full size. The table read sits in front of the bank
  address. The full-size timing above was measured with the register-file
  macros and has not been rerun with the banked arrays.
- The ``fakeram7_128x64`` harness layout misses hold at its input ports
  (worst -115.5 ps at WC). It was laid out before the second hold repair was
  added, and the resizer's own buffer limit stopped at 139 buffers in a
  block with more ports than cells. The harness serves routing trials only.
