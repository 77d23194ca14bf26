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
  0.156 Gb/s, 90 Gb/s in all, peaks a quarter above): no release is late in
  the first 40,000 cycles, but over the whole run 2,163 releases are more
  than 16 cycles late, the latest by 7,837 cycles. The port lateness
  reaches 9,114 cycles, so the rate at the release, bounded from the first
  beats with that margin, is outside 0.1% on 120 connections (the largest
  error at the port 0.69%) and too wide to decide on the other 904. No
  first beat is ahead of the peak's leaky bucket, nothing is resent and
  every byte matches the model. Raising the page walks in flight from 8 to
  32, with 32 transmit checks waiting for translation instead of 8, left
  every figure unchanged to the cycle. A trace with monitors bound into
  the design showed why. Every connection of this bench reads the same
  source buffer of one region, so the sending end's transmit checks hit the
  translation cache (one walk in the first 2,000,000 cycles) and hold 0.1
  to 0.3 of the builder's set-up entries on average. Releases are refused
  only in bursts from about 50,000 to 150,000 cycles after the first
  release, when they come due about one every 20 cycles, and in none of
  the later windows traced (up to cycle 1,600,000). In those bursts the
  16-entry packet queue is full, its head waits for staging space, and it
  drains about one frame every 20 cycles, close to the 18 beats of a
  1,118-byte frame. The set-up entries then wait at the record update's
  hand-off (13 of 16 on average) and the pacer holds the next due
  release. The earlier reading, that page walks set the limit, does not
  hold for this bench. The same test at 64 connections (``top_pacing_64``)
  passes, with every release within 6 cycles. The pacer's unit bench
  meets every pacing target at 1,024 connections.
- ``top_rx_small_send`` (2,000 64-byte SENDs on one connection, offered one
  every 6 cycles, 100 cycles of host latency): the port takes every frame,
  but the 40th SEND finds its receive descriptor not yet cached and gets
  RNR, and the bench's sender does not resend, so 39 receive CQEs are
  written. The receive credit counts descriptors read past the newest one
  found, but each ring still has one read in flight. In a trace the credit
  opened one descriptor per lookup, so reads were issued with one to five
  descriptors each, one per host round trip of about 110 cycles. Four
  reads in flight per receive ring were built and gave 42 SENDs, but were
  not kept, because two extra seeds of ``wq_fetch_errors`` (23 and 48 in
  the team simulator) still failed with them. With them the engine took
  about 20 cycles per receive beat of two descriptors, one insert every 10
  cycles against one lookup every 6, so the engine's insert path sets the
  limit after the reads in flight.
- ``top_rx_small_send_conns`` (the same SENDs over 8 connections in turn,
  1 us host latency): the port takes one frame every 6.07 cycles, but only
  594 of the 2,000 SENDs are admitted. The others are dropped as RNR (486)
  and then outside the window (920), because the bench's sender does not
  resend, and 568 receive CQEs are written, one every 9.16 cycles. With
  consumes on the pipelined receive side (one every 1.06 cycles in
  ``wq_fetch_rate``) the port is no longer held back, and the engine's
  insert of fetched receive descriptors, about 20 cycles per beat of two,
  falls behind the lookups. This run first stopped for good after 37
  placement writes. The write fence held a placement B response while its head waited
  for the ACK engine, which waited for the completion unit, whose own CQE
  responses were behind the held one on the shared B channel. The fence now
  takes every placement B response at once, and the completion unit now
  keeps 64 CQE writes waiting for their B responses instead of 16.
- ``top_read_flood`` and ``top_read_flood_small`` in Verilator: the team
  simulator passes both (252 s and 205 s), but in the last CI run the
  Verilator runs had not ended after 20 and 21 minutes of CPU and printed
  nothing, so they were stopped. They are slow, not stalled. A one-group
  Verilator build of the small bench (``TEST_SET=14``) with a progress
  print reached cycle 80,000 of about 3,650,000 after 4.3 minutes of CPU,
  with data and ACK frames moving at both ends. A profile of that run, and
  one of the bench built on the drain as committed, show about 80% of the
  time in the transaction model's ``owed()`` and the reference counting of
  its message handles. ``wait_quiet`` calls
  ``model.quiet()`` every cycle, and each call walks every posted
  descriptor of every connection at both ends (6,144 in this test), which
  Verilator does far more slowly than the team simulator. Polling the
  model every few hundred cycles, as ``top_pacing`` does, or keeping a
  count of owed completions in the model, would remove it. Their time-out
  is 1,800 s.
- ``top_ack_rate_conns`` (2,000 64-byte WRITEs over 8 connections in turn,
  one every 6 cycles, ``ACK_COALESCE`` at 1, no ACK_REQ): the port takes
  one packet every 6.00 cycles, every packet is placed and every ACK frame
  is correct, but instance A sends 914 ACK frames for the 2,000 requests,
  one every 13.09 cycles, where at least 1,960 were due. Each connection
  gets a packet every 48 cycles, so its request merges into the one before
  only when the ACK path falls behind one request every 6 cycles. On one
  connection (``top_ack_rate``, which reports the figure and does not judge
  it) 344 frames leave, one every 34.73 cycles.

  We traced it in the team simulator with monitors on the ACK frame path
  and on the context store's request ports. The ACK frame path used to take
  one request at a time and spent 20 cycles on each: 9 on its three store
  requests and their answers, 10 on the header, checksum and beats, and one
  idle. This gave 567
  frames, one every 21.28 cycles (336 and 35.56 on one connection). The ACK
  engine offered a request that the builder did not take in 10,492 of the
  12,062 cycles, so its request path kept up. The frames never waited for
  the stream, so the send arbitration played no part.

  With the ACK frame path pipelined, the limit is the store's request
  stage, which takes one request a cycle from all clients. Each packet
  needs three requests on the receive side (the parser's configuration
  snapshot and the ACK engine's lock and writeback), and each ACK frame
  three more (snapshot, lock and writeback), so one ACK per packet needs
  every store cycle. With three store answers outstanding the ACK frame
  path sent all 2,000 frames, one every 6.98 cycles, but the receive port
  fell to one packet every 6.51 cycles. The ACK engine's locks and
  writebacks then waited for the store in 9,915 cycles, against 2,882 with
  one answer outstanding. We keep one answer outstanding, so the
  receive path holds its rate and ACK requests merge instead. Meeting both
  needs an ACK frame with two store requests (the configuration fields
  without a snapshot of their own), or a store that gives the receive
  path's clients the first turn.
- ``tx_builder_ack_rate``: 32 ACK requests on 32 connections leave the
  builder as frames one every 7.50 cycles against 6, because the ACK frame
  path keeps one store answer outstanding (see ``top_ack_rate_conns``).
  With three outstanding it takes one every 5.00 cycles.
- ``tx_builder_small``: 64-byte WRITEs of 32 connections leave the builder
  one every 3.99 cycles (4.01 in Verilator), where the stream takes one
  every 3. The builder's context store port sets the limit (see Units).
- ``wq_fetch_rate``: the work-queue fetch takes one descriptor every 21.0
  cycles and retires one message every 2.51, against 1 and 1 (see Units).
  It consumes one receive descriptor every 1.06 cycles, against 6.

Missed targets
--------------

- Pacing at the top level with 1,024 connections at 90% of the line rate
  (``top_pacing``): releases up to 7,837 cycles late against 16. With 64
  connections (``top_pacing_64``) every target is met at the top level.
  This is the second attempt at the top-level pacing target, and the miss
  is recorded here with its best figure.
- Receive rate for 64-byte SENDs: over 8 connections the port takes one
  every 6.07 cycles, but 1,406 of 2,000 are dropped because descriptors are
  not cached in time (``top_rx_small_send_conns``), against 6 with none
  dropped. 64-byte WRITEs on one connection meet it (``top_rx_small``, 6.00
  cycles).
- Work-queue fetch rates (``wq_fetch_rate``) and the builder's
  small-packet rate (``tx_builder_small``), above.
- Clock: the whole design misses 3,000 ps by 76.2 ps at full size (``make
  synth``, see below). Every unit alone meets it.
- Layout: ``make pnr`` has not routed clean (see below).
- Coverage of the unit benches (``make coverage``) is 99.4% of lines and
  98.0% of branches, and every unit is at 90% or more except the top file
  ``vtr_top.v`` (72.2% of lines, 60.0% of branches), which only the
  initialization bench reaches there. Both top-level builds of ``make
  coverage`` stopped at the 2,400 s build limit on the shared machine. The
  top-level tests alone (``make coverage-top``, 35 rows, see
  :doc:`verification`) reach 94.2% of lines and 89.9% of branches, and
  ``vtr_top.v`` 100% of both. By unit they leave the pacer (80.5%, 63.0%),
  the work-queue fetch (85.3%, 84.8%) and the completion unit (93.5%,
  87.7%) below the target in lines or branches.
  The two sets have not been merged on the current RTL. By file,
  ``vtr_ram_1r1w.v`` is also below the target in branches (85.7%) in the
  unit benches: the two guards against a write or read address past the
  last row of a depth that is not a power of two are never false, because
  the bound checker rules such addresses out. No exclusion has been written
  for them. Coverage, formal and the SVA runs of the formal properties are
  not yet CI checks.

Units
-----

- ``vtr_wq_fetch`` is still one engine in a 2,200-line file for the send
  fetch, take and retire, descriptor insert, and command paths. Doorbells,
  wake-ups, responder slots, the query port and the receive side (cache,
  lookups, consumes and receive walk, one operation a cycle) are modules of
  their own, and doorbells never wait. The rates above are enough for 4 KiB
  packets but not for small messages on many connections, and a retire of
  many messages or a flush walk holds every other path. The map is a
  pipeline that takes one operation a cycle, and a retire streams its
  messages through it, but each retire request still spends about 12
  cycles in the engine, and a take sends its map operations one after
  another. Meeting the rates needs the queue state divided by owner, the
  take and the retire moved into pipelines of their own (the design note
  gives the planned design), and the receive descriptor insert taken out
  of the engine. The pipelined receive side was first taken back because the READ floods
  stalled with it. Together with the sweep behind a held READ it passes
  both READ floods on seeds 1 to 3, ``top_reset_traffic`` and
  ``top_reset_traffic_a`` in the team simulator, and the send descriptor
  left unbound after a peer reset when it was first built is no longer
  seen. A full set in the message map or receive cache parks the ring until an entry is freed, so reads again are bounded by
  freed entries, but the wait has no bound in time, and a take into a full
  message set is retried by the builder until a message of that set is
  acknowledged. Every map set keeps its last way for a bound message, so
  fetched descriptors alone never fill a set and the takes of two
  connections cannot wait on each other's. ``wq_fetch_map`` checks the rule
  on the map alone, and no test has built that crossing in the whole unit.
  On seeds 4 to 43 of ``wq_fetch_read_errors`` in the team simulator, seeds
  9, 15, 40 and 43 fail with the receive lookup above, and seed 26 with a
  read work item whose length and message id differ from the model's on a
  lookup of its bound sequence, which has not been traced. Seed 13 of
  ``wq_fetch_retire_reads`` fails the test's own check that every READ case
  occurred (no destroy found credit left).
- Two faster send paths were built before the sweep behind a held READ,
  and each made ``top_read_flood`` end with the last READ of every
  connection incomplete although it passed every unit test: a retire that
  streamed one message a cycle through the pipelined map (2.51 cycles per
  retired message), and a take whose map operations overlapped in pairs
  (17.0 cycles per take). Traces of the retire stream run showed no free
  responder slot at either end from about cycle 400,000, and from about
  cycle 1,300,000 no retire request moved. Each stuck connection's
  retirement was held at a READ whose response never came, and the READ
  credit the fetch had received equalled the READs it had retired. With
  the take change, slot requests stopped being granted after 2,515 and
  2,659 of the 3,072 at the two ends, and the refusals went on rising (748
  and 753 by cycle 1,300,000). The design of that time also ran out of
  slots near cycle 300,000 (25 and 39 free, 87 and 71 requests refused) but
  recovered, granted all 3,072 at each end by cycle 400,000 and passed. A
  responder slot was freed only when its read response retired, which
  waited behind the connection's own earlier READs, so with every slot
  taken at both ends each end refused the other's READ_REQUESTs. The retire
  walk now frees a read response's slot once it is acknowledged, without
  waiting for earlier READs (next item), and the retire stream, rebuilt on
  that sweep, passes both READ floods on seeds 1 to 3 in the team
  simulator.
- The READ flood also stalled with the current receive side on seed 1 once
  the ACK engine marked every PSN above the highest SACK as a hole on
  expiry. A trace of ``top_read_flood_small`` seed 1 showed both ends with
  every responder slot taken and READ_REQUESTs refused with RNR, and at one
  end 938 of its 1,015 bound read work items acknowledged but held behind
  READs that waited for credit on 32 connections. The retire walk now frees
  read work behind such a READ (see the design note's Retire paragraph).
  At the other end only 48 acknowledged read work items were held
  behind READs, and most of its 1,022 bound items were not yet covered by
  the cumulative ACK. A READ_RESPONSE whose PSNs follow a READ_REQUEST
  refused with RNR cannot be acknowledged until the peer takes that request,
  so its slot stays held, and the reserved slot helps only once some slot is
  free. With the sweep both READ flood tests pass on seeds 1 to 3 in the
  team simulator, with and without the pipelined receive side, but whether
  two ends can hold every slot this way at once has not been analysed or
  model-checked.
- Traces of the READ flood with the pipelined receive side, before it was
  taken back, showed a weakness outside the work-queue fetch. In
  ``top_read_flood_small`` the ACK engine's 32 pending entries were full at
  both ends for about 40,000 cycles, admission dropped one connection's
  READ_REQUEST and READ_RESPONSE packets as ``NO_RANGE``, and from then on
  that connection's sender sent one packet, the next PSN, per retransmit
  timeout in each direction. An expiry marked only una, and no later SACK
  named the dropped packets at the end of the window, so each came back on
  its own timeout. An expiry now also marks every outstanding PSN above the
  highest SACK (``ack_engine_tail_drop`` recovers eight dropped packets with
  one expiry, where it took eight). The two PSNs just below the highest
  SACK can still take a timeout each at the end of a stream.
- The READ flood still stalls when the timing of the ACK engine's receive
  drain changes. With a two-entry register slice on the drain outputs, with
  the completed reads in that slice too, or with only a register for the
  head entry behind the drain queue, ``top_read_flood`` in the team
  simulator ended with 64 completions outstanding after 3,000,000 cycles
  (``top_read_flood_small`` failed the same way with the head register).
  At both ends every connection's receiver stayed at its expected PSN with
  about 45 PSNs sent beyond it, each sender's oldest unacknowledged PSN was
  that expected PSN, and 20 of the 32 connections of one end showed one
  retry at rest, so the expected PSN was not resent or not admitted. The
  last READ of every connection never completed. This is the same outcome
  as with the pipelined receive side of the work-queue fetch. The cause has
  not been found, and the committed design, which passes both tests, keeps
  the drain as it was.
- ``vtr_ack_engine``: a placed packet that waits at the receiver side's
  intake when a destroy or move to error clears its connection runs after
  the clear and can leave a pending entry, which the next command on that
  index clears. The sender side voids such an event. A builder arm that
  waits at the timer's merge for longer than a round trip would reach the
  timer after the cancel of the ACK for its own packet and leave the timer
  running with nothing outstanding, which costs one expiry that doubles the
  RTO. This was found by reading and has not been seen in a test. On one
  connection the receiver side gives the builder a turn at the record after
  every writeback with an ACK queued. The rate test runs at an
  ``ACK_COALESCE`` of 4. Run by hand with ``+coalesce=1`` it still takes
  2.58 cycles per event on one connection, but 7.91 on four connections in
  turn, because the bench's builder model, which takes about 8 cycles per
  ACK, then builds one for 393 of the 400 packets. With the real builder
  the top level sends one ACK frame every 13.09 cycles on eight connections
  (``top_ack_rate_conns``, above) and every 34.73 on one.
- ``vtr_tx_builder`` overlaps snapshots, descriptor lookups, transmit
  checks and record updates of different connections, but every packet
  needs four requests on its one context store port (two snapshots, the
  lock and the writeback), and the port takes one a cycle. This sets the
  small-packet rate at one packet every four cycles. One every three cycles
  needs a request fewer per packet, for example a requester snapshot that
  also returns the configuration record, which is a change of the context
  store. With the pipelined record update, ``top_pacing_64`` in the team
  simulator gave releases at most 3 cycles late on seeds 1 and 2 (6 and 4
  before), and 40 and 29 frames more than 1,023 cycles late at the MAC port
  (33 and 26 before) of about 46,860. The port figures were not traced.
  The builder now holds up to four requester locks, taken in release order
  and not in index order. Why this cannot deadlock is argued in its design
  note, but the context store's Murphi model, whose clients take locks in
  ascending order, has not been extended to it. It keeps the last four connections with a payload read error for
  dropping their later frames, so a fifth replaces the oldest. Packets set
  up before a move to error by command, before the builder's own faults or
  before a receive-side fault are not covered by the stop list, which takes
  only the ACK engine's faults. While all 8 stop-list entries are in use,
  the next fault waits until the oldest entry's packets have left.
- ``vtr_csr``: the default arm of the table sequencer's decode cannot be
  reached, because the dispatch finishes unknown opcodes itself, so its
  lines stay uncovered.
- ``vtr_wq_fetch`` ignores an error beat of a descriptor read that it has
  already dropped, because a cache or map set was full or the send store
  was empty, although the specification moves the connection to error on
  every SLVERR or DECERR of its reads. The descriptors are read again and
  the connection does not enter error. This was found by reading and has
  not been seen in a test.
- A late ACK that passes the parser's window check and then meets a later
  una in the ACK engine is ignored and counted in ``RX_ACKS``, as the
  specification says, not as ``DUPLICATE``. The engine's ``ack_stale``
  pulse is unused.
- ``vtr_ctx_store`` sustains one request per cycle, so a locked
  read-modify-write (lock and writeback) every two cycles across clients.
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
- At one SEND every 24 cycles on one connection and 100 cycles of host
  latency (``top_rx_mixed``, a quarter of its packets), 30 to 37 of the
  500 SENDs met a posted receive descriptor that was not yet cached and
  were NAKed with RNR (seeds 1 to 3 in the team simulator, seed 1 in
  Verilator), about one every 15 SENDs. The specification allows that, and
  the bench resends after the wait, so the test passes and every
  READ_RESPONSE, SEND and WRITE is right. The receive descriptor cache of
  one connection therefore refills more slowly than one descriptor every
  24 cycles here, which points at the same limit as ``top_rx_small_send``
  at a quarter of its SEND rate. It has not been traced.

Verification
------------

- A Verilator build of the top-level bench with every test module takes
  about 20 to 27 minutes on the shared machine (1,311 s for the default
  corner, 1,267 s for the small one and 1,646 s with every unit's checker
  bound in, in the last CI run), almost all of it in the C++ compiler. It
  depends on three measures against the size of the inlined environment:
  ``no_inline_task`` on each environment task, ``-Wno-IMPURE``, and the C++
  compiler's ``-fno-access-control``, because Verilator emits the forked
  branches of a task kept as a call as private members. With
  ``-fno-inline-funcs`` in their place, most top-level tests stopped in
  Verilator on the AXI4 memory model's protocol check (an ARID reused while
  its read was in flight). That was not traced, and the option is not used.
- The pacing rows have an hour of wall time, because their Verilator runs
  take 10 minutes or more on a loaded machine.
- ``make coverage`` builds the top-level bench with every test module and
  coverage on. That build has not finished on the shared machine. ``make
  coverage-top`` builds the same bench with the bench's own coverage points
  off and the C++ at ``-O1``, which took 1,137 s at a load average of 23.
  On that build every top-level test we ran ended within 1,312 s except
  ``top_read_flood``, which had not ended after 1,500 s, where the team
  simulator passes it in about 250 s. That adds to the doubt whether the
  read flood stalls in Verilator rather than runs slowly. It is left out
  of the coverage set, with the 1,024-connection pacing row.
- Lateness at the MAC port is measured (``PORT_LATE_*``) but has no bound
  in the specification. The release is not seen at the top's ports, so the
  pacing tests bound each rate and the peak from the first beats with the
  port lateness maximum as the margin, and a peak excess smaller than the
  port lateness is not seen there.
- Only ``top_smoke_sva`` and ``top_traffic_sva`` compile every unit's
  bound checker into both instances. The other top-level rows run with the
  bench's own assertions.
- The formal proofs are bounded (gap tracker at depth 34, timer wheel at
  depth 64), and the unbounded attempts did not finish. Neither proof is in
  CI yet, and the same properties have not yet been run as concurrent SVA
  in the team simulator apart from the units' bound checkers.
- The context store pipeline model no longer checks two clients with three
  records together (see :doc:`models`).

Timing and layout
-----------------

- Every unit meets 3,000 ps at full size by the synthesis layout
  estimate. The seven units changed last (register block, placement, gap
  tracker, work-queue fetch, completion unit, ACK engine and packet
  builder) were rerun alone on the current RTL, the closest by 54 ps (the
  builder). The whole design missed by 76.2 ps (``make synth``) before
  expiries marked the PSNs above the highest SACK, on a path from the read pointer of the ACK engine's
  receive drain queue, through the pick of the head entry's next bit and
  the receive sequence sum, into the work-queue fetch's request key over
  the receive descriptor consume. On the current RTL it met by 2.5 ps on
  the same path. The path itself is unchanged, and a figure this close to
  zero moves by tens of picoseconds between runs, so we still count it as
  open. A two-entry register slice on the drain outputs gave 19.4 ps, and
  67.8 ps with the new expiry marks, and a register for the drain queue's
  head entry gave 105.4 ps, but neither is kept because the READ flood
  stalled with both (see Units). Figures in :doc:`architecture`,
  "Timing at full size".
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
