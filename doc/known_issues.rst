Known issues
============

This list holds every failing test, missed target and open weakness of the
design and its checks, each with its reason. Work can land with entries
here, but a release has none that is a missing feature, a data corruption
or a hang. A failing test stays in the suite and is named in
``dv/known_failing.tsv``, so CI runs it and reports it without failing.

Failing tests
-------------

These are the rows of ``dv/known_failing.tsv``. Every top-level row runs in
both simulators unless it says otherwise (see :doc:`verification`, "Builds
and runs").

- ``top_read_slot_deadlock`` (team simulator, built with two responder
  slots at each end). Both ends post three READs at once. Each end admits
  the peer's first two READ_REQUESTs, refuses the third with RNR and sends
  its two responses at PSNs above the refused request. The peer acknowledges
  them only selectively, so neither end frees a slot, and one READ at each
  end never completes (7 RNR NAKs from each end in 150,000 cycles). The
  missing piece is under Units.
- ``wq_fetch_rate`` (both simulators). The work-queue fetch retires one
  message every 2.51 cycles, against one a cycle, because the retire still
  runs in its engine. Its other figures meet their targets: one take every
  1.00 cycles, one receive consume every 1.06 and one receive lookup every
  1.01.
- ``top_rx_small_send_layout_conns64`` (both simulators). 64 connections
  of 64-byte SENDs into the random buffer layout take one SEND every 6.00
  cycles at the port after the first 120, with 370 to 382 page-table reads
  for about 448 pages, but RNR NAKs are sent: 6, 51 and 10 on seeds 1 to 3,
  and 9,318, 8,892 and 9,304 of the 9,600 SENDs are admitted. Two
  connections are refused at the start on every seed. The later refusals
  are not traced.
- ``top_rx_small_send_layout_256`` (both simulators). One connection of
  256-byte SENDs at line rate, one every 10 cycles, keeps 10.00 cycles at
  the port with no ``tready`` drop on seeds 1 to 3, but writes its receive
  CQEs one every 10.10 to 10.13 cycles, against 10.

Missed targets
--------------

- Work-queue fetch retire rate (``wq_fetch_rate``, above).
- Receive SENDs over 64 connections without RNR NAKs, and the receive CQE
  rate of one connection's 256-byte SENDs at line rate (the
  ``top_rx_small_send_layout`` rows above).
- Timers at ``m_expiry`` with the 333-cycle tick. With all 4,096 due in one
  tick, expiries leave one a cycle, so the last leaves 4,159 cycles (12.5
  ticks) after its deadline tick starts (``make test
  T=rto_timer_expiry_one_tick``). With 299 due in every tick each expiry
  leaves within the tick after its deadline tick, as the specification
  states the firing, but counted in cycles from the arming command the
  latest leaves 628 cycles (1.9 ticks) after ``RTO x 333``, because the
  deadline is rounded up to a tick boundary before it waits in the queue
  (``make test T=rto_timer_expiry_spread``).
- Pacing of a connection's first release. Releases known in time are at
  most 5.22 cycles late, but the first release of each connection, due when
  the connection is accepted, comes up to 17 cycles after acceptance
  (``make measure T=pacer_rates_full``). That is inside the specification's
  bound of 40 cycles for such a release, and one cycle past the 16-cycle
  target if the ideal departure is taken at acceptance.
- Coverage. Three cover statements have no hit over every unit row and
  every run of the two-instance bench in Verilator (``make coverage``), and
  are listed in ``dv/coverage_known.tsv``. Two are of the ACK engine's
  checker: a received event joined with a stage B record of another
  generation, and a receive and a send write ending in one cycle. One is of
  placement's hint candidates: a receive descriptor answer that replaces
  a buffer candidate still waiting, which needs the candidate queue full
  while the walker holds the hint path.
- CI in half an hour. The last ``.ci/run``, on a fresh clone of commit
  ce1fdf1 with an empty HOME, took 3,864 s (64 minutes) on the shared
  8-core machine while unit layouts, the full-size synthesis and the whole
  design's gate-level test ran beside it, and its test step took 3,854 s.
  The run before it, on commit b7d97db with the machine otherwise idle,
  took 1,886 s (31 minutes). Most of the test step is the two Verilator
  builds of the two-instance bench and the pacing rows in Verilator. The
  limits stay at 6,300 s for the test step and 6,900 s for ``make ci``.
- A layout of the full size and of the whole design in one piece (see
  Timing and layout).

Units
-----

Work-queue fetch
~~~~~~~~~~~~~~~~

- ``vtr_wq_fetch.v`` is 2,390 lines and still holds the send-side engine
  (send ring fetch, retire, commands, faults and the flush walk), against
  the rules of no module past about 600 lines of logic and no
  one-request-at-a-time engine where a rate is specified. A retire streams
  its messages through the map one a cycle, but each request spends about
  12 cycles in the engine around its stream. The retire pipeline is planned
  and reviewed (see :doc:`arch/wq_fetch`, "Take and retire pipelines") but
  not built.
- A responder slot is freed only when its READ_RESPONSE is acknowledged
  cumulatively. A response sent above a READ_REQUEST refused with RNR
  cannot be, so two ends can hold every slot at once
  (``top_read_slot_deadlock``, and the ``read_slots_cumulative`` run of the
  READ slot model). The specification frees a slot when one ACK or NAK
  frame selectively acknowledges every packet of its response, which the
  model's ``read_slots_sack`` run shows free of the deadlock. The ACK engine
  names such messages on ``m_rsack_*``, but the work-queue fetch has no
  port for it and the top level leaves it open. This is a missing feature.
- A take into a full message set is answered with a miss, and the builder
  asks again until a message of that set is acknowledged. The set can be
  full of other connections' bound messages, so a connection can wait on
  their acknowledgments with no bound. No test builds this case.
- The doorbell and wake-up queues load their head into the output register
  only in cycles that no capture uses. While a doorbell or wake-up arrives
  in every cycle, no connection is offered to the engine (0 in 4,000 cycles
  in ``wq_fetch_doorbell`` and ``wq_fetch_wake``). The subsystem never
  makes such a run, because the register block takes at least three cycles
  for a write, but nothing in the modules bounds the wait.
- The doorbell capture answers a drop from a copy of its flag RAM read in
  the cycle before. The engine must hold ``drop_conn`` for that cycle and
  must not drop again while an earlier drop's clear still waits. The engine
  does both and the bound checker asserts them, but the rule is kept by the
  engine's sequence, not by a port.
- A 1R1W RAM past the macro limit is two one-port banks and a live-value
  table of one flop per row, so it holds twice its bits in macros, and the
  table read sits in front of the bank address. The doorbell capture's two
  index RAMs and connection queue carry 12,288 such flops at full size, most
  of its 13,321 registers (``make synth TOP=vtr_wq_doorbell``).
- The receive fetch inserts its reads in issue order across all
  connections, so a read that the host answers late holds the inserts of
  every read issued after it. No test has lost a packet to it.
- A connection caches at most 225 receive descriptors, the span of the
  eight page slots in its state word. A descriptor past that is refused
  although shared entries may be free. With ``DESC_CREDIT`` at most 64 this
  needs more than 161 SENDs of the connection found and not yet consumed.
- The receive cache refuses the inserts of a connection for the three
  cycles after one is refused, and a cookie is freed four cycles after its
  last insert. Both rest on the cache's answer latency of three cycles, and
  no assertion ties them to it.
- One connection at 1 us of host latency gets 57.0 receive descriptors per
  host round trip, one every 5.84 cycles against one SEND every 6
  (``wq_fetch_rate``), at the largest ``DESC_CREDIT`` read-ahead of 64. The
  margin is small, and no top-level test offers SENDs of one connection at
  1 us. After a translation walk, admission catches up at one packet every
  four cycles, faster than the read-ahead is sized for, and a SEND whose
  descriptor is posted but not yet cached is refused with RNR, as the
  specification allows. A lookup that waits for a posted descriptor would
  remove the case. It is not built.

Placement
~~~~~~~~~

- The admission front (overlapped descriptor lookups, the gap lookup at
  S2), the look-ahead hint path and the receive cache's back-to-back lookups
  with look index forwarding have had no design review. No proof or Murphi
  model covers the look index forwarding, which is checked only by the unit
  and top-level tests.
- Hints reach at most two pages past each written access, and the second
  only for a stream that comes back to its page within about 250 cycles.
  A WRITE stream at line rate on 4 KiB pages crosses a page about every
  110 cycles, so two pages leave about 220 cycles against a walk of about
  350, and a stream of WRITEs of a page or more names a new page with
  every packet, so it gets one page ahead. SEND streams are covered by
  their descriptor answers, so one connection of 1 KiB SENDs keeps 31.00
  cycles (``top_rx_small_send_layout_kib1``), but no test measures one
  WRITE stream at line rate. A run of 4 KiB SENDs of one connection
  crosses a page every packet and is not measured either.
- A SEND's buffer is first hinted when its descriptor answer arrives, and
  admission holds about eleven packets, so while the first walk is out
  only the connections among those packets have their first pages walked.
  With 64 connections of 64-byte SENDs at 1 us some pages are still walked
  on demand all through the run, and ``tready`` drops for up to a host
  latency (94 drops of 16 cycles or more on seed 1 of
  ``top_rx_small_send_layout_conns64``), which the ingress buffer absorbs
  at 6.00 cycles a SEND. Hints from the work-queue fetch as it stores each
  descriptor would give every walk the read-ahead's lead, and are not
  built.
- Page walks take the host port's shared read tags once their two own tags
  are in use, up to 32 walks in all. With ``READ_TAGS`` at 32 and every
  transmit check missing, walks can hold most of the 28 shared tags for a
  walk latency, and payload and descriptor reads wait for them. Nothing
  waits in a loop, because a walk read always finds room in its R buffer,
  but no run has measured the payload rate in that case.
- The walker merges requests by page, not by page-table line, and takes
  only the requested entry and the next one in the same line from each
  read. In ``top_enable`` (team simulator, seed 1, traced with monitors on
  the walker) 53 of instance A's 64 walk reads read a line that was
  already being read. A read of a page that is filled while the read waits
  on the host port, or whose line returns as a prefetch in its issue
  cycle, still goes out, because an offered read must stay up. Either
  costs a walk slot and a host read, not a wait.
- Each transmit check names the second page after its last byte as a
  look-ahead candidate, which covers one 4 KiB packet a page at about
  50 Gb/s. A faster transmit stream over 4 KiB pages relies on the walker's
  prefetch of the next entry in the same 64-byte line of the page table,
  so a check whose page opens a new line can still wait a walk. Transmit
  candidates share one source register with admission's accesses, and the
  newer replaces the older, so under heavy receive and transmit traffic on
  one instance some candidates are dropped. No test measures either case.
- At one 64-byte WRITE every 6 cycles the 64-entry write fence averages
  52.6 entries and is full 44% of the time, because each entry waits out
  the 333-cycle host write latency. The rate holds at 6.00 cycles, with
  little margin. These figures rest on one trace of ``top_rx_small``
  (``make test T='^top_rx_small$' SIM=sim``) with a monitor on the fence,
  which has not been repeated on the fence that takes every B response at
  once.
- The specification sets a refusal mark only on an access refusal. After an
  invalid NAK the sender moves to error, but packets above the refused PSN
  that were already on the wire are admitted and placed, so bytes of
  messages that complete in error reach host memory (``top_invalid_nak``
  checks this). Setting the mark on an invalid refusal too would stop it,
  and is a change of the specification that has not been made.

ACK engine and timers
~~~~~~~~~~~~~~~~~~~~~

- The timer wheel's head RAM (``u_head_ram``) is a one-read, one-write
  RAM, but the wheel never reads and writes it in the same cycle. The
  two-bank wrapper therefore never writes its second bank, whose two
  ``fakeram7_2048x39`` macros at 256 connections hold nothing. Synthesis
  keeps them because unread macros are kept for the equivalence check. A
  one-port RAM would do.
- The ACK engine gives its receive side ``init_done && !rst`` as an enable,
  and several units gate valid outputs with ``!rst``, so the reset input is
  timed as data into wide enables. It meets the clock in every run today,
  and a registered enable would take reset out of those paths.
- The tail-loss probe fires a fixed quarter of the RTO after the arming,
  and nothing measures the round trip. A connection whose ACKs come further
  apart than that while data is outstanding resends ``N - 1`` once per
  arming for nothing, at the cost of one packet and a duplicate at the
  receiver. In the lossless runs of ``top_recovery`` (8 connections of one
  end sharing the link, 16 us RTO) seeds 1 to 14 resent 8 to 10 of their
  4,096 packets this way (``make test T='^top_recovery$' SIM=sim``), which
  no test judges.
- An expiry marks ``U`` and every outstanding PSN above the highest SACK,
  so a run of dropped packets at the end of the window comes back after one
  timeout (``ack_engine_tail_drop``). While a SACK names a PSN above ``U``
  the probe also resends ``U``, one per arming, but once the connection has
  timed out it has no probe, and the two PSNs just below the highest SACK
  can then still take a timeout each at the end of a stream. The lossy runs
  of ``top_recovery`` show 2 to 4 timeouts at end 0 per seed, not traced.
- A placed packet of a connection that waits at the fence exit, outside
  the engine, when a destroy or a move to error of that connection starts
  is applied after the command and can leave a pending entry. The entry
  holds one of the 32 shared entries until the next command on the index
  clears it, so a connection destroyed and never created again keeps it.
  Dropping such packets needs the command's generation on the engine's
  command port. Found by reading, not seen in a test.
- A builder arm that reaches the timer after the cancel sent by the ACK of
  its own packet starts a timer with nothing outstanding. Its expiry sends
  a cancel with reset-backoff, so it costs one expiry and no lasting
  backoff or retry (``ack_engine_late_arm``).
- ``vtr_ack_tx.v`` holds just over 600 lines of logic, the limit. Its
  record update of stage 2 is the part to move into a module of its own.
- At one ACK frame per 64-byte packet over 8 connections the ACK path
  sends one frame every 5.99 cycles against one packet every 6.00, with a
  packet waiting 712.7 cycles on average for its covering ACK (``make test
  T=top_ack_rate_conns SIM=sim``). The margin is small. If the ACK path
  falls behind, its lock of a connection's responder record meets the
  receive side's lock of the next packet of that connection, and the
  receive side parks behind it and slows. On one connection 344 ACK frames
  leave for 2,000 packets, one every 34.73 cycles, because a connection has
  at most one ACK request queued and requests merge while one is built
  (``make test T='^top_ack_rate$' SIM=sim``, which reports the figure and
  does not judge it).

Builder, pacer and other units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The builder meets the small-packet rate in its unit bench with no slack,
  one 64-byte frame every 3.01 cycles (``make test T=tx_builder_small``).
  Each packet takes three turns of the context store's record pipeline
  (requester snapshot, lock and writeback), and the store takes one record
  request a cycle beside one configuration snapshot. Any other client of
  the record pipeline, such as the ACK engine's requester locks for
  incoming ACKs, costs the builder turns, so the small-packet rate will
  fall below the stream's when both directions carry small packets. No
  top-level test measures that case.
- The builder's stop table keeps one generation per connection, the last
  one stopped. A frame of an older stopped generation is sent if its
  connection was created and stopped again while the frame still waited in
  the builder. Such a frame carries the old connection number, which the
  peer drops as ``UNKNOWN_CONN``. Found by reading, not seen in a test.
- The builder holds up to 1,024 taken releases (``CONN_COUNT`` when
  smaller). With more connections paced than that, a burst of due releases
  can be refused. A waiting release holds back its report, and a
  connection whose next departure comes due before that report is released
  late. In ``top_pacing`` the wait stayed below the port lateness of 6,798
  cycles and this did not happen.
- The pacer releases one connection a cycle. A schedule that brings more
  than one departure due per cycle for a while is late at any wheel speed.
- The fine wheel walks a slot in list order, not in due order, and reads
  it two slots before it opens. When a slot holds more than about 12
  entries, an entry due early in the slot can reach its release queue
  after its departure.
- An insert whose departure lies in a slot already read goes straight to a
  release queue, and can wait there up to 16 cycles behind an entry of a
  later slot. Such a departure is less than 24 cycles after the acceptance
  of its report or wake-up unless the insert waited in the insert queue,
  against a bound of 40 (``pacer_rates`` shows 9).
- The due selection compares waits saturated at 255 cycles. Heads that
  have all waited longer, which happens only while the builder holds
  releases off, are taken by queue number, not by age.
- The fine wheel's two chains per slot, next-slot register and two-slot
  lead have had no design review. Their hazards are listed in
  :doc:`arch/pacer`.
- The default arm of the register block's table sequencer decode cannot be
  reached, because the dispatch starts the sequencer only for its own
  opcodes, so its lines stay uncovered.

Verification
------------

- Resets are tested alone (``top_reset_ports``) and in mid-traffic
  (``top_reset_traffic`` and its variants). In mid-traffic the only access
  in the first cycle after reset is a register read, so a doorbell, a
  command or a register write right after a reset with traffic in flight
  is not tested.
- The link model is reset with the instance it feeds, as the MAC is, so its
  first receive beat after a reset is seen in the second cycle, the
  earliest that AXI4-Stream allows, and a beat already valid in the first
  cycle is not driven. The host memory model abandons its transfers in
  reset, so no B or R response meets the first cycle. Instead every
  top-level row checks that ``bready`` and ``rready`` are low in reset and
  that no request is issued before ``INIT_DONE``.
- The specification says that the register port answers from the first
  cycle after reset but gives no latency, so the tests check that an access
  presented in that cycle completes with the right response and data, not
  the cycle in which it is accepted.
- Lateness at the MAC port is measured (``PORT_LATE_*``) but has no bound
  in the specification. The release is not seen at the top's ports, so the
  pacing tests watch the pacer's release and the builder's report inside
  instance A by hierarchical reference.
- The Verilator build of the top-level bench depends on ``no_inline_task``
  on each environment task, ``-Wno-IMPURE`` and the C++ compiler's
  ``-fno-access-control``, because Verilator emits the forked branches of a
  task kept as a call as private members. With ``-fno-inline-funcs``
  instead, most top-level tests stop in Verilator on the AXI4 memory
  model's check that an ARID is not reused while its read is in flight.
  Not traced, so the option is not used.
- The top-level rows with a limit of 1,500 s or more have not been run over
  the seed sweep's seeds (see :doc:`verification`, "Seed sweeps").
- The register block bench draws its stimulus and its unit models' ready
  and delays from one generator, and the two simulators order those draws
  differently, so a seed gives other traffic in each, and a failing seed
  reproduces only in the simulator that found it. A generator of their own
  for the unit models would give one traffic in both, and would change the
  traffic of every committed seed.
- The gap tracker and timer wheel proofs are bounded (depths 34 and 64),
  and the unbounded attempts did not finish. Apart from the units' bound
  checkers, the same properties have not been run as concurrent SVA in the
  team simulator.
- The port proofs of the context store, host port and completion unit are
  bounded (see :doc:`verification`, "Port proofs"), and no unbounded
  attempt was made.

  - The context store proof runs two of its four clients. Its ``bmc`` task
    stops at depth 10, before the first lock answered after a writeback of
    the watched record (step 12), and only the ``forward`` task (depth 13,
    matching generations, no configuration records) reaches that case, so
    forwarding behind a generation mismatch or a configuration write is not
    proved. It ties the writeback ports off, and compares bits 1:0 of the
    returned record and not the zero bits above. Progress of a parked lock
    is not proved.
  - The host port proof does not check that descriptor and walk reads take
    their own tags before shared ones, because the pool is chosen at the
    grant and a reserve tag can be freed before the AR is taken. The order
    of W beats against AW and data routing are not checked.
  - A CQE write waits for no B response at the completion unit's ports, so
    the rule that a CQE follows the B responses of the placement writes it
    covers is kept upstream and is not part of the proof. The proof covers
    event messages on a vector that no CQ uses and the message of one arm
    doorbell on a CQ with a moderation count of 1 and no moderation time.

- The completion checker judges only messages whose vector is unambiguous,
  and assumes that each arming raises at most one message and that a
  vector's messages leave in order. Over the 15 runs of the unit bench
  (``make test T=completion_``) it judged 2 to 22 event messages and 13 to
  178 armed messages per run in the team simulator, and 0 to 37 and 6 to
  151 in Verilator, none in ``completion_rate``.
- The context store pipeline model is split into small runs, and none of
  the six pipeline runs finished inside the five-minute limit of ``make
  model`` on the shared machine, nor did ``retransmit_wrap_wait``. Each
  reported no error up to the states it reached (see :doc:`models`, "Sizes
  and runs"). ``make model`` fails on these seven runs until they are cut
  further or run on a quieter machine.
- Mutant ``m033`` survives ``ack_engine_rx`` and is waived as equivalent by
  reading: ``shift_full`` feeds only ``shift_in``, which is 0 for a
  duplicate with either value. It is not proved, because the equivalence
  proof of ``vtr_ack_rx`` did not finish. ``make mutants`` can run that
  proof for a waived row whose note says ``equivalent (eqy)``.
- The test plan's cover points are checked by the tests' own counters and
  model events, not by cover statements, so ``make coverage`` reports only
  the cover statements of the bound checkers.
- A four-state RTL run of ``top_smoke`` with the macro models reaches the
  test's pass line, but bound checkers fire on unknown values. The
  work-queue doorbell's peek RAM is read at an unknown address in most
  cycles, because the read is enabled in every cycle at ``drop_conn``,
  which is defined only in the cycle before ``drop_valid``. Placement's
  fence entry queue and the context store's first response queue return
  words with unknown bits. Not traced. A four-state run is not a test row,
  and the RTL rows start from random two-state values, so only the
  gate-level test sees a register or RAM entry that decides control
  without a reset (see :doc:`layout`, "Gate-level test").
- The gate-level shell checks ``m_axi_wlast`` and ``m_axis_tx_tlast`` only
  while their valids are asserted. Both ride in data queues that are not
  reset, which the AXI reset rules allow.

Timing and layout
-----------------

- The whole design meets 3,000 ps at full size by 62.7 ps by the synthesis
  layout estimate (``make synth``, commit 1ff4ee1), from a response queue
  pointer of the context store into the ACK engine's transmit allowance
  register. The plain path report, which times the netlist before layout
  buffers it, misses by 559.6 ps from the context store's request
  connection register into the address of its request RAM macro. A layout
  of the full size has not been made, so whether buffering closes that
  path is not known.
- The whole design is laid out unit by unit, not whole. ``make pnr`` lays
  out each of the thirteen units at 256 connections with the top's
  parameters and the port constraints ``syn/unit_ports.sdc``, and every
  one meets every check (figures in :doc:`layout`). The paths between
  units are timed only against the port budgets of those constraints, 600
  ps on each side, never as one routed path. We tried the whole design at
  256 connections with the chip constraints (``make pnr`` at commit
  b7d97db, whose plain call laid out ``vtr_top`` with ``syn/vtr.sdc``).
  Its clock tree step reached 18.4 GB
  and was ended by the machine's out-of-memory killer while other runs
  shared the machine, so we have no routed figures of our own. One flat
  equivalence check of its synthesized netlist against the RTL gave no
  answer in 47 minutes, when we stopped it, and the check of a routed
  netlist of this size is larger still.
- Each unit's layout parameters are written out in the Makefile
  (``PNR_PARAMS_<unit>``) as copies of its instance in ``rtl/vtr_top.v``.
  Nothing checks that the two agree, so a change of the top must be
  carried into the Makefile by hand.
- The builder meets setup at WC by 2.2 ps, after about 206,000 hold
  buffers, because the port clock's one latency range spans both corners
  and asks about 260 ps more of hold at its ports than either corner
  does. Placement needs a placement density of 0.50 and the work-queue
  fetch 0.35, both set for them alone in ``syn/pnr/config.mk``. At the
  flow's 0.55 placement left 57 router violations, mostly shorts on M6
  over the write fence's entry RAM macro, in two detailed routes with
  different router seeds, and the work-queue fetch ran out of room for
  hold buffers.
