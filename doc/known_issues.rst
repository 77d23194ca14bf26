Known issues
============

Every failing test, missed target and missing piece is listed here with its
reason. Work can land with entries here, but a release has none that is a
missing feature, a data corruption or a hang. Failing tests stay in the
suite and are named in ``dv/known_failing.tsv``, so CI runs and reports them
without failing.

End-to-end traffic
------------------

- Traffic between two instances first stopped after the first data frame
  when two or more connections were active. The stall was a cycle across
  four units:

  - the packet builder holds a release while it waits for its transmit
    check from placement;
  - placement's page walk data waited on the host port's shared R channel
    behind a descriptor beat, because the host port followed only the ready
    of the client at the head;
  - the work-queue fetch did not take that beat, because it waited to push
    a wake-up into its full wake-up queue;
  - the pacer takes no wake-up while its release register is held.

  The host port now buffers descriptor and walk read data per client, with
  an AR issued only when the client's buffer has room for all its beats.
  With that change ``top_smoke`` (6 connections, SEND, WRITE and READ both
  ways) exchanged 130 data frames and 76 to 78 ACK frames in each direction
  and all 168 CQEs came back, checked against the reference model. Since
  ``CONN_QUERY`` returns the work-queue fetch's done indices as consumer
  indices, the test passes. The pacer now takes a wake-up of the connection
  held for release at once, and the builder takes releases into a queue, so
  neither link of that cycle remains.
  and all 168 CQEs came back, checked against the reference model. The
  pacer's refusal of wake-ups while a release waits is still a weakness.

- The two-instance tests were then run in the team simulator.
  ``top_registers``, ``top_destroy_reads`` and ``top_deregister`` pass, and
  run in CI. Since ``CONN_QUERY`` returns the gap tracker's expected PSN and
  the timers' current RTO, ``top_completions``, ``top_late_duplicate``,
  ``top_wait_long_message``, ``top_rate_change``, ``top_recovery`` (98.9%
  goodput at 0.1% loss and 1% reordering against the 95% target, measured
  by ``make test-e2e``) and
  ``top_ecn_cc`` pass as well. ``top_smoke``, ``top_traffic``,
  ``top_commands``, ``top_fence_order``, ``top_psn_wrap``,
  ``top_read_reorder``, ``top_read_then_write`` and ``top_read_slots``
  failed only on the send queue consumer index, which counted the READ
  responses that a connection sends. With the consumer indices taken from
  the work-queue fetch's done indices they pass on their seeds of
  ``dv/top/tests_e2e.tsv`` in the simulator (``make test-e2e``).
- Failing on the design:

  - ``top_admission_refusal``: the receiver sends an access NAK for every
    packet of the faulty WRITE that arrives after its NAK has left (4 for
    one fault, the test expects 1), and it places the later WRITE of the
    same connection, whose PSNs lie above the refused one.
  - ``top_reset_traffic``: after the peer resets, the survivor's
    connections complete with ``RETRY_EXCEEDED`` and then ``FLUSHED`` and
    enter error with their events, but after the flush the first packet of
    a flushed message is still sent.
  - ``top_admission_refusal``: fails only on the NAK counters, which have
    no source yet.
    The access NAK now completes the WRITE with ``REMOTE_ACCESS``, moves the
    connection to error with its event, and no later message is placed.
    connections now enter error with ``RETRY_EXCEEDED``, raise their events
    and show ``ERROR`` in the query, because transmit, ACK and receive
    faults are now also reported to the register block. The test still
    fails because the first packet of a flushed message is sent after its
    flush completion. The work-queue fetch flushes as soon as it takes the
    fault, before the register block has written the error state that stops
    the builder. Holding the fault back from the work-queue fetch until the
    state is written stopped the flushes altogether (no ``FLUSHED``
    completion came), so the faults still reach both at once.
  - ``top_admission_refusal``: after a bounds fault mid-message the sender
    neither completes the WRITE with ``REMOTE_ACCESS`` nor enters error, and
    later messages are placed.
  - ``top_rx_small``: back-to-back 64-byte WRITEs at one every 6 cycles are
    mostly dropped (``LENGTH``, ``OVERFLOW``, ``INVALID``) with ``tready``
    low for long stretches, although spaced frames are taken.
  - ``top_rx_small``: the bench fills each frame's payload into a queue
    declared inside its loop and never cleared, so frame ``n`` carries
    ``64 (n + 1)`` bytes and most frames are dropped (``LENGTH``,
    ``OVERFLOW``, ``INVALID``) as they should be. With the queue cleared,
    in a copy of the bench run outside the suite, all 2,000 WRITEs were
    admitted and placed, one every 7.30 cycles against the target of 6.
    The ACK engine then takes a placed event about every 7.3 cycles, so the
    64-entry write fence fills and admission waits for it.
  - ``top_throughput`` and ``top_read_flood``: with 64 connection pairs a
    doorbell write got no B response and the register port hung. The
    work-queue fetch waited for the pacer to take a wake-up, the pacer took
    none because its insert queue was full, that queue drains only through
    a release, and the builder took no release while it waited for the
    pacer to take its report. Doorbells and wake-ups of the work-queue
    fetch no longer wait for anything (``wq_fetch_hang``), and the register
    port no longer hangs in either test, but the pacer and builder still
    wait for each other: traffic stops within about 250,000 cycles with the
    builder in its report state, a release offered and the pacer's insert
    queue at 24 of 32.
  - ``top_read_flood``: with more READs than responder slots the last READ
    of every connection end never completes.
    of every connection end never completes. This could not be seen in the
    test as it stands, because the stall above comes first. With the
    pacer's report taken regardless of its insert queue (a local trial, not
    committed), no CQE came in 1,200,000 cycles. End B had given all 1,024
    responder slots, refused 56 READ_REQUESTs and retired only 100
    messages, because nothing retires while one of its own READs waits. Its
    connections held 64 fetched READs each (the send credit), so no more
    were read. End A had granted 1,377 slots with 642 still free, and end B
    was asked for no slot after the 56 refusals. The wait is between the
    ACK engine's retirement rule and the responder slots, which are freed
    only when their read response retires.
- Every top-level test now runs in CI (``make test``) on one of two shared
  builds of the two-instance bench, in Verilator and in the team simulator.
  ``top_registers``, ``top_registers_small``, ``top_destroy_reads`` and
  ``top_deregister`` pass. The failing ones are listed in
  ``dv/known_failing.tsv`` with what each saw, and are summed up here. The
  results below are from the team simulator. The Verilator runs of the
  two-instance bench have not been seen to the end, because its build
  (about 105 MB of C++) takes most of an hour on a loaded machine, so the
  failures are listed for both simulators until they are. A build of the
  same C++ at ``-O0`` gave the same verdicts for the six tests run on it:
  ``top_registers``, ``top_deregister`` and ``top_destroy_reads`` pass, and
  ``top_smoke``, ``top_read_reorder`` and ``top_late_duplicate`` fail only
  on the consumer index.

Failing tests
-------------

The results are from ``make test`` in the team simulator, and in Verilator
for the short set (see :doc:`verification`, "Builds and runs").

- ``top_admission_refusal``: after a bounds fault in the middle of a WRITE,
  the sender completes the WRITE with ``REMOTE_ACCESS`` and enters error,
  but the receiver sends an access NAK for every packet of the faulty WRITE
  that arrives after its first NAK has left (4 for one fault, where 1 is
  expected), and it places the later WRITE of the same connection (1,493
  host bytes differ from the model), whose PSNs lie above the refused one.
  The specification suppresses a second NAK only while the first waits. A
  per-connection refusal mark that drops later packets above the refused
  PSN without a NAK would close both, and is not built.
- ``top_rx_small``: 2,000 back-to-back 64-byte WRITEs of one connection are
  all admitted and placed, but one every 7.27 cycles against the target of
  6. The ACK engine's receive side takes a placed event of one connection
  every 6 cycles with no margin, so contention at the context store pushes
  it past the budget, the 64-entry write fence fills and admission waits.
  Events of different connections overlap (3.5 cycles each on four), so
  the limit is the read-modify-write loop of a single connection.
- ``top_read_flood`` and ``top_read_flood_small``: with more READs posted
  than responder slots, the last READ of every connection end never
  completes (64 CQEs missing after 3,000,000 cycles). The ACK engine
  retires nothing on a connection while one of its own READs waits for its
  response, so the responder slots, which are freed only when their read
  response retires, stay held, and the READ_REQUESTs refused with RNR are
  not asked again. A stall of the ACK engine's send side on a full RNR wait
  ring was found on the way and fixed; the test still fails on the
  retirement rule.
- ``top_gap_exhaustion`` (64-connection, 2-range build, 4% loss): every
  message completes with the right data, but no packet is dropped as
  ``NO_RANGE``. With 48 pairs paced together each connection has few
  packets in flight, so two ranges suffice and the test does not reach its
  case.
- ``top_pacing``: every release is within 14 cycles of its ideal departure,
  against 16, but the test takes each connection's rate from the frames'
  cycles at the MAC port, where the port lateness enters (up to 1,314
  cycles at start-up), and fails its rate check by up to 9%. The
  specification takes the rate at the release. It also checks 8
  connections with a 1% tolerance, where the requirement is 1,024 within
  0.1%, which only the pacer's unit bench measures.
- ``top_wire_format``: its ``oversized`` case pads a 294-byte frame to 4,300
  bytes and expects ``OVERFLOW``, but the frame length then disagrees with
  the IP length, and the lowest-cause rule counts it as ``LENGTH``. The
  bench case is wrong. Every other malformed frame is refused with the
  cause the specification gives and changes no host byte.
- ``wq_fetch_rate``: the work-queue fetch takes one descriptor every 21
  cycles, retires one message every 9.75 and consumes one receive
  descriptor every 9.02, against 1, 1 and 6 (see Units).
  - ``top_reset_traffic``: after the peer resets, the survivor's
    connections complete with ``RETRY_EXCEEDED`` and then ``FLUSHED``, but
    the query still shows READY, no event is raised, and the model sees a
    message start with no descriptor posted.
  - ``top_admission_refusal``: a SEND posted before its receive descriptor
    gets no RNR NAK, and after a bounds fault mid-message the sender neither
    completes the WRITE with ``REMOTE_ACCESS`` nor enters error.
  - ``top_rx_small``: of 2,000 back-to-back 64-byte WRITEs one every 6
    cycles, 1 is admitted, one packet taken every 1,002.5 cycles.
  - ``top_throughput`` and ``top_recovery_throughput``: with 64 connection
    pairs a doorbell write gets no B response and the register port hangs,
    so neither the 100 Gb/s throughput target nor the recovery ratio on that
    load is measured.
  - ``top_read_flood`` and ``top_read_flood_small`` (32 read tags): with
    more READs than responder slots the last READ of every connection end
    never completes (64 CQEs missing).
  - ``top_traffic`` seed 2: instance B stops after two data frames. Its
    work-queue fetch waits in ``S_RD_SQ_WAKE`` to push a wake-up that the
    pacer does not take while it holds a release, and the builder holding
    that release waits for a descriptor lookup from the same work-queue
    fetch. The cycle appeared when the ACK engine's connection commands
    began to take three cycles instead of one, and the same hang follows on
    the earlier design from delaying the old done pulse by three cycles, so
    the timing only exposes it.
  - ``top_reincarnation``: messages on a re-created connection never
    complete. The ACK engine now clears the connection on destroy and
    create, but on the end whose old messages were still being paced the
    pacer takes the new incarnation's wake-ups and never releases it.
  - ``top_read_flood``: both ends stop with every window full of READ
    requests that the peer refuses with RNR NAKs, because every responder
    slot holds an admitted READ whose response cannot be sent. A
    READ_RESPONSE takes PSNs of the responder's own window, which is full
    of its own refused READ requests, so neither end can free a slot.
  - ``top_read_flood``: the ACK engine's send side stops for good. Its
    intake register holds an event that waits for room in the RNR wait
    ring (16 entries, full after many RNR NAKs), and the ring is emptied
    only by ended waits, which enter through the same intake register. No
    expiry or ACK frame is taken after that, so the timer's output holds
    one expiry and every connection with work outstanding stops.
  - ``top_reincarnation`` now fails only on the send queue consumer index
    of ``CONN_QUERY``. ``top_reset_traffic``, ``top_wait_lost_first`` and
    ``top_throughput`` pass (127.7 Gb/s each way at once, measured by
    ``make test-e2e``).
    complete.
  - ``top_pacing`` (64 connections, 1 KiB MTU, averages of 0.1 to 1.99
    Gb/s summing to 66.9 Gb/s, peaks 25% above): releases are up to 17,919
    cycles late against 16, both in the first 40,000 cycles and after them.
    The connections fall behind their schedules, so the rate at the
    release, bounded from the first beats at the port and the port lateness
    maximum after start-up (3,553 cycles), is below 0.1% of the average on
    51 of 64 connections (connection 112 at 0.7211 to 0.7251 bytes per
    cycle against 0.7350, 1.6% slow at the port). The other 13 are within
    the bound, which is too wide to decide at 0.1%. The same load at a 4 KiB
    MTU (a trial, not committed) also had releases up to 15,895 cycles late,
    with every rate within 0.032% at the port. With 8 connections at 4 KiB
    the releases were within 14 cycles.
  - ``top_ecn_cc``, ``top_wait_lost_first`` and ``top_admission_refusal``
    also fail on counters that no unit drives yet (ECN, CC decreases,
    retransmissions).
  - ``top_wait_lost_first`` and ``top_admission_refusal`` also fail on
    the retransmission counter, which the builder does not drive yet.

Missed targets
--------------

- Receive rate: one 64-byte packet every 7.27 cycles at the top level
  against 6 (``top_rx_small``). The parser alone takes one every 6.00
  cycles and admission one every 4.01.
- Layout: ``make pnr`` has not routed clean (see below).
- The coverage target (90% of lines and branches) is not yet measured over
  the whole suite, and coverage, formal and the SVA runs of the formal
  properties are not yet CI checks.
Failing tests in CI
-------------------

- ``top_wire_format`` fails on its ``oversized_consistent`` case. It sends
  a WRITE that repeats the PSN of an admitted WRITE with 4,200 bytes of
  payload, with IP, UDP and CRC fields that match the frame, so the frame
  is past the ingress limit. ``DUPLICATE``, ``INVALID`` and ``OVERFLOW``
  all apply and the lowest-cause rule gives ``DUPLICATE``, but the design
  counts ``OVERFLOW``. The padded ``oversized`` case, whose frame length
  disagrees with its IP length, is counted ``LENGTH`` as specified. The
  READ_RESPONSE with no outstanding read and the payload longer than the MTU
  are refused with ``INVALID`` and change no host byte, and the ACKs ahead of
  the next PSN are dropped as ``WINDOW``.

- ``wq_fetch_rate`` fails because the work-queue fetch misses its take,
  retire and receive consume rates (see Units below). It measures them on
  directed traffic and fails while any misses its target.
  - ``top_ecn_cc`` and ``top_wait_lost_first`` fail on counters that no
    unit drives yet (ECN marks, CC decreases, retransmissions).
  - ``top_wire_format`` fails on seven kinds of malformed frame. A
    READ_RESPONSE that matches no outstanding read is admitted and placed
    instead of being refused with ``INVALID``, a payload longer than the
    MTU is counted ``DUPLICATE`` instead of ``INVALID``, and the
    out-of-bounds, ACK-ahead, IPv4 UDP checksum, IPv6 write-wrap and
    oversized cases count the wrong drop cause.

Integration
-----------

- Statistics without a source yet: ``TX_ACKS``, retransmissions, timeouts,
  NAKs by syndrome, ECN marks and the MAC-port lateness histogram read zero.
  The ACK engine now pulses ``stat_nak_*``, ``stat_ecn_echo``,
  ``stat_timeout``, ``stat_retry_exceeded`` and ``stat_holes_marked``, which
  the top level leaves open until the register block counts them.
- The ACK engine has no command port. The top level answers the register
  block's ACK engine operations (create, destroy, move to error) with a done
  pulse, so the engine never clears per-connection state of its own on
  destroy. Its pending-entry table frees entries of an old generation at the
  first event of the new one.
- A connection modify that changes the RTO reuses the timer's create, which
  cancels a running arming. A connection whose packets are all lost at that
  moment waits for new traffic.
- Statistics without a source yet: timeouts, NAKs by syndrome and ECN marks
  read zero. ``TX_ACKS``, ``TX_RETRANSMITS`` and the MAC-port lateness
  histogram are driven by the packet builder.
- Statistics without a unit pulse yet: ``TX_ACKS`` and ``TX_RETRANSMITS``
  (builder), ``NAK_TX_RNR``, ``NAK_TX_ACCESS`` and ``NAK_TX_INVALID`` (ACK
  engine) and the port lateness histogram and maximum (the builder must carry
  each frame's ideal departure). They read zero. The top level ties their
  inputs with names ending in ``_missing``.
- The receive parser holds at most 64 frames, so ``s_axis_rx_tready`` can
  also fall at the first beat of a frame when 64 small frames wait, before
  the 32 KiB buffer is full.
- Statistics without a source yet: ``TX_ACKS``, retransmissions, timeouts,
  NAKs by syndrome, ECN marks and the MAC-port lateness histogram read zero.
- The ACK engine's ``ack_stale`` pulse is left open at the top level. The
  receive parser drops ACKs outside [una, next PSN] by the requester
  snapshot, and an ACK that passes there and meets a later una in the engine
  is counted in ``RX_ACKS``, as the specification now says. Counting those
  as ``DUPLICATE`` instead would need the engine to say when an ACK is
  accepted, because ``RX_ACKS`` is counted when the engine takes the frame.

Units
-----

- ``vtr_wq_fetch`` is still one engine in a 2,200-line file for the send
  fetch, take and retire, receive cache and consume, and command paths.
  Doorbells, wake-ups, responder slots and the new query port are modules
  of their own, and doorbells never wait. The rates above are enough for
  4 KiB packets but not for small messages on many connections. A full set
  in its message map or receive cache parks the ring until an entry is
  freed, so reads again are bounded by freed entries, but the wait has no
  bound in time, and a take into a full message set is retried by the
  builder without a bound. A descriptor lookup that hits a bound message
  is answered even when the queue is in error.
- ``vtr_ack_engine``: nothing retires on a connection while one of its
  READs waits, not even messages posted before it. Retiring those needs the
  transmit sequence of the oldest waiting READ, which the requester record
  does not hold. An event that runs just after a destroy or move to error
  can leave a pending entry or RNR wait, which the next command on that
  index clears. A cancel waiting in the engine's 4-entry arm queue can
  reach the timer after the builder's own arm for a new packet, so that
  connection can be left without a timer until other traffic arrives; this
  race was found by reading and has not been seen in a test.
- ``vtr_tx_builder`` sets up four packets at once, but each stage holds one
  packet, so by the state sequences small packets are limited to roughly
  one every 12 cycles (not measured). It keeps the last four connections
  with a payload read error for dropping their later frames, so a fifth
  replaces the oldest. A packet locked before its connection's fault can
  still leave after the flush.
- ``vtr_csr_seq`` is split only in part: the argument checks, payloads and
  CQ reference counts are modules of their own, but the state machine is
  still about 745 lines of logic in one file.
- A late ACK that passes the parser's window check and then meets a later
  una in the ACK engine is ignored and counted in ``RX_ACKS``, as the
  specification says, not as ``DUPLICATE``. The engine's ``ack_stale``
  pulse is unused.
- ``vtr_ctx_store`` sustains one request per cycle, so a locked
  read-modify-write (lock and writeback) every two cycles across clients.

Verification
------------

- At the top level Verilator runs only the short set (``TEST_SET=1``: the
  register, wire-format, destroy, deregister, smoke and traffic tests, at
  both parameter corners). The other top-level tests run in the team
  simulator only, because a Verilator build of the bench with every test
  took over 20 minutes to verilate and 5 GB of memory on a loaded machine.
  Verilator's line and branch coverage therefore sees the long tests only
  through the unit benches.
- Lateness at the MAC port is measured (``PORT_LATE_*``) but has no bound
  in the specification, and ``top_pacing`` only prints its maximum.
- The formal proofs are bounded (gap tracker at depth 34, timer wheel at
  depth 64), and the unbounded attempts did not finish. Neither proof is in
  CI yet, and the same properties have not yet been run as concurrent SVA
  in the team simulator apart from the units' bound checkers.
- The context store pipeline model no longer checks two clients with three
  records together (see :doc:`models`).

Timing and layout
-----------------

- Every unit and the whole design meet 3,000 ps at full size by the
  synthesis layout estimate, the whole design by 18 ps. Seven units keep
  less than 50 ps. Figures in :doc:`architecture`, "Timing at full size"
  (``make synth`` and ``make synth-units``). They were measured before the
  last pipelining changes to the ACK engine, builder, placement and
  work-queue fetch were merged, and have not been rerun since.
- ``make pnr`` has not routed clean, so there is no routed timing, no
  equivalence check of a routed netlist and no gate-level test. At 256
  connections the block is 501,481 cells and 554 macros after synthesis.
  The last layout of the whole block stopped with 113 router DRC violations
  at the edges of the register-file macros. A rerun of the whole block
  spent over 20 minutes in macro placement on a loaded machine and was
  stopped before routing. We then laid out the congestion control unit
  alone (5,678 cells, 64 ``fakeregfile_128x64``) from the same config:

  - with the current settings (2 um halo, the flow's macro placer), 10,009
    violations were left after four rounds of the router (``make pnr
    TOP=vtr_cc PNR_PARAMS= SDC=syn/unit_ports.sdc CORE_UTILIZATION=20
    PNR_DIR=build/pnr-cc``). 99% lie within 1 um of a macro edge, 86% on
    M4, and 64% involve a supply net;
  - with the platform's default 10 um halo and standard-cell rows kept 4 um
    from the macros (the same command with ``MACRO_PLACE_HALO="10 10"
    MACRO_ROWS_HALO_X=4 MACRO_ROWS_HALO_Y=4``), 7,494 were left, the best
    figure, 77% on M4 at the macro edges. At 256 connections the 554
    macros with those halos would need more than the whole core at the
    current utilization, so the config keeps its 2 um halo;
  - the same layout of the unit's netlist from ``make synth-units`` left
    8,494, and again 8,494 with vias allowed inside the M4 pins
    (``VIA_IN_PIN_MIN_LAYER=M4 VIA_IN_PIN_MAX_LAYER=M4``);
  - with a 6 x 2 um halo, standard-cell rows kept 4 um from the macros, and
    the macros stacked by a placement script in columns with their M4 pins
    on the track grid, that netlist left 21,154, because the pins of a whole
    column share one channel. The script was not kept.

  In every run the violations sit at the macro edges, most on M4 between
  the wires that reach the macro's signal pins and the macro's own M4
  supply pins and obstruction, which begin 0.024 um and 0.1 um inside the
  edge. Settings of the flow do not move those shapes, so a clean route
  needs register-file abstracts that leave the pin edge clear, or the RAMs
  built from other macros. The flow's final report then stops too, because
  extraction keeps no parasitics of a layout with shorts (1,014 in the
  unit's ``make pnr`` run). This is the second attempt at a clean route,
  and the miss is recorded here with its best figure.
  edge. Settings of the flow do not move those shapes, so
  a clean route needs register-file abstracts that leave the pin edge clear,
  or the RAMs built from other macros. The flow's final report then stops
  too, because extraction keeps no parasitics of a layout with shorts
  (1,014 in the unit's ``make pnr`` run).
- Timing: 12 of 13 units meet 3,000 ps at full size by the synthesis
  layout estimate. Placement was refused by synthesis (an 8 x 577 FIFO held
  in flops); the FIFO has since been split, and the unit has not been
  synthesized again. The whole design with that FIFO allowed missed the
  clock by 9 ps on a path from the register block's command argument
  registers into placement's region table. Figures in
  :doc:`architecture`, "Timing at full size".
- ``make synth`` at full size on ``vtr_top`` has not been rerun since the
  placement fix.
- The whole of ``make ci``, and the Verilator half of ``make test``, have
  not been timed since the two-instance tests joined CI, so the 30-minute
  aim is not shown (see :doc:`verification`, "Continuous integration").
  The Verilator build of the two-instance bench is the risk: about 105 MB
  of C++, which did not compile within an hour on a loaded machine. Each
  register access of every test is still copied by Verilator into its
  caller's code, and moving the environment's register tasks into class
  methods, which Verilator does not copy, is the next step to shrink it.
- ``make pnr`` stops with 113 router DRC violations at the edges of the
  register-file macros, so there is no routed timing, no equivalence check
  of a routed netlist and no gate-level test.
- Coverage (``make coverage``) has been run per unit by some designers but
  not over the whole suite, and the 90% line and branch target is not yet a
  CI check.
- The formal proofs are bounded (gap tracker at depth 34, timer wheel at
  depth 64), and the unbounded attempts did not finish. The gap tracker's
  proof takes about 10 minutes. Neither proof is in CI yet, and the same
  properties have not yet been run as concurrent SVA in the team
  simulator apart from the units' bound checkers.
- The context store pipeline model no longer checks two clients with three
  records together (see :doc:`models`).
- Lateness at the MAC port is measured (``PORT_LATE_*``) but has no bound
  in the specification. ``top_pacing`` prints its maximum and uses it to
  bound the rate at the release, which no port shows.
