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
  the first 40,000 cycles, but over the whole run 2,202 releases are more
  than 16 cycles late, the latest by 7,807 cycles, and the port lateness
  reaches 9,084 cycles (team simulator). The rate at the release, bounded from the
  first beats with that margin, is then too wide to decide within 0.1% on
  most connections. No first beat is ahead of the peak's leaky bucket,
  nothing is resent and every byte matches the model. Raising the page
  walks in flight from 8 to 32 left every figure unchanged to the cycle,
  and the pipelined record update changed them by under 1%. A trace with
  monitors bound into the design showed why. Every connection of this
  bench reads the same source buffer of one region, so the transmit checks
  hit the translation cache and hold 0.1 to 0.3 of the builder's set-up
  entries on average. Releases are refused only in bursts from about
  50,000 to 150,000 cycles after the first release, when they come due
  about one every 20 cycles. In those bursts the 16-entry packet queue is
  full, its head waits for staging space, and it drains about one frame
  every 20 cycles, close to the 18 beats of a 1,118-byte frame. The set-up
  entries then wait at the record update's hand-off and the pacer holds
  the next due release. The same test at 64 connections (``top_pacing_64``)
  passes, with every release within 4 cycles. The pacer's unit bench meets
  every pacing target at 1,024 connections.
- ``top_rx_small_send`` (2,000 64-byte SENDs on one connection, offered one
  every 6 cycles, 100 cycles of host latency): the port takes every frame,
  but the 40th SEND finds its receive descriptor not yet cached and gets
  RNR, and the test's sender does not resend, so 39 receive CQEs are
  written. The receive credit now counts descriptors read past the newest
  one a lookup has found, but each ring has one read in flight. In a trace
  the credit opened one descriptor per lookup, so reads carried one to five
  descriptors, one read per host round trip of about 110 cycles. Four
  reads in flight per receive ring were built and gave 42 SENDs, but were
  not kept, because two extra seeds of ``wq_fetch_errors`` (23 and 48 in
  the team simulator) failed with them. The engine then took about 20
  cycles per receive beat of two descriptors, one insert every 10 cycles
  against one lookup every 6, so the engine's insert path sets the limit
  after the reads in flight.
- ``top_rx_small_send_conns`` (the same SENDs over 8 connections in turn,
  1 us host latency): the port takes one frame every 6.07 cycles, but only
  594 of the 2,000 SENDs are admitted. The others are dropped as RNR (486)
  and then outside the window (920), because the test's sender does not
  resend, and 568 receive CQEs are written, one every 9.16 cycles. Consumes
  on the pipelined receive side (one every 1.06 cycles in
  ``wq_fetch_rate``) no longer hold the port back, and the engine's insert
  of fetched receive descriptors, about 20 cycles per beat of two, falls
  behind the lookups. Before the receive side came back, every SEND was
  admitted but the port took one every 18.01 cycles.
- ``top_ack_rate_conns`` (2,000 64-byte WRITEs over 8 connections in turn,
  one every 6 cycles, ``ACK_COALESCE`` at 1, no ACK_REQ): the port takes
  one packet every 6.00 cycles, every packet is placed and every ACK frame
  is correct, but instance A sends 914 ACK frames for the 2,000 requests,
  one every 13.09 cycles, where at least 1,960 were due. Each connection
  gets a packet every 48 cycles, so its request merges into the one before
  only when the ACK path falls behind one request every 6 cycles. On one
  connection (``top_ack_rate``, which reports the figure and does not judge
  it) 344 frames leave, one every 34.73 cycles.

  A trace in the team simulator with monitors on the ACK frame path and on
  the context store's request ports found the builder's ACK frame path
  taking one request at a time, 20 cycles each (567 frames). It is now a
  pipeline, and the limit has moved to the store's request stage, which
  takes one request a cycle from all clients. Each packet needs three
  requests on the receive side (the parser's configuration snapshot and the
  ACK engine's lock and writeback), and each ACK frame three more
  (snapshot, lock and writeback), so one ACK per packet needs every store
  cycle. With three store answers outstanding the ACK frame path sent all
  2,000 frames, one every 6.98 cycles, but the receive port fell to one
  packet every 6.51 cycles. We keep one answer outstanding, so the receive
  path holds its rate and ACK requests merge instead. Meeting both needs
  an ACK frame with two store requests (the configuration fields without a
  snapshot of their own), or a store that gives the receive path's clients
  the first turn.
- ``tx_builder_ack_rate``: 32 ACK requests on 32 connections leave the
  builder as frames one every 7.50 cycles against 6, because the ACK frame
  path keeps one store answer outstanding (see ``top_ack_rate_conns``).
  With three outstanding it took one every 5.00 cycles.
- ``tx_builder_small``: 64-byte WRITEs of 32 connections leave the builder
  one every 3.99 cycles (4.01 in Verilator), where the stream takes one
  every 3. The builder's context store port sets the limit (see Units).
- ``wq_fetch_rate``: the work-queue fetch takes one descriptor every 21.0
  cycles and retires one message every 9.88, against 1 and 1 (see Units).
  It consumes one receive descriptor every 1.06 cycles, against 6.

Missed targets
--------------

- Pacing at the top level with 1,024 connections at 90% of the line rate
  (``top_pacing``): releases up to 7,807 cycles late against 16. With 64
  connections (``top_pacing_64``) every target is met at the top level.
  This is the third attempt at the top-level pacing target, and the miss
  is recorded here with its best figure.
- Receive rate for 64-byte SENDs: over 8 connections the port takes one
  every 6.07 cycles, but 1,406 of 2,000 are dropped because descriptors are
  not cached in time (``top_rx_small_send_conns``), against 6 with none
  dropped. 64-byte WRITEs on one connection meet it (``top_rx_small``, 6.00
  cycles), and so do mixed WRITE, READ_REQUEST and SEND packets on one
  connection at one SEND every 24 cycles (``top_rx_mixed``), with RNR
  retries allowed by the specification.
- Work-queue fetch take and retire rates (``wq_fetch_rate``), the
  builder's small-packet rate (``tx_builder_small``) and ACK frame rate
  (``tx_builder_ack_rate``, ``top_ack_rate_conns``), above.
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
  87.7%) below the target in lines or branches. Both figures were taken
  before the latest changes of the work-queue fetch, builder and ACK
  engine, and the two sets have not been merged. By file,
  ``vtr_ram_1r1w.v`` is also below the target in branches (85.7%) in the
  unit benches: the two guards against a write or read address past the
  last row of a depth that is not a power of two are never false, because
  the bound checker rules such addresses out. No exclusion has been written
  for them. Coverage, formal and the SVA runs of the formal properties are
  not yet CI checks.

Units
-----

- ``vtr_wq_fetch`` is still one engine in a 2,300-line file for the send
  fetch, take and the retire requests, descriptor insert, and command
  paths. Doorbells, wake-ups, responder slots, the query port, the message
  map and the receive side (cache, lookups, consumes and receive walk, one
  operation a cycle) are modules of their own, and doorbells never wait.
  The map serves one operation in three cycles, a retire walks its
  messages through it one at a time (9.88 cycles per message), and a take
  sends its map operations one after another (21.0 cycles). A pipelined
  map that takes one operation a cycle, with a retire that streams its
  messages through it, retired one message every 2.51 cycles and passed
  every unit test and both READ floods, but it lowered goodput under loss
  in ``top_recovery`` below the target on some seeds (94.8% of lossless on
  seed 2 in the team simulator and 94.5% on seed 1 in Verilator, against
  97.9% to 100.8% on seeds 1 to 6 without it), so it was taken back. Why
  it costs goodput has not been traced. A take whose map operations
  overlap in pairs, on that map, gave 17.0 cycles and passed every test,
  but left the unit 3.2 ps of slack at full size and was not kept. The
  rates are enough for 4 KiB packets but not for small messages on many
  connections, and a flush walk holds every other path of the engine.
  Meeting them needs the queue state divided by owner, the take and the
  retire moved into pipelines of their own (the design note gives the
  planned design), and the receive descriptor insert taken out of the
  engine.
- A full set in the message map or receive cache parks the ring until an
  entry is freed, so reads are bounded by freed entries, but the wait has
  no bound in time, and a take into a full message set is retried by the
  builder until a message of that set is acknowledged. Every map set keeps
  its last way for a bound message, so fetched descriptors alone never fill
  a set and the takes of two connections cannot wait on each other's.
  ``wq_fetch_map`` checks the rule on the map alone, and no test has built
  that crossing in the whole unit.
- Extra seeds of the work-queue fetch's unit bench that are not in the
  committed seed lists fail: seed 26 of ``wq_fetch_read_errors`` with a
  read work item whose length and message id differ from the model's on a
  lookup of its bound sequence, and seed 13 of ``wq_fetch_retire_reads`` on
  the test's own check that every READ case occurred. Neither has been
  traced. The receive lookup that could hit a descriptor the flush walk
  was about to remove (seeds 15 and 40 of ``wq_fetch_read_errors``) is
  fixed, and those seeds are rows.
- ``vtr_wq_fetch`` ignores an error beat of a descriptor read that it has
  already dropped, because a cache or map set was full or the send store
  was empty, although the specification moves the connection to error on
  every SLVERR or DECERR of its reads. The descriptors are read again and
  the connection does not enter error. This was found by reading and has
  not been seen in a test.
- READ floods and responder slots. A responder slot used to be freed only
  when its read response retired, which waited behind the connection's own
  earlier READs. With every slot taken at both ends, each end refused the
  other's READ_REQUESTs with RNR, and ``top_read_flood`` stalled on seeds 2
  and 3 of the design of that time and on seed 1 with any faster path of
  the work-queue fetch or of the ACK engine's drain. The retire walk now
  frees a read response's slot once it is acknowledged, without waiting
  for earlier READs. Both READ floods pass on seeds 1 to 3 in the team
  simulator on the design as it stands, and on seeds 4 to 6 with the
  pipelined receive side before the drain slice was added. A READ_RESPONSE whose PSNs follow a READ_REQUEST refused
  with RNR still cannot be acknowledged until the peer takes that request,
  so its slot stays held, and the reserved slot helps only once some slot
  is free. Whether two ends can hold every slot this way at once has not
  been analysed or model-checked.
- ``vtr_ack_engine``: with every unit's checker bound in,
  ``top_read_flood_small`` seed 2 passes its own checks but the checker of
  the ACK request port (``a_data_stable``) fires: the request's data
  changes while its valid waits for ready. It fired before the sweep too.
  It has not been traced, and no CI row runs a READ flood with the bound
  checkers.
- ``vtr_ack_engine``: an expiry marks ``U`` and every outstanding PSN above
  the highest SACK, so a run of dropped packets at the end of the window
  comes back after one timeout (``ack_engine_tail_drop``). The two PSNs
  just below the highest SACK can still take a timeout each at the end of
  a stream.
- ``vtr_ack_engine``: a placed packet that waits at the receiver side's
  intake when a destroy or move to error clears its connection runs after
  the clear and can leave a pending entry, which the next command on that
  index clears. The sender side voids such an event. A builder arm that
  waits at the timer's merge for longer than a round trip would reach the
  timer after the cancel of the ACK for its own packet and leave the timer
  running with nothing outstanding, which costs one expiry that doubles the
  RTO. This was found by reading and has not been seen in a test.
- ``vtr_tx_builder`` overlaps snapshots, descriptor lookups, transmit
  checks and record updates of different connections, but every packet
  needs four requests on its one context store port (two snapshots, the
  lock and the writeback), and the port takes one a cycle. This sets the
  small-packet rate at one packet every four cycles. One every three cycles
  needs a request fewer per packet, for example a requester snapshot that
  also returns the configuration record, which is a change of the context
  store. The builder now holds up to four requester locks, taken in release
  order and not in index order. Why this cannot deadlock is argued in its
  design note, but the context store's Murphi model, whose clients take
  locks in ascending order, has not been extended to it.
- ``vtr_tx_builder`` keeps the last four connections with a payload read
  error for dropping their later frames, so a fifth replaces the oldest.
  Packets set up before a move to error by command, before the builder's
  own faults or before a receive-side fault are not covered by the stop
  list, which takes only the ACK engine's faults. While all 8 stop-list
  entries are in use, the next fault waits until the oldest entry's
  packets have left.
- ``vtr_csr``: the default arm of the table sequencer's decode cannot be
  reached, because the dispatch finishes unknown opcodes itself, so its
  lines stay uncovered.
- A late ACK that passes the parser's window check and then meets a later
  una in the ACK engine is ignored and counted in ``RX_ACKS``, as the
  specification says, not as ``DUPLICATE``. The engine's ``ack_stale``
  pulse is unused.
- ``vtr_ctx_store`` sustains one request per cycle, so a locked
  read-modify-write (lock and writeback) every two cycles across clients.
  It is now the limit of the builder's small-packet rate and of the ACK
  frame rate.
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
  Verilator, before the receive side came back), about one every 15 SENDs.
  The specification allows that, and the bench resends after the wait, so
  the test passes. The receive descriptor refill of one connection is the
  same limit as in ``top_rx_small_send``.
- In ``top_invalid_nak`` instance A sent nothing for over 1,000 cycles
  before the NAK arrived, with its window open. This breaks no rule of the
  specification and has not been traced.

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
  ``top_read_flood``, which was stopped after 1,500 s. The bench then asked
  the transaction model every cycle whether it was quiet, and each answer
  walked every posted descriptor at both ends (6,144 in that test), which
  took about 80% of Verilator's time. It now asks only when the link and
  memories are idle, and then every 64 cycles, and a one-group Verilator
  build ran both READ floods in 50 and 64 s. The coverage set has not been
  rerun with them, and leaves out the 1,024-connection pacing row.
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
  estimate, and so does the whole design, by 90.5 ps on a path from the
  ACK engine's receive drain queue into the parser's field FIFO (``make
  synth``). The ACK engine's receive
  drain, which set the whole design's worst path (a miss of 76.2 ps into
  the work-queue fetch's request key), now leaves through a two-entry
  register slice. Of the units changed last, the work-queue fetch meets by
  110.7 ps alone, placement by 21 ps, the builder by 20.0 ps and the ACK
  engine by 102.1 ps. Figures in :doc:`architecture`, "Timing at full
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
