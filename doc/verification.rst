Verification
============

We verify Vettore-RNIC against :doc:`interface` alone. The reference model
and the tests are written from that note by people who do not read the
RTL, and where the RTL and the note disagree, the note decides which one is
fixed. Expected values come from the model or from an independent
implementation (zlib's CRC, scapy's parser), never from the design.

Reference model
---------------

One transaction-level SystemVerilog model (``dv/model``) covers both ends of
a connection pair. It is fed what the bench drives into each instance
(register writes, descriptors in host memory, frames after the link model)
and predicts:

- the host memory image of each end, byte by byte, including bytes that
  must stay untouched;
- every CQE on every CQ, in order per connection and per queue, with its
  status and byte count;
- the ACK state of each direction (cumulative PSN, SACK bitmap, syndrome)
  and which frames must be dropped, under which cause;
- the statistics counters at the end of a test.

The model holds the write fence rule as a check rather than a timing: when a
CQE or an ACK appears, every byte it covers must already be in the memory
model with its B response sent. The model does not predict cycle timing.

Benches
-------

The top-level bench joins two ``vtr_top`` instances back to back through the
link model, each with its own AXI4 memory model and AXI4-Lite driver.

- **AXI4 memory** (``dv/bfm``): reorders R data and B responses across IDs,
  programmable latency (1 us by default) and random backpressure on every
  channel, error responses on chosen addresses, and protocol assertions.
- **AXI4-Lite driver**: register reads and writes, the command sequence and
  doorbells, with a check of every response code.
- **Link model**: delay, loss, duplication, reordering, bit flips and ECN
  marking, each with its own rate and seed, and random ``tready`` on the
  transmit side.
- **Frame checker**: every frame on ``m_axis_tx`` is parsed independently,
  its CRC trailer checked by zlib's ``crc32`` over DPI-C, and its headers
  checked against the model.
- **Frame injection**: scapy writes valid and malformed frames into
  ``dv/tests/cases`` with its generator script beside them, and the bench
  injects them on ``s_axis_rx``.

Every unit has a bench of its own with a model of its neighbours, and the
context store, gap tracker, pacer, timers and placement carry the deepest
ones, which measure their targets over full populations. The library has
small benches of its own. Every bench is self-checking, runs on fixed seeds
from random initial state with assertions on, has a cycle watchdog, and
ends with one ``TEST PASSED`` or ``TEST FAILED`` line.

Tests
-----

Top-level tests. The single-instance ones are in ``dv/top/tests.tsv`` and
run in CI, and the two-instance ones are in ``dv/top/tests_e2e.tsv`` and run
by ``make test-e2e`` until they pass:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Checks
   * - ``top_smoke``
     - SEND, WRITE and READ both ways on IPv4 and IPv6, every MTU, host
       memory and CQEs against the model.
   * - ``top_registers``
     - reset values, access types, SLVERR rules, ``PARAMS``, an access in
       the first cycle after reset, commands and doorbells during
       initialization.
   * - ``top_commands``
     - every command and every error status, and that a failing command
       changes nothing (checked by query and by traffic).
   * - ``top_wire_format``
     - valid and malformed frames from scapy, one per drop cause, and the
       counter invariant ``RX_FRAMES`` = admitted + ACKs + drops.
   * - ``top_admission_refusal``
     - SEND before its receive descriptor (RNR and retry), bounds fault in
       mid-message (access NAK, error and flush), CQE order and contents.
   * - ``top_read_reorder``
     - two READs swapped on the link, data and completion order.
   * - ``top_read_then_write``
     - READ then WRITE with the ACK ahead of the read data, both complete.
   * - ``top_read_flood``
     - more READs posted at both ends than responder slots, all complete.
   * - ``top_read_slots``
     - READ_REQUESTs reordered so that later ones arrive first with slots
       nearly full, all complete.
   * - ``top_fence_order``
     - slow B responses, no ACK, READ service or CQE ahead of the writes
       it depends on.
   * - ``top_wait_long_message``
     - wait mode, a message of 200 packets with losses, no deadlock.
   * - ``top_psn_wrap``
     - initial PSNs just below 2^24, loss and reordering across the wrap.
   * - ``top_late_duplicate``
     - a late duplicate of a completed SEND after its buffer was reposted
       is dropped and the new buffer is untouched.
   * - ``top_gap_exhaustion``
     - every connection lossy until the gap pool is empty, ``NO_RANGE``
       drops, full recovery.
   * - ``top_reincarnation``
     - destroy and re-create with a new number while old data and ACKs are
       in the link, counted as ``UNKNOWN_CONN``.
   * - ``top_destroy_reads``
     - destroy with reads outstanding, the command waits, no later host
       access for the connection.
   * - ``top_deregister``
     - deregister with writes in flight and walks outstanding, no host
       write to the region after completion.
   * - ``top_reset_traffic``
     - reset of one end mid-traffic with bursts open, an access in the first
       cycle after reset, the peer times out into error.
   * - ``top_rate_change``
     - rates respecified mid-burst, conformance before and after.
   * - ``top_ecn_cc``
     - CE marks, ECN echo, decrease at most once per interval, increase
       back to the peak.
   * - ``top_completions``
     - CQ wrap and phase, overflow, arming with CQEs pending, moderation by
       count and time, masked vectors, events.
   * - ``top_throughput``
     - 64 connections of 64 KiB writes both ways, 4 KiB MTU, 1 us latency,
       random backpressure, IPv4 and IPv6, cold translation cache. Reports
       payload rate and peak tag use.
   * - ``top_rx_small``
     - 64-byte payload packets one every 6 cycles, none dropped.
   * - ``top_recovery``
     - 0.1% loss and 1% reordering, goodput against the lossless run.
   * - ``top_pacing``
     - paced connections end to end, release and port lateness from the
       statistics.

Unit tests:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Bench
     - Checks
   * - ``vtr_ctx_store_tb``
     - snapshots, locks, forwarding of a second lock, eviction of dirty
       lines, generation mismatch, against a record model.
   * - ``vtr_gap_tracker_tb``
     - verdicts, ranges and SACK snapshots against a model, one packet per
       6 cycles with ranges open, pool exhaustion.
   * - ``vtr_pacer_tb``
     - 1,024 connections at up to 90% of line rate: release lateness, rate
       over 10,000 packets, peak conformance, late-release schedule shift,
       mid-burst rate change.
   * - ``vtr_rto_timer_tb``
     - all 4,096 connections armed, all in one tick, restarts racing
       deadlines, backoff, fire tick against deadline, exactly once per
       arming.
   * - ``vtr_placement_tb``
     - region checks, page walks, splits at page and 4 KiB boundaries,
       deregister with walks in flight, transmit check and admission rates,
       walk host errors on transmit checks.
   * - library benches
     - FIFO, skid buffer and arbiter handshakes and ordering.

Models and proofs
-----------------

- ``dv/murphi/retransmit.m`` models one direction of the retransmission
  protocol with 3-bit PSNs over a channel that loses, duplicates and
  reorders, with the write fence and both retransmit modes. It checks the
  window, that the cumulative PSN never passes the responder, that retired
  messages have landed, and deadlock. ``make model`` runs it outside CI.
- A second Murphi model, of the context store's locked read-modify-write
  pipeline, is planned and not written yet.
- SymbiYosys proves the gap tracker and the timer wheel at small sizes
  (``make formal``). Each property is also written as concurrent SVA and
  runs in simulation. Neither proof is written yet.

Cover points
------------

- every drop cause, every NAK syndrome sent and received, every completion
  status, every command error;
- PSN wrap inside the window, a SACK bitmap with bit 63 set, all
  ``GAP_RANGES`` ranges in use, a pool bank empty;
- the window closed in preempt and in wait mode, a hole sent in each mode,
  the retry limit reached, an RNR wait, a timer expiry of a replaced arming;
- an ECN decrease refused by the interval, a CC increase reaching the peak;
- a departure in the coarse wheel, a schedule shift, several releases due in
  one cycle;
- every ACK request cause, four ACK frames in a row;
- eight walks outstanding, every read tag in use, a write split at 4 KiB;
- a CQ wrap, a CQ overflow, arming with CQEs pending, a masked vector with a
  message pending, an event FIFO overflow;
- a command while busy, a doorbell during initialization, a destroy with
  reads outstanding, a deregister with walks outstanding;
- a second lock forwarded, a dirty line evicted, a full hash bucket.

Parameter corners
-----------------

========================= ================================================
Build                     Runs
========================= ================================================
4,096, 8 ranges, 128 tags every test (the default build)
256, 8 ranges, 128 tags   ``top_smoke``, ``top_gap_exhaustion`` (the layout size)
64, 2 ranges, 32 tags     ``top_smoke``, ``top_gap_exhaustion``, ``top_read_flood``, unit benches
4,096, 2 ranges, 32 tags  ``top_gap_exhaustion``, ``top_throughput`` at 0.5 us latency
========================= ================================================

Lint runs on the default, 256-connection and smallest builds.

Measured targets
----------------

=================================================== ============================= ==================
Target                                              Measured by                   Make target
=================================================== ============================= ==================
release within 48 ns of ideal departure             ``vtr_pacer_tb``              ``make test``
rate within 0.1% over 10,000 packets, no burst      ``vtr_pacer_tb``              ``make test``
above peak
port lateness, reported beside the release figure   ``top_pacing``                ``make test``
timers fire at deadline or one tick later, once     ``vtr_rto_timer_tb``, proof   ``make test``, ``make formal``
100 Gb/s payload both ways                          ``top_throughput``            ``make test``
one 64-byte packet every 6 cycles                   ``top_rx_small``              ``make test``
goodput at least 95% of lossless                    ``top_recovery``              ``make test``
90% line and branch coverage                        all tests in Verilator        ``make coverage``
30 mutants caught                                   mutant table                  ``make mutants``
timing at 333 MHz, routed, equivalent               synthesis and layout          ``make synth``, ``make pnr``
=================================================== ============================= ==================

Status
------

Written so far: the library benches, ``vtr_ctx_store_tb``,
``vtr_rto_timer_tb`` and the retransmission Murphi model. Every other bench,
test, model and proof above is not written yet, and every target above is
unmeasured. :doc:`known_issues` lists them.
