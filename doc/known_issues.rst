Known issues
============

Every failing test, missed target and missing piece is listed here with its
reason. Work can land with entries here, but a release has none that is a
missing feature, a data corruption or a hang. Failing tests stay in the
suite and are named in ``dv/known_failing.tsv``, so CI runs and reports them
without failing.

Failing tests
-------------

The results are from ``make test`` in the team simulator, and in Verilator
for the short set (see :doc:`verification`, "Builds and runs").

- ``top_read_flood`` and ``top_read_flood_small``: with more READs posted
  than responder slots, the last READ of every connection end never
  completes (64 CQEs missing after 3,000,000 cycles). The ACK engine
  retires nothing on a connection while one of its own READs waits for its
  response, so the responder slots, which are freed only when their read
  response retires, stay held, and the READ_REQUESTs refused with RNR are
  not asked again. A stall of the ACK engine's send side on a full RNR wait
  ring was found on the way and fixed; the test still fails on the
  retirement rule.
- ``top_rx_small_send`` (2,000 64-byte SENDs on one connection, one every
  6 cycles, 100 cycles of host latency): the 33rd SEND finds its receive
  descriptor not yet cached and gets RNR. The bench's sender does not send
  again, so every later SEND is refused (64 RNR, 1,904 outside the window)
  and 32 receive CQEs are written. The work-queue fetch cannot keep ahead:

  * A receive descriptor counts against ``DESC_CREDIT`` bits 21:16 from
    its read until its consume. In the trace a read took about 122 cycles
    from issue to insert and a consume came about 238 cycles after its
    lookup, both growing with the host latency. At one SEND every 6 cycles
    that is about (122 + 238) / 6 = 60 descriptors counted at once, against
    the specification's cap of 32, so the target cannot be met at this
    latency whatever the fetch does. Both spans contain the host latency,
    and we have not measured them at other latencies. Meeting the target
    at 100 cycles needs the credit to count only descriptors not yet
    looked up (about 20 plus one read of 8), which is a change of the
    specification.
  * Each ring has one read in flight, so one connection gets at most 8
    descriptors a round trip (the refill reads went out 150 to 180 cycles
    apart, about one descriptor every 20 cycles). At least three reads in
    flight are needed.
  * The engine spends about 17 cycles on a receive beat of two
    descriptors and about 5 on the recheck that each consume queues. At
    one SEND every 6 cycles that is more than twice the engine's time, so
    the receive fetch must become a pipeline of its own on the receive
    side.
- ``top_rx_small_send_conns`` (the same SENDs over 8 connections in turn,
  1 us host latency): frames are taken at one every 6.05 cycles, but the
  receive refill falls behind for the last two reasons above (8
  descriptors a round trip of about 360 cycles against 7.5 needed, and the
  engine's time), so 482 SENDs are admitted, 494 get RNR, 1,024 fall
  outside the window and 464 receive CQEs are written. The credit is
  enough here (about 17 descriptors plus one read). This run first stopped
  for good after 37 placement writes. The write fence held a placement B
  response while its head waited for the ACK engine, which waited for the
  completion unit, whose own CQE responses were behind the held one on the
  shared B channel. The fence now takes every response at once. The
  completion unit then took one CQE every 21 cycles with 16 CQE writes in
  flight, and now has 64.
- ``top_pacing`` (64 connections at a 1 KiB MTU, averages of 0.1 to 1.99
  Gb/s, 66.9 Gb/s in all, peaks a quarter above): releases are up to 17,919
  cycles late against 16, both in the first 40,000 cycles and after them.
  The rate at the release cannot be read from the ports, so the test bounds
  it from each frame's first beat and the port lateness maximum after
  start-up (3,553 cycles). On 51 of 64 connections that range lies below
  0.1% of the average (connection 112 at 0.7211 to 0.7251 bytes per cycle
  against 0.7350, 1.6% slow), and the other 13 are not decided, because the
  margin is too wide for 0.1%. The same load at a 4 KiB MTU (a trial, not
  committed) also had releases up to 15,895 cycles late, with every rate
  within 0.032% at the port. With 8 connections at 4 KiB the releases were
  within 14 cycles. The pacer's unit bench, where each release is seen
  directly, meets every pacing target at 1,024 connections.
- ``top_traffic_loss`` and ``top_traffic_loss_small`` (team simulator): at
  1% loss and 1% reordering every message completes with the right data,
  but one connection ends with one retry counted and its RTO doubled at
  rest (retries 1 and RTO 400, where 0 and the configured 200 are
  expected). A trace showed the cause: the connection's last outstanding
  work was a READ whose response came after the timer expired, so the
  expiry counted a retry and doubled the RTO, and the response then
  completed the READ and stopped the timer. The specification resets the
  retry count and RTO only when the oldest unacknowledged PSN advances,
  which a READ response does not do, so the design follows it and the test
  expects more. Resetting both when a READ response is applied, as for an
  advance, is the likely fix. It needs the specification, the ACK engine's
  read-done step and its unit bench's count of timer restarts changed
  together. Both tests passed before the region command took two more
  cycles, which moved the timing of this READ. In Verilator the small build
  fails the same way, and the default build ends with one connection's
  oldest unacknowledged PSN one behind its next PSN at rest, so the ACK for
  its last packet was never applied. That second fault has not been traced.
- ``wq_fetch_rate``: the work-queue fetch takes one descriptor every 21
  cycles, retires one message every 9.88 and consumes one receive
  descriptor every 9.02, against 1, 1 and 6 (see Units). The retire figure
  was 9.75 before the READ credit step, which adds one cycle per request.

Missed targets
--------------

- Pacing at the top level: releases up to 17,919 cycles late with 64
  connections (``top_pacing``), although the pacer alone meets every
  target.
- Layout: ``make pnr`` has not routed clean (see below).
- Coverage is measured without any top-level test (``make coverage``):
  99.4% of lines and 98.0% of branches over the unit benches, and every
  unit at 90% or more except the top file ``vtr_top.v`` (72.2% of lines,
  60.0% of branches), which only the initialization bench reaches. Both
  top-level coverage builds stopped at the 2,400 s build limit on the
  shared machine. By file, ``vtr_ram_1r1w.v`` is also below the target
  in branches (85.7%): the two guards against a write or read address past
  the last row of a depth that is not a power of two are never false,
  because the bound checker rules such addresses out. No exclusion has
  been written for them.
  Coverage, formal and the SVA runs of the formal properties are not yet
  CI checks.

Units
-----

- ``vtr_wq_fetch`` is still one engine in a 2,200-line file for the send
  fetch, take and retire, receive cache and consume, and command paths.
  Doorbells, wake-ups, responder slots and the query port are modules of
  their own, and doorbells never wait. The rates above are enough for 4 KiB
  packets but not for small messages on many connections, and a retire of
  many messages or a flush walk holds every other path. The split into
  pipelined paths is not started. It needs the queue state divided by
  owner, and the map and the receive cache made into pipelines, because
  each serves one operation in three cycles (see its design note). A full
  set in its message map or receive cache parks the ring until an entry is
  freed, so reads again are bounded by freed entries, but the wait has no
  bound in time, and a take into a full message set is retried by the
  builder without a bound. Found by reading and not seen in a test: fetched
  descriptors and bound messages share the map's sets, so a take can find
  its set full of another connection's fetched descriptors while that
  connection's take finds its own set full of this one's. Neither is taken,
  no entry is freed, and both retry for ever.
- ``vtr_ack_engine``: nothing retires on a connection while one of its
  READs waits, not even messages posted before it. Retiring those needs the
  transmit sequence of the oldest waiting READ, which the requester record
  does not hold. An event that runs just after a destroy or move to error
  can leave a pending entry or RNR wait, which the next command on that
  index clears. A cancel waiting in the engine's 4-entry arm queue can
  reach the timer after the builder's own arm for a new packet, so that
  connection can be left without a timer until other traffic arrives; this
  race was found by reading and has not been seen in a test. On one
  connection the receiver side gives the builder a turn at the record after
  every writeback with an ACK queued, and its next lock parks behind the
  builder's. The rate test runs at an ``ACK_COALESCE`` of 4. Run by hand
  with ``+coalesce=1`` it still takes 2.58 cycles per event on one
  connection, but 7.91 on four connections in turn, because the bench's
  builder model, which takes about 8 cycles per ACK, then builds one for
  393 of the 400 packets. The real builder's rate at one ACK request per
  packet has not been measured.
- ``vtr_tx_builder`` sets up four packets at once, but each stage holds one
  packet, so by the state sequences small packets are limited to roughly
  one every 12 cycles (not measured). It keeps the last four connections
  with a payload read error for dropping their later frames, so a fifth
  replaces the oldest.
- ``vtr_csr``: the default arm of the table sequencer's decode cannot be
  reached, because the dispatch finishes unknown opcodes itself, so its
  lines stay uncovered.
- A late ACK that passes the parser's window check and then meets a later
  una in the ACK engine is ignored and counted in ``RX_ACKS``, as the
  specification says, not as ``DUPLICATE``. The engine's ``ack_stale``
  pulse is unused.
- ``vtr_ctx_store`` sustains one request per cycle, so a locked
  read-modify-write (lock and writeback) every two cycles across clients.
- At one 64-byte WRITE every 6 cycles (``top_rx_small``) the placement
  unit's 64-entry write fence averages 52.6 entries and is full 44% of the
  time, because each entry waits out the 333-cycle host write latency.
  The rate holds at 6.00 cycles, with about 10% margin. Offered one packet
  every 4 cycles in a trial (a probe outside the repository), admission
  committed one every 5.48 cycles, limited by the fence.
- The refusal mark of the gap tracker is set only by an access refusal. An
  invalid NAK also moves the sender to error, but packets above an
  invalid-refused PSN that were already on the wire are still admitted and
  placed. This was found by reading and has not been seen in a test.
  Clearing the mark by a create is not covered by a test either, because
  no bench re-creates a connection that holds a mark.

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
  synthesis layout estimate, the whole design by 10.7 ps. Seven units keep
  less than 50 ps. The unit figures other than placement's predate the last
  pipelining changes to the ACK engine, builder, placement and work-queue
  fetch and have not been rerun; the whole design's figure is on the merged
  RTL.
  Figures in :doc:`architecture`, "Timing at full size" (``make synth`` and
  ``make synth-units``).
- Placement alone, rerun on the current RTL, meets by 1.0 ps
  (``make synth TOP=vtr_placement``), and by 52 ps with every port timed.
  The gap tracker alone meets by 72 ps (``make synth TOP=vtr_gap_tracker``).
  Synthesis trades spare time for area, so figures this close to zero move
  by tens of picoseconds between runs.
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
