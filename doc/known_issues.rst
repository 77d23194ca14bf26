Known issues
============

Every failing test, missed target and missing piece is listed here with its
reason. Work can land with entries here, but a release has none that is a
missing feature, a data corruption or a hang. Tests listed as failing are
kept in the suite and named in ``dv/known_failing.tsv``, so CI reports them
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
  and all 168 CQEs came back, checked against the reference model. The test
  still fails, on the send queue consumer index that ``CONN_QUERY`` returns
  (always 0, see below). The pacer's refusal of wake-ups while a release
  waits is still a weakness.

- The other two-instance tests have not been run since the host port
  change. Before it, every top-level test that needed traffic between the
  two instances failed, and the top-level targets are unmeasured: payload
  throughput in both directions at once (100 Gb/s target), the receive rate
  of 64-byte-payload packets at the top level (one every 6 cycles target),
  goodput under 0.1% loss and 1% reordering (95% of lossless target), and
  the pacing figures at the top level. These tests are kept in
  ``dv/top/tests_e2e.tsv`` and run by ``make test-e2e``, outside CI, because
  each one builds the whole two-instance bench (about 6 minutes) and runs to
  its cycle limit when it fails, and because none of them has been run in the
  team simulator, whose run time for two instances is not known. They join
  CI as they pass. Besides
  the stall, ``top_commands`` showed CQEs written outside every CQ before
  the register block and the completion unit were made to agree on the CQ
  create layout, and has not been run since.

- The design-review cases that need traffic (SEND before its descriptor,
  bounds fault mid-message, reads swapped by the link, read then write with
  the ACK ahead of the data, destroy and re-create, more reads than
  responder slots, wait mode with a lost first packet of a long message,
  the write fence under slow B responses, small packets with translation
  misses) are written as top-level tests in ``dv/top/tests_e2e.tsv`` and
  have not been run since the host port change.

Failing tests in CI
-------------------

- ``top_wire_format`` fails on two of its cases. A READ_RESPONSE that
  matches no outstanding read is admitted and placed (the target bytes
  change) instead of being refused with ``INVALID``, and a packet whose
  payload is longer than the connection's MTU is not refused with
  ``INVALID`` either. Placement does not yet check the read sequence of a
  READ_RESPONSE nor the payload length against the MTU.

Integration
-----------

- The ACK engine has no command port. The top level answers the register
  block's ACK engine operations (create, destroy, move to error) with a done
  pulse, so the engine never clears per-connection state of its own on
  destroy. Its pending-entry table frees entries of an old generation at the
  first event of the new one.
- The register block's ``CONN_QUERY`` fills three result fields
  approximately: the expected PSN is the placed PSN, the RTO is the
  configured one, and the send queue consumer index is 0, because the gap
  tracker, timers and work-queue fetch have no query port.
- A connection modify that changes the RTO reuses the timer's create, which
  cancels a running arming. A connection whose packets are all lost at that
  moment waits for new traffic.
- Statistics without a source yet: ``TX_ACKS``, retransmissions, timeouts,
  NAKs by syndrome, ECN marks and the MAC-port lateness histogram read zero.
- The receive parser holds at most 64 frames, so ``s_axis_rx_tready`` can
  also fall at the first beat of a frame when 64 small frames wait, before
  the 32 KiB buffer is full.

Units
-----

- ``vtr_ack_engine`` handles one event at a time per side. By its state
  sequence the receive side takes at least 7 cycles per event, against the
  6-cycle budget of the receive path. Nothing retires while any READ waits
  for its response. The end of an RNR wait also resends PSNs that were
  selectively acknowledged, because the requester record holds no SACK
  bitmap.
- ``vtr_wq_fetch`` is one 1,900-line file and must be split. Its engine does
  about one take per 25 cycles and one retired message per 12, enough for
  4 KiB packets but not for small messages on many connections. A full set
  in its message map or receive cache makes it re-read a descriptor later,
  with no bound on the wait.
- ``vtr_tx_builder`` takes one release at a time (about 31 cycles each),
  which limits small packets to about 10 million a second. A payload read
  error is found after the bytes were reported to the pacer.
- ``vtr_ctx_store`` sustains one request per cycle, so a locked
  read-modify-write (lock and writeback) every two cycles across clients.
- ``vtr_placement`` translates transmit checks one at a time (about 10
  cycles on a hit), and a walk host error on a transmit check reads as an
  access fault.
- ``vtr_gap_tracker`` and ``vtr_cc`` do not check generations.

Targets and sign-off
--------------------

- Timing: 12 of 13 units meet 3,000 ps at full size by the synthesis
  layout estimate. Placement was refused by synthesis (an 8 x 577 FIFO held
  in flops); the FIFO has since been split, and the unit has not been
  synthesized again. The whole design with that FIFO allowed missed the
  clock by 9 ps on a path from the register block's command argument
  registers into placement's region table. Figures in
  :doc:`architecture`, "Timing at full size".
- ``make synth`` at full size on ``vtr_top`` has not been rerun since the
  placement fix.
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
- Lateness at the MAC port is not measured.
