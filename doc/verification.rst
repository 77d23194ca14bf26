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

The top-level bench (``vtr_top_tb``) joins two ``vtr_top`` instances back to
back through the link model, each with its own AXI4 memory model and
AXI4-Lite driver. It holds every top-level test as a module instance, and the
plusarg ``+test=NAME`` picks the one that runs. The others wait without
touching the bench, and a name that the bench does not hold fails at the
first clock. The bench takes ``CONN_COUNT``, ``GAP_RANGES`` and ``READ_TAGS``
as parameters and hands them to both instances, so one compile serves every
test at one parameter set.

- **AXI4 memory** (``dv/bfm``): reorders R data and B responses across IDs,
  programmable latency (1 us by default) and random backpressure on every
  channel, error responses on chosen addresses, and protocol assertions.
- **AXI4-Lite driver**: register reads and writes, the command sequence and
  doorbells, with a check of every response code.
- **Link model**: delay, loss, duplication, reordering, bit flips and ECN
  marking, each with its own rate and seed, and random ``tready`` on the
  transmit side.
- **Frame checker**: every frame on ``m_axis_tx`` is parsed independently
  and its CRC trailer checked by zlib's ``crc32`` over DPI-C, in every
  test. Where the model follows the frames, their headers are checked
  against it too.
- **Frame injection**: scapy writes valid and malformed frames into
  ``dv/tests/cases`` with its generator script beside them, and the bench
  injects them on ``s_axis_rx``.

Every unit has a bench of its own with a model of its neighbours, and the
context store, gap tracker, pacer, timers and placement carry the deepest
ones, which measure their targets over full populations. The library has
small benches of its own. Every bench is self-checking, runs on fixed seeds
from random initial state with assertions on, has a cycle watchdog, and
ends with one ``TEST PASSED`` or ``TEST FAILED`` line. At the top level the
bench's own assertions (link, memory and register port protocol) and every
unit's bound checker run in both instances in every build.

Tests
-----

Top-level tests. They are listed in ``dv/top/tests.tsv`` and run in CI on
the default build unless the table says otherwise:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Checks
   * - ``top_smoke``
     - SEND, WRITE and READ both ways on IPv4 and IPv6, every MTU, host
       memory and CQEs against the model.
   * - ``top_smoke_small``
     - ``top_smoke`` on the smallest build.
   * - ``top_traffic``
     - random SEND, WRITE and READ messages on 16 connections, every page
       size, random MTU, IP version and retransmit mode, backpressure on
       every port.
   * - ``top_traffic_loss``
     - ``top_traffic`` with 1% loss and 1% reordering in both directions.
   * - ``top_traffic_loss_small``
     - ``top_traffic_loss`` on the smallest build.
   * - ``top_smoke_sva``, ``top_traffic_sva``
     - ``top_smoke`` and ``top_traffic`` on a seed of their own. They were
       the only rows with every unit's bound checker compiled in
       (``dv/top/vtr_top_tb_sva.f``), which every top-level row now has.
   * - ``top_read_flood_sva``, ``top_read_flood_small_sva``
     - ``top_read_flood`` on the default and the smallest build with every
       unit's bound checkers, on seed 2, on which the ACK request port's
       checker fired before its fix.
   * - ``top_read_flood_eight_sva``, ``top_read_flood_eight_sva_seed4``
     - ``top_read_flood`` on 8 connections with 168 READs each way, each of
       0 to 1,024 bytes, at 80 to 300 cycles of host latency, on seed 1 and
       on seed 4.
   * - ``top_checker_short_frame``
     - one-beat frames of 14 to 41 bytes (61 on IPv6), each taken and
       dropped once, with no bound checker firing.
   * - ``top_checker_modify``
     - rates and RTO changed over and over while new connections send
       their first WRITEs, with no bound checker firing.
   * - ``top_checker_short_frame_small``, ``top_checker_modify_small``
     - the two checker cases on the smallest build.
   * - ``top_stop_error``, ``top_stop_destroy``, ``top_stop_payload``,
       ``top_stop_receive``, ``top_stop_nak``
     - 32 packets of one connection staged behind A's held stream, then a
       move to error, a destroy, a payload read error, a host write error of
       a WRITE from B, or an access NAK from B. Once the stream moves again
       at most two frames of the connection may leave, and a second
       connection must keep sending.
   * - ``top_registers``
     - reset values, access types, SLVERR rules, ``PARAMS``, an access in
       the first cycle after reset, commands and doorbells during
       initialization.
   * - ``top_registers_small``
     - ``top_registers`` on the smallest build, where ``PARAMS`` reads 64
       connections, 2 ranges and 32 tags.
   * - ``top_commands``
     - every command and every error status, and that a failing command
       changes nothing (checked by query and by traffic).
   * - ``top_wire_format``
     - valid and malformed frames from scapy, one per drop cause, and the
       counter invariant ``RX_FRAMES`` = admitted + ACKs + drops. Two frames
       past the ingress limit check their rule: a padded one (``LENGTH``)
       and a self-consistent duplicate (``OVERFLOW``).
   * - ``top_admission_refusal``
     - SEND before its receive descriptor (RNR and retry), bounds fault in
       mid-message (access NAK, error and flush), CQE order and contents.
   * - ``top_refusal_recreate``
     - a WRITE refused for access at PSN ``r`` leaves B's refusal mark set,
       both ends are destroyed and created again with A's initial PSN at
       ``r + 1``, and the new SEND, WRITE and READ traffic is admitted and
       placed with no ``ACCESS`` drop.
   * - ``top_invalid_nak``
     - one packet in mid-message replaced on the link by a copy with FIRST
       set, so B sends an invalid NAK. A enters error with
       ``REMOTE_INVALID`` and flushes the later messages. Because only an
       access refusal sets a mark, every packet above the refused PSN that
       reached B is placed, and the model checks those bytes.
   * - ``top_read_reorder``
     - two READs swapped on the link, data and completion order.
   * - ``top_read_reorder_responses``
     - the READ_RESPONSE packets of the first of two READs held back until
       the second READ's have arrived.
   * - ``top_read_then_write``
     - READ then WRITE with the ACK ahead of the read data, both complete.
   * - ``top_read_flood``
     - more READs posted at both ends than responder slots, all complete.
   * - ``top_read_flood_small``
     - ``top_read_flood`` on the smallest build, with 32 read tags.
   * - ``top_read_slots``
     - READ_REQUESTs reordered so that later ones arrive first with slots
       nearly full, all complete.
   * - ``top_read_slot_deadlock``
     - built with two responder slots per end: both ends post three READs
       at once, so each admits two, refuses the third with RNR and sends
       both responses above its own refused request. All must complete
       (the READ slot model's counterexample).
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
     - on the smallest build (2 ranges), 8 connection pairs of 256 KiB
       writes each way over a 3,000-cycle link at 10% loss, so a window in
       flight opens more holes than two ranges hold. ``NO_RANGE`` drops are
       counted and every message completes with the model's data.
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
   * - ``top_reset_traffic_a``
     - ``top_reset_traffic`` with instance A reset, held until A has a host
       write burst, a host read and a frame on each stream open at once.
   * - ``top_reset_traffic_small``
     - ``top_reset_traffic_a`` on the smallest build.
   * - ``top_reset_ports``
     - each instance reset alone with no traffic, four times, once for a
       single cycle. A register write and read are cut by the reset's
       edges, and a frame waits on the receive stream. In the first cycle
       after reset a register write, doorbell or command and a register
       read are on the port at once. Until ``INIT_DONE`` no host request, no
       transmit beat and no receive ``tready``. The waiting frame is then
       dropped by ``DST_MAC`` and, once the addresses are programmed, by
       ``UNKNOWN_CONN``. Traffic both ways afterwards.
   * - ``top_reset_ports_small``
     - ``top_reset_ports`` on the smallest build.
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
     - 2,000 64-byte WRITEs on one connection offered one every 6 cycles,
       none dropped, every byte placed.
   * - ``top_rx_small_send``
     - 2,000 64-byte SENDs on one connection into posted receive
       descriptors, one every 6 cycles. Every receive CQE and host byte
       against the model, and the rate of the CQEs as well as the port's.
       The host latency is 100 cycles here, because one connection's cache
       of at most 32 receive descriptors covers only 192 cycles of latency
       at this rate.
   * - ``top_rx_small_send_conns``
     - the same SENDs over 8 connections in turn, at the 1 us host latency.
   * - ``top_rx_small_send_pages``
     - 1,200 SENDs over 8 connections at 1 us, posted 3,000 cycles ahead,
       each connection's receive buffers consecutive in 4 KiB pages of its
       own. Reports the page-table reads.
   * - ``top_rx_small_send_pages_long``
     - the same with 4,000 SENDs.
   * - ``top_rx_small_send_layout``, ``top_rx_small_send_layout_small``
     - 1,200 SENDs over 8 connections at 1 us, posted 3,000 cycles ahead,
       at the default build and the smallest. Each connection's buffers
       follow one another from the region's start, connection 0's first,
       and each starts at a random byte of a line with one free line
       after it, so a run spans about seven 4 KiB pages. The seed draws the
       layout and IPv4 or IPv6. The port must take one SEND every 6 cycles
       after the first 120, with 6 cycles to spare in all. Every SEND must
       be admitted with no RNR NAK, and the receive CQEs must keep the
       pace of ``top_rx_small_send``. A failing run prints the page-table
       reads and the stalls of ``s_axis_rx_tready``.
   * - ``top_rx_small_send_layout_conns16``,
       ``top_rx_small_send_layout_conns32``,
       ``top_rx_small_send_layout_conns32_small``,
       ``top_rx_small_send_layout_conns64``
     - the same layout and judgement over 16, 32 or 64 connections with
       150 SENDs each, IPv4. The read-ahead is 32, 16 or 16 and the region
       1, 2 or 4 MiB, so the credits of all connections stay within the
       1,024 shared receive entries.
   * - ``top_rx_small_send_layout_256``
     - 1,200 SENDs of 256 bytes on one connection at line rate, one every
       10 cycles, into the same layout, so the stream crosses a page about
       every 107 cycles.
   * - ``top_rx_small_send_layout_kib``
     - 1,200 SENDs of 1 KiB over 8 connections at line rate, one every 31
       cycles, in a 2 MiB region. Each stream crosses a page every four of
       its SENDs.
   * - ``top_rx_small_send_layout_tail``
     - the layout rows' load with each connection's first buffer in the
       last 63 bytes of a page, and every buffer that reaches into a new
       page moved back to start in the last 63 bytes of the page before.
   * - ``top_rx_small_send_layout_reverse``
     - the layout rows' load with the connections' runs in reverse order.
       Line rate here is 300 bits a cycle, counting 24 bytes of FCS,
       preamble and gap with each frame.
   * - ``top_rx_refill_6``, ``top_rx_refill_8``, ``top_rx_refill_12``,
       ``top_rx_refill_16``
     - 6, 8, 12 or 16 connections at a read-ahead of 64, in four rounds of 64
       posted receive descriptors each, 8,000 idle cycles and 64 SENDs each,
       one every 6 cycles. Receive ring reads are counted per slot at host
       memory. Every posted descriptor must be read in the idle cycles and
       none read twice there, reads again must not outnumber the entries
       freed, no slot outside the posted ones may be read, and no SEND may
       get an RNR NAK. With 16 connections the credits fill the 1,024
       shared entries exactly. The first two rows place the connections 16
       indices apart, the others draw them at random.
   * - ``top_rx_mixed``
     - 2,000 64-byte packets on one connection, one every 6 cycles, in
       groups of a WRITE, a READ_REQUEST of the bytes that WRITE wrote, a
       SEND and a second WRITE. Each READ_RESPONSE must carry the new bytes,
       each SEND must land in its own buffer with its CQE, and the final ACK
       and query must show every PSN. The bench acknowledges the
       READ_RESPONSE packets and, as a sender must, waits and resends after
       an RNR NAK.
   * - ``top_ack_rate``
     - 2,000 64-byte WRITEs on one connection, one every 6 cycles, without
       ACK_REQ and with ``ACK_COALESCE`` at 1. Every ACK frame at the port
       is checked (forward only, no bitmap, bytes landed before it) and
       their rate is reported.
   * - ``top_ack_rate_conns``
     - ``top_ack_rate`` over 8 connections in turn. A request then never
       has to merge with an earlier one of its connection if the ACK path
       keeps up with one request every 6 cycles, so at least 98% of the
       packets must get an ACK frame of their own.
   * - ``top_recovery``
     - 8 connections of 8 KiB writes, 0.1% loss and 1% reordering, goodput
       against the same load without loss.
   * - ``top_recovery_tail``
     - the ``top_recovery`` load with no random loss, losing only the last
       packet of the last message of one connection, which no later packet
       shows as a hole. It reports the cost of the loss and fails if the
       sender counts a timeout, because the tail-loss probe must recover
       it first.
   * - ``top_recovery_throughput``
     - the ``top_throughput`` load (64 connections of 64 KiB writes both
       ways, 4 KiB MTU, 1 us latency, random backpressure) at 0.1% loss and
       1% reordering, goodput against the same load without loss.
   * - ``top_pacing``
     - 1,024 paced connections end to end with a 1 KiB MTU, averages spread
       evenly from 0.0195 to 0.156 Gb/s (90 Gb/s in all), peaks a quarter
       above them and bursts of four packets. Release lateness from the
       statistics, each connection's rate at the release within 0.1% over
       every packet it sends, and the peak's leaky bucket at the release.
       Reports the ideal schedule's densest span beside the stream's drain.
   * - ``top_pacing_64``
     - ``top_pacing`` with 64 connections, averages from 0.1 to 1.99 Gb/s
       (66.9 Gb/s in all).
   * - ``top_enable``
     - ``ENABLE`` never written after reset, then cleared in the middle of
       a long WRITE: the release lateness histogram does not move while it
       is clear, no data frame leaves apart from frames released before the
       clear, and work posted meanwhile completes once it is set.
   * - ``top_desc_read_error``, ``top_desc_read_error_once``
     - one to four send descriptors whose reads are answered SLVERR or
       DECERR, on every read or on the first one only. Each descriptor
       completes once in ring order, the first with ``HOST_ERROR`` and the
       rest ``FLUSHED``, and is covered by at most two reads. CQEs of
       descriptors never returned carry zero work id, byte count and opcode,
       and no further CQE comes in the next 10,000 cycles.
   * - ``top_probe_first``
     - the first and only packet of a new connection (RTO 40 ticks), a
       WRITE of 0, 1, 700 or 1,024 bytes, lost on the link. The probe sends
       it again 9 to 14 ticks after it left, with no timeout.
   * - ``top_rnr_resend``, ``top_rnr_resend_8``
     - 4-packet (8-packet) SENDs refused with RNR at packet spacings of 40 to 220
       cycles. Every PSN sent before the wait ends, and not selectively
       acknowledged, is sent again right after it.
   * - ``top_admission_causes``
     - a WRITE with a wrong key tag at offset 5 and a SEND with no receive
       descriptor at offset 17, each rebuilt on the link from the sender's
       own packet, are refused as ``ACCESS`` and ``RNR``, not ``INVALID``.
   * - ``top_host_errors``
     - error responses to a payload read, a descriptor read, a page walk,
       a placement write and a CQE write. ``HOST_ERRORS`` equals the error
       beats of R and the error B responses on each host port.
   * - ``top_release_count``
     - one connection posting, draining and posting again, four times. The
       release lateness bins add up to the data frames sent.
   * - ``top_coalesce_duplicate``
     - ``ACK_COALESCE`` 2, a packet, its duplicate and the next packet, none
       with ACK_REQ. The duplicate gets an ACK and the next packet none.
   * - ``top_pace_pages_1``, ``top_pace_pages_2``
     - one paced connection whose WRITEs read sources of their own from
       4 KiB pages (2 MiB pages in ``top_pace_pages_1_large`` and
       ``top_pace_pages_2_large``). The first is bursty with a 20-cycle host and every
       packet acknowledged within about 30 cycles, the second runs 50 Gb/s
       with 4 KiB packets at 1 us. Release lateness bins 5 to 7 must stay
       empty, and the data frames on the wire must carry the average within
       0.1% over whole bursts.

Unit tests:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Bench
     - Checks
   * - ``vtr_ctx_store_tb``
     - snapshots, locks, forwarding of a second lock, eviction of dirty
       lines, generation mismatch, writebacks at either port, a lock
       waiting beside its own client's writeback and a configuration
       snapshot taken with it, against a record model.
   * - ``vtr_gap_tracker_tb``
     - verdicts, ranges and SACK snapshots against a model, one packet per
       6 cycles with ranges open, pool exhaustion.
   * - ``vtr_pacer_tb``
     - 1,024 connections at up to 90% of line rate: release lateness, rate
       over 10,000 packets, peak conformance, late-release schedule shift,
       mid-burst rate change, and the release rate from one crowded fine
       slot (``pacer_walk``).
   * - ``vtr_rto_timer_tb``
     - all 4,096 connections armed, all in one tick, restarts racing
       deadlines, backoff, fire tick against deadline, exactly once per
       arming. The ``_probe`` rows add the tail-loss probe and the RTO
       deadline that follows it, including a probe popped late.
   * - ``vtr_placement_tb``
     - region checks, page walks, splits at page and 4 KiB boundaries,
       deregister with walks in flight, transmit check and admission rates,
       the transmit check rate when every check misses, walk host errors on
       transmit checks, SEND buffer streams over more pages than the
       translation cache holds, a transmit stream over 4 KiB pages, and
       transmit checks beside receive traffic.
   * - library benches
     - FIFO, skid buffer and arbiter handshakes and ordering.

Models and proofs
-----------------

- ``dv/murphi/retransmit.m`` models one direction of the retransmission
  protocol with 3-bit PSNs over a channel that loses, duplicates and
  reorders, with the write fence and both retransmit modes. It checks the
  window, that the cumulative PSN never passes the responder, that retired
  messages have landed, and deadlock. ``make model`` runs it outside CI.
- ``dv/murphi/ctx_pipeline.m`` models the context store's locked
  read-modify-write pipeline (:doc:`models` says what it leaves out).
- SymbiYosys proves the gap tracker and the timer wheel at small sizes
  (``make formal``, a CI step), as bounded proofs whose depths
  :doc:`known_issues` gives.

``make formal`` runs ``scripts/run_formal.py`` on every ``.sby`` file under
``dv/formal``. It runs each task that the file runs by default (those
marked ``default``, or else those above a ``--`` line), one SymbiYosys call
a task, under ``FORMAL_TIMEOUT`` (3,600 s). A task passes only when
SymbiYosys ends with ``DONE (PASS, rc=0)``. Its line then gives what was
shown, for a bounded task the depth (``bounded, depth 34``). An
undecided task (``UNKNOWN`` or ``TIMEOUT``), an error, a missing ``DONE``
line, an unknown mode or a time-out fails. ``FORMAL_TASKS=all`` also runs
the tasks that are not run by default, such as the timer wheel's unbounded
attempt and the cover tasks. Those are outside CI.

Port proofs
-----------

Three more proofs check the ownership and ordering rules of the context
store, the host port and the completion unit at their ports, from the
specification and the units' design notes alone. Each harness under
``dv/formal`` drives the unit's inputs freely within the protocol that its
clients must keep (assumptions) and checks the rules with immediate
assertions and small tracking registers. Every task is a bounded model check
with abc's ``bmc3``. ``make formal`` runs the default tasks (``bmc``, and
``forward`` for the context store). The ``reach`` task of each proof
expects its assertion to fail, which shows that the case the rules are about
lies within the depth, and is run by hand.

============================ =================================== ===== ======================
Task                         Size                                Depth Result
============================ =================================== ===== ======================
``ctx_store`` ``bmc``        4 clients (2 active), 2             10    no failure, 10.3 min
                             connections, 2 lines, 2 response
                             entries
``ctx_store`` ``forward``    the same, generations matching, no  13    no failure, 16.1 min
                             configuration records
``ctx_store`` ``reach``      as ``forward``                      13    witness at step 12
``host_port`` ``bmc``        8 read tags                         17    no failure, 25.3 min
``host_port`` ``reach``      8 read tags                         17    witness at step 15
``completion`` ``bmc``       2 CQs of 16 entries, 2 vectors,     26    no failure, 21.9 min
                             4-cycle tick
``completion`` ``reach``     the same                            26    witness at step 24
============================ =================================== ===== ======================

The times are wall-clock times of one ``sby`` run each on the shared
machine at a load average of about 130 on 8 cores, with several proofs and
simulator builds running at once. At a load average near 80 the completion
proof had passed step 25 after 207 s of solver time. No proof was timed on
an idle machine.

The context store proof asserts:

- no request is accepted before ``init_done``, and at most one per cycle;
- every response answers a snapshot or lock of its own client, in order, and
  no client has more than ``RESP_DEPTH`` of them outstanding;
- a lock answered without a mismatch names a record that no other client
  holds or is being granted, from the cycle the answer is shown until the
  holder's writeback or release is accepted;
- a lock of the watched record (a free constant) returns the value of the
  last accepted writeback, so a second lock waiting behind a holder is
  answered with the holder's written-back value;
- a snapshot of the watched record returns its value at acceptance, and
  every snapshot is answered by the time its client has shown
  ``m_rsp_ready`` for three cycles more than the responses queued ahead of
  it, whatever locks are held.

Clients 0 and 1 send requests and clients 2 and 3 stay idle, because with
four active clients step 11 had not finished after six minutes. The
``forward`` task also keeps every generation at zero and leaves out
configuration records. A lock answered after a writeback of the watched
record first appears at step 12, beyond the depth of ``bmc``. Clients
keep the rules of the design note: no lock of a record they hold or have
asked for, writebacks and releases only of records they hold, and no lock or
release of a configuration record. Writeback data is free in bits
1:0 and zero above, the generation is free in bit 0, and requests hold
until accepted. The harness ties every writeback port off, so the proof
covers writebacks at the request port only. The writeback port is checked
in simulation (``ctx_store_overlap``, ``ctx_store_overlap_config`` and the
random rows).

The host port proof asserts:

- nothing is accepted or issued before ``init_done``;
- an ARID is below ``READ_TAGS`` and never names a read in flight (issued,
  last R beat not yet taken);
- every bus read comes from one client request that has not been issued
  before, with ``arlen`` for its byte count;
- payload reads never hold tags 0 to 3, descriptor reads never 2 or 3 and
  walk reads never 0 or 1;
- every R beat shown to a client carries a cookie of that client's read
  issued on the bus, and its last beat is shown only after the last bus beat
  of that read, once;
- the write ID of every AW is its client, and B responses reach the client
  of their ID in bus order, with the error bit of each.

Client addresses carry the client and cookie in bits 63:54 and are 4 KiB
aligned, data is zero, a cookie is not reused while its read is open, and
writes are one to four beats. The memory answers only tags in flight, with
the beat count of the burst, never returns EXOKAY, and sends B only for an
ID that has an AW on the bus.

The completion proof creates both CQs on vector 0 (moderation count 1, no
moderation time) and unmasks vectors 0 and 1, then posts CQEs on both
channels to either CQ, rings one arm doorbell on CQ 0 and raises event
requests on vector 1. It asserts:

- CQEs of one CQ and one channel are written in posting order, and no CQE
  is written that was not posted;
- an event message is issued only after the B responses of every CQE
  posted before its request was taken, and no such CQE is written after it;
- the message of CQ 0 is issued only after the B responses of the CQEs of
  CQ 0 posted before its arm doorbell, and no such CQE is written after it;
- no message appears on a vector with nothing to announce, and every
  command of the set-up completes with status 0.

At most one event request is open at a time, and B responses come only for
writes whose AW and W have both been taken.

The same rules run as concurrent assertions in ``vtr_ctx_store_props``,
``vtr_host_port_props`` and ``vtr_completion_props``, bound into the units'
benches, on every row of ``make test T='ctx_store_|host_port_|completion_'``
in both simulators. They track every record, tag and CQE instead of a
watched one. The host port checker matches a bus read to its client by
address and length. The completion checker judges a message only when its
vector is unambiguous: a vector that no CQ uses, after an event request, or
the vector of exactly one CQ with no event request open, against the oldest
arming since the last message. It prints how many messages it judged.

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
- 32 walks outstanding, every read tag in use, a write split at 4 KiB;
- a CQ wrap, a CQ overflow, arming with CQEs pending, a masked vector with a
  message pending, an event FIFO overflow;
- a command while busy, a doorbell during initialization, a destroy with
  reads outstanding, a deregister with walks outstanding;
- a second lock forwarded, a dirty line evicted, a full hash bucket.

Parameter corners
-----------------

The testbench covers 64 to 4,096 connections, 2 to 8 gap ranges and 32 to
128 read tags. The top-level bench is built at both ends of all three ranges
at once, each time with every test module (``TEST_SET=0``), and every
top-level test runs in both simulators:

========================= ==================================================
Build                     Top-level runs
========================= ==================================================
4,096, 8 ranges, 128 tags every test without a ``_small`` suffix except
                          ``top_gap_exhaustion``
64, 2 ranges, 32 tags     ``top_registers_small``, ``top_smoke_small``,
                          ``top_traffic_loss_small``, ``top_gap_exhaustion``,
                          ``top_read_flood_small``,
                          ``top_reset_traffic_small``, ``top_reset_ports_small``
========================= ==================================================

``TEST_SET=1`` builds the short set alone (``top_registers``,
``top_wire_format``, ``top_destroy_reads``, ``top_deregister``,
``top_smoke`` and ``top_traffic``), and a larger value builds one test
module alone, by the group number that ``vtr_top_tb`` gives it. Neither is
used by the manifests. They serve a quick local build or a row that needs a
parameter set of its own.

The context store, gap tracker, pacer, timer and ACK engine benches also run
at small sizes of their own. Lint runs on the default, 256-connection and
smallest builds. The 256-connection layout size and mixed corners (such as
4,096 connections with 2 ranges) are not simulated at the top level.

Builds and runs
---------------

``make test`` runs ``scripts/run_tests.py`` over every ``dv/**/tests.tsv``,
in Verilator and in the team simulator at once. A manifest row names the
test, its top and file list, seeds, time-out, DPI-C sources,
plusargs, the module that starts from random two-state values, and the top
parameters. Rows that agree on top, file list, C sources and parameters
share one build:

- Verilator compiles each shared build once and runs every seed of every
  test on that binary. With ``COVERAGE=1`` (the default) every build counts
  lines and branches of the RTL, and every run writes its own
  ``seed<N>.dat`` under ``build/test/verilator``, which ``make coverage``
  merges. The bench files carry no coverage points (``dv/coverage.vlt``).
- A Verilator build folder is kept from one call to the next, so Verilator
  and make redo only what changed, and a call that changes only the seed or
  the test builds nothing. Verilator's command line holds ``-j``, so a call
  with another ``JOBS`` verilates again. Where ccache is installed, every
  compile goes through it (``OBJCACHE``), with its cache in
  ``build/ccache``, so benches and mutant copies share the objects that
  did not change, such as Verilator's own library.
- The team simulator's hook (``tools/sim_run.sh``) compiles each shared
  build once on its own (``--compile-only``) to check it, then compiles
  again in every run. Its batch mode compiles once for many runs, but not
  with the random two-state start of ``vtr_top``, and the two-instance bench
  compiles in about 1.5 s, so we keep one call a run.
- A build that fails or times out fails each of its tests by name, in that
  simulator. Nothing is skipped.
- A row may name the one simulator it runs in (the last column), and the
  runner lists such tests at its start. Every top-level row names both.

Every top-level row starts from a random state in both simulators.
Verilator builds with ``--x-initial unique`` and every run gets
``+verilator+rand+reset+2`` with the row's seed, and the team simulator
starts ``vtr_top`` in random two-state values drawn from the seed. The
team simulator's option takes every register and memory word below the
named module, and a probe of two nested modules gave other values with
another seed. The runner refuses a row of ``dv/top/tests.tsv`` that does not
name ``vtr_top`` as its DUT module, and ``make regress`` keeps the module
when it replaces the seeds.

There is one Verilator build of the two-instance bench per parameter
corner, and it serves every top-level row of that corner: the tests, the
coverage and the bound checkers. Verilator copies a task into every call,
so the environment marks each of its tasks ``no_inline_task``, and the
runner gives ``vtr_top_tb`` options of its own (``VERILATOR_BENCH_OPTIONS``
in the runner): ``-Wno-IMPURE``, because those tasks reach into the
instances, and ``-fno-access-control`` for the C++ compiler, because
Verilator emits the forked branches of such a task as private members.
Most of the C++ is the design, shared by both instances. The runner splits
it into about 150 small files (``--output-split``, ``--output-split-cfuncs``),
and make compiles each on its own with ``JOBS`` jobs. Grouping is turned off
(``--output-groups 0``). Left to itself, Verilator joined the files into one
unit a build job (3 units at ``-j 3``), and asked for 9 groups at ``-j 3``
it made 9. Only at ``-j 8`` with 24 groups did it leave them as they were.
With grouping off, verilation gave 147 files at ``-j 3``. The C++ is
compiled at ``-O1`` and the code that runs once at ``-O0``.

Two Verilator behaviours constrain how bench processes are written:

- Verilator applies one process's nonblocking assignments to a signal in
  source order, not in the order they ran. Where a process can assign a
  signal twice in one time step, the assignment that must win is placed
  below the other in the source. The AXI4-Lite driver drops its outputs at
  the top of its server loops for this reason.
- A local named in a ``wait`` condition is kept as one static copy, which
  concurrent calls of the task share. A task that can run more than once at
  a time waits on module variables alone and tests its locals in a loop
  around the wait.
- An argument or local that the branches of a fork inside a task read is
  kept as one copy too, so a second call of the task running at the same
  time overwrites the first call's copy. A client that runs two streams at
  once, such as an overlap client of the context store bench, runs them as
  two processes in a generate scope of its own, not as a task that forks.

The build of the default corner, with coverage and every checker, took
1,113 s of wall time and about 700 s of CPU on the shared 8-core machine at
a load average of about 40, verilation included (``make test
T='^top_smoke$' SIM=verilator JOBS=8``, timed with ``/usr/bin/time``, whose
CPU figure also holds the two ``top_smoke`` runs of about 20 s each).
Its largest process held 0.65 GB. The CPU time is what counts on a CI
machine of its own: about a minute of verilation on one core, then about
650 CPU seconds over 8 compile jobs, so between three and four minutes in
all. The 2,380 s and 1,387 s of the last CI run, and the 1,154 to 1,513 s
that builds without coverage took before the split, came from the load
around them.

Jobs wait in one queue, largest first by their time-outs, so the two-instance
builds start first and their runs follow as soon as each build is done.
``JOBS`` sets how many jobs run at once. The two-instance builds run one at
a time, each with ``JOBS`` compile jobs, and a small bench gets half of
``JOBS``. The builds and runs of the rows with the longest time-out
(``top_pacing`` and ``top_pacing_64`` in a full call) keep the runner's own
priority, and every other job starts at niceness 10. The longest path then
gets a core whenever it wants one, and the other jobs fill the cores around
it. Every result line and build note gives the job's CPU time beside its
wall time.

A run passes only with exit status 0, exactly one ``TEST PASSED`` and no
failure message. Every top-level test has a cycle watchdog (``+max_cycles``,
3,000,000 cycles unless its row sets more) that fails it, and a time-out in
its row, set so that the watchdog fires first in both simulators. The
time-out counts the CPU seconds of the simulator, which the kernel enforces
(``prlimit --cpu``), and the team simulator's runs get 120 s more for their
compile. The wall clock stops a run at three times its time-out. Either
fails the run. Counting CPU seconds keeps load and a lower priority from
failing a run that passes alone, which is how earlier CI runs on the shared
machine lost rows and mutants. ``dv/known_failing.tsv`` lists the tests that
fail on the design as it stands, per simulator where they differ, each with
what it saw. They run and are reported as XFAIL, and a listed test that
passes is reported as XPASS.

Continuous integration
----------------------

``.ci/run`` installs its packages (zlib, ccache and scapy) and calls ``make
ci``, which runs six steps: lint, test, elab, coverage, formal and mutants.
Every step runs whatever another gave, under a time-out of its own, and
prints a PASS, FAIL or XFAIL line for each check and then one ``STEP`` line
with its exit status and wall time. ``.ci/run`` counts the lines, fails a
step that never printed its ``STEP`` line or that failed without naming a
check, prints how long ``make ci`` ran, and closes with ``N passed, N
failed``. A check that times out, crashes or reads a line it cannot parse
prints a FAIL line of its own, and a step stopped by its limit fails by its
``STEP`` line. ``make ci`` itself has 6,900 s, inside the 120 minutes that
CI allows.

The test step starts first, with every job, because the Verilator build of
the two-instance bench and ``top_pacing`` after it are the longest path.
Lint, elab, formal and mutants start beside it with three jobs each
(``CI_SIDE_JOBS``) at niceness 5 (``CI_SIDE_NICENESS``), between the test
runner's longest path (0) and its other jobs (10). Coverage starts when the
test step ends, and only merges and reports what the test runs wrote. Each
step prints its lines together when it ends.

========= ========================================= ==========
Step      Checks                                    Time-out
========= ========================================= ==========
lint      Verilator ``-Wall`` and slang, 3 builds,  2,400 s
          ``JOBS`` checks at once
test      every row in both simulators              6,300 s
elab      the elaboration rules of synthesis        600 s
coverage  every unit and the whole RTL at 90%,      600 s
          every cover statement reached
formal    every default task of every proof, in     5,400 s
          parallel
mutants   every enabled row of the mutant table,    5,400 s
          longest test first
========= ========================================= ==========

CI time
~~~~~~~

The last ``.ci/run`` on main took 4,832 s on the shared machine, which
other work loaded for its first 48 minutes. Its Verilator builds of the
two-instance bench took 2,380 s and 1,387 s, ``top_pacing`` ran in
Verilator for most of an hour after the first, and beside the test step
lint took 687 s, formal 2,480 s and mutants 3,349 s. We then measured the
parts below, each alone, on the same machine at a load average of 40 to 50
from the rest of the team. Wall times on that machine mostly measure the
load, so each part also gives its CPU time, read with ``/usr/bin/time`` or
from the runner's own lines.

.. list-table::
   :header-rows: 1
   :widths: 30 22 22 26

   * - Part
     - Before
     - After
     - Measured by
   * - Lint, 6 checks
     - 687 s, one at a time (last CI run)
     - 140 s wall with 3 at once, 45 s CPU in all
     - ``make lint JOBS=3``
   * - Default corner of the two-instance bench, coverage and every
       checker
     - 2,380 s (last CI run)
     - 1,113 s wall and about 700 s CPU alone, with the same options
     - ``make test T='^top_smoke$' SIM=verilator JOBS=8``
   * - Small corner of the two-instance bench, coverage and every checker
     - 1,387 s (last CI run)
     - 1,003 s wall and 616 s CPU, at ``-j 3`` in 3 groups, before grouping
       was turned off
     - ``make test T='...' SIM=verilator JOBS=3`` on the small-corner rows
   * - ``cc`` bench, called again with nothing changed
     - a full build (64 s wall, 30 s CPU), because the runner cleared its
       folder
     - no build (0 s)
     - ``make test T='^(lib_fifo|cc_floor)$'`` twice
   * - ``cc`` bench into an empty folder
     - 64 s wall, 30 s CPU
     - 2 s with the cache warm
     - the same, after removing ``build/test``
   * - Seven mutants (``m005``, ``m006``, ``m015``, ``m016``, ``m025``,
       ``m026``, ``m028``) over three benches, 3 at once
     - 727 s wall, 822 s CPU, at ``-Os`` without ccache
     - 184 s wall, 240 s CPU, at ``-O0`` with ccache starting empty, the
       same seven caught (ccache alone: 653 s wall, 794 s CPU)
     - ``scripts/run_mutants.py --only ... --jobs 3``
   * - The mutant step, 32 rows
     - 3,349 s (last CI run, beside the test step)
     - 510 s wall and 1,082 s CPU alone, 31 caught and ``m033`` survived
       as waived
     - ``make mutants JOBS=3``

A mutant's run is short and its build is most of its cost. The ``csr``
bench took 203 s of CPU to build at ``-Os`` and 55 s at ``-O0``, and its
run 0.1 s against 0.3 s, so ``make mutants`` compiles unoptimized. The
cache saves little inside one CI run, which starts with it empty, because a
mutant changes the bench's largest C++ file. Its gain is in the calls after
the first. The CPU time of the rest of the work, which these changes do not
alter, was:

.. list-table::
   :header-rows: 1
   :widths: 50 26 24

   * - Work
     - CPU
     - Measured by
   * - Every unit row in Verilator with coverage, 38 builds and 242 runs
     - 2,931 s (2,681 s wall at ``JOBS=2``)
     - ``make test T='^(?!top_)' SIM=verilator JOBS=2``
   * - The 47 default-corner top-level runs in Verilator other than the two
       pacing rows
     - 1,893 s in all, 4 to 321 s a run
     - the runner's run function, on the build above
   * - ``top_traffic``, two seeds, in the team simulator
     - 56 and 59 s, against 19 and 18 s in Verilator
     - ``make test T='^top_traffic$' SIM=sim``
   * - 71 unit runs of the ``cc``, ``csr``, ``pacer``, ``completion`` and
       ``tx_builder`` rows in the team simulator
     - 150 s in all, 0.1 to 14 s a run
     - ``make test T='^(cc|csr|pacer|completion|tx_builder)_' SIM=sim``
   * - ``top_pacing`` and ``top_pacing_64`` in Verilator
     - ``top_pacing_64`` passed in 1,182 s (2,584 s wall), and
       ``top_pacing`` failed as listed in 1,968 s (5,155 s wall)
     - the runner's run command, by hand

On a CI machine of its own, the longest path is the default corner's build
(three to four minutes, see above) and then ``top_pacing`` in Verilator,
which needed 33 minutes of CPU, so a run takes at least 37 minutes. The work beside it adds up, from the figures above, to about:

- 9,900 CPU seconds in Verilator: the unit rows (2,900 s), the two builds
  of the two-instance bench (1,300 s), the 47 other default-corner runs
  (1,900 s), the 7 small-corner runs (600 s), and the two pacing rows
  (3,150 s). The build and runs of
  ``top_init`` were not measured.
- 8,000 CPU seconds in the team simulator, taking its top-level runs at
  three times their Verilator time, as for ``top_traffic``, and its 244
  other runs at the sample's mean of 2.1 s. Its pacing rows were not
  measured.
- 1,100 CPU seconds of mutants (``make mutants`` took 1,082 s).
- Formal, not measured alone here apart from the host port's task (32 s).
  The 2,480 s that it took with three jobs in the last CI run bounds it at
  about 7,400 CPU seconds.
- Lint (45 s) and elab (93 s in an earlier CI run).

That is 19,100 to 26,500 CPU seconds, or 40 to 55 minutes on 8 cores if
the CPU times measured here hold on an idle machine. They were taken at a
load average of 40 to 50, which inflates them somewhat, so we expect a run
to take 40 to 55 minutes, with ``top_pacing`` close to the longest path. The half hour that the
requirements aim at needs a shorter ``top_pacing`` in Verilator and less
work in all, not only a better schedule. The largest blocks are the team
simulator's top-level runs, the pacing rows and formal. This estimate has
not been checked by a run of ``.ci/run`` on an idle machine.

Measured targets
----------------

The pacing targets are split between two benches. ``vtr_pacer_tb`` drives
the pacer alone with 1,024 connections at up to 90% of line rate and
measures each rate over 10,000 packets, peak conformance and the release
lateness of every packet, because it sees each release. ``top_pacing`` runs
the target's load through both instances, 1,024 connections whose averages
sum to 90 Gb/s, for about 2,000,000 cycles after setup, so each connection
sends about 12 to 110 packets, not 10,000. ``top_pacing_64`` runs 64 faster
connections over the same span, with about 70 to 1,400 packets each.

The release is not seen at any port of the top, so the test watches the
pacer's release handshake and the builder's report inside instance A, and
pairs each release that reports bytes with the next data frame of its
connection on ``m_axis_tx``. Every frame must leave at or after its release
and carry the bytes of its report. The test also counts the cycles in which
the builder held a release off. The rate at the release is taken from the
first packet to the first packet of the last whole burst, and must be within
0.1% of the programmed average. The peak is checked on the releases with the
specification's leaky bucket and its 16-cycle tolerance. The RTO of every
paced connection is set near its largest, because a burst of four packets
of a slow connection stays below ``ACK_COALESCE``, so its ACK waits for the
next burst, and a timeout would resend frames that the rate counts.

Release lateness is checked from the histogram over the whole run, start-up
included, and port lateness is reported beside it. The statistics are not
cleared, so the counter checks at the end of the test still hold. The test
also computes every connection's ideal departures from its programmed rates,
starting at its first release, and reports the most that fall due in any
1,000 and 10,000 cycles beside the stream's drain of one 1,118-byte frame
every 18 beats, the backlog that the schedule leaves at that drain, the
lateness that a pacer releasing one connection a cycle cannot avoid on that
schedule, and the most data frames the port sent in any 1,000 cycles.

=================================================== ============================= ==================
Target                                              Measured by                   Make target
=================================================== ============================= ==================
release within 48 ns of ideal departure             ``vtr_pacer_tb``              ``make test``
rate within 0.1% over 10,000 packets, no burst      ``vtr_pacer_tb``              ``make test``
above peak
release lateness, rate within 0.1% and peak at the  ``top_pacing``,               ``make test``
top                                                 ``top_pacing_64``
port lateness, reported beside the release figure   ``top_pacing``                ``make test``
timers fire at deadline or one tick later, once     ``vtr_rto_timer_tb``, proof   ``make test``, ``make formal``
100 Gb/s payload both ways                          ``top_throughput``            ``make test``
one 64-byte packet every 6 cycles                   ``top_rx_small``,             ``make test``
                                                    ``top_rx_small_send``,
                                                    ``top_rx_small_send_conns``,
                                                    ``top_rx_small_send_layout``,
                                                    ``top_rx_mixed``
ACK frames at one request per packet                ``top_ack_rate``,             ``make test``
                                                    ``top_ack_rate_conns``
goodput at least 95% of lossless                    ``top_recovery``,             ``make test``
                                                    ``top_recovery_throughput``
90% line and branch coverage                        all tests in Verilator        ``make test``,
                                                                                  ``make coverage``
30 mutants caught                                   mutant table                  ``make mutants``
timing at 333 MHz, routed, equivalent               synthesis and layout          ``make synth``, ``make pnr``
=================================================== ============================= ==================

Line and branch coverage
------------------------

``make coverage`` merges the data of every Verilator run of ``make test``
(unit and top-level alike, failing runs included) and writes lines and
branches per RTL file, per unit and in all to ``build/coverage/summary.txt``.
Verilator places one line point per statement block. Branches are the if,
else, case and condition arms, each counted once over every instance of its
module. Each unit (a folder under ``rtl/``, the top file on its own) and the
whole RTL must reach 90% of lines and of branches, and each is one check.

``dv/coverage_exclusions.tsv`` lists what is left out, by file and the text
of the line, each with its reason. The text is compared with white space
folded and must match exactly one line of the file, so a row follows its
line when the file changes and fails the step when the line is gone or
repeated. A row with no reason, or one that names a file that does not
exist or that no run covered, fails the step too. It holds the two row
guards of ``vtr_ram_1r1w`` for a depth that is not a power of two, which
are never false because the bound checker asserts every address below the
depth.

The cover statements of the bound checkers are counted over every instance
and run, and each one never reached fails. Most cover points of the test
plan above are checked by the tests themselves (a counter or a model
event that the test requires) and are not cover statements, so this report
does not list them.

We merged every unit row and every run of the two-instance bench in
Verilator, 298 runs (``make test T='^(?!top_)' SIM=verilator``, the
top-level runs on each corner's build, then ``make coverage``). Only
``top_init`` was left out. Every unit passed:

=========== ====== ========
Unit        Lines  Branches
=========== ====== ========
ack_engine  100.0% 99.3%
cc          100.0% 98.2%
completion  99.6%  97.4%
csr         99.6%  99.3%
ctx_store   100.0% 100.0%
gap_tracker 100.0% 100.0%
host_port   100.0% 100.0%
lib         100.0% 100.0%
pacer       99.6%  99.5%
placement   99.7%  98.4%
rto_timer   100.0% 100.0%
rx_parser   100.0% 98.4%
tx_builder  99.3%  98.8%
vtr_top     100.0% 100.0%
wq_fetch    99.8%  98.5%
all RTL     99.8%  99.0%
=========== ====== ========

Of the 39 cover statements, 37 were reached. The two that were not are in
``dv/coverage_known.tsv`` (see :doc:`known_issues`).

Seed sweeps
-----------

``make regress`` runs every row over seeds 1 to 50, and every top-level row
over seeds 1 to 10, in place of the manifests' seeds (``REGRESS_SEEDS``).
It runs in the team simulator unless ``SIM`` is given, writes to
``build/regress`` and is not a CI step. A seed that fails is added to its
row once the fault is fixed. Every row counts as random here, because
every bench draws its stimulus, backpressure or start state from the seed.

We ran ``make regress JOBS=3`` once, in the team simulator, while the
whole team kept the shared 8-core machine at a load average of 110 to 130.
The first call started with the longest rows and was stopped after 40
minutes with no result, because three ``top_pacing`` seeds held every job.
The runner now starts the shortest rows first. We stopped it after about 90 minutes, when it had run 3,247 seeds of 66
unit rows, with these failures:

- ``ctx_store_random_few`` seed 24: ``FAIL cycle 4513: client 2 lock rec
  2 conn 2 data ..., expected ...``. This was the only data mismatch. The
  77 of the summary line are generation mismatches, which the line now
  calls so. The fault was in the bench's model, which expected a lock
  refused for its generation to return the record as it stood when the
  answer was taken. Such a lock holds nothing, and here another client
  locked and wrote back the record while the refused answer waited behind
  response backpressure. The store returned the record as it stood when
  the lock took effect, which is the order of acceptance that the store's
  rules give, and the model now takes that value (see
  :doc:`arch/ctx_store`).
- ``csr_commands`` seed 32: ``FAIL at 233710: the bucket fill did not end
  as planned``. The fill creates the three CQs it needs first, and the
  completion unit model refused the create of CQ 2 (its random refusal of
  one CQ command in ten), so every connection create of the fill ended
  with error 3 and the bucket never filled. The fill now repeats a refused
  CQ create until the CQ exists. Seeds 1 to 60 of the register block's rows
  then found ``csr_registers`` seeds 54 and 56 (``register 01c4 reads
  00000403, expected 80000400``). The bench reads busy after starting a
  query that needs one context read, with the units' ready at 2%, and the
  query had already ended. The units now hold ready low until busy has
  been read.
- ``gap_tracker_ranges2`` seeds 22, 32 and 37: ``FAIL traffic missed a
  basic case``, the bench's own check that the random traffic reached
  every scenario it counts (accept, duplicate, range opened and closed,
  abort, PSN wrap, query, stale), with no data mismatch reported. The case
  missed was the PSN wrap. A connection crosses it only if it starts within
  150 PSNs of the wrap and gets that far before it is created again, and
  with two ranges at 20% loss some seeds have no such connection. Every
  run of the bench but the rate check now ends with a directed phase that
  creates one connection at most 8 PSNs short of the wrap and drives it
  across.
- ``pacer_small_rates`` seeds 1, 2 and 3: killed at the 240 s limit with no
  output. They were the first runs of the sweep, at the peak of the load,
  and the other 47 seeds passed in 28 to 143 s. Run again in the second
  call below, the three passed in 30 s together, so the time-outs were the
  load's.
- ``wq_fetch_rate`` failed on every seed, as listed.

The ``ctx_store_random_few``, ``csr_commands`` and ``gap_tracker_ranges2``
failures were faults of the benches' model or stimulus, fixed as above, and
their seeds are now rows of the manifests. No top-level row had been
reached. The call kept no list of the rows it had finished.

A second call went on with the unit benches that the runner's order puts
last, and with the top-level reset and register rows, in the team
simulator. It ran one row at a time (``make regress T='^NAME$' JOBS=1``),
two rows at once at the lowest priority, for about 110 minutes of wall
time while the machine ran at a load average of 25 to 47. No seed failed:

.. list-table::
   :header-rows: 1
   :widths: 46 9 9 9 9 18

   * - Tests
     - Rows
     - Seeds
     - Passed
     - Failed
     - Time, summed over the row calls
   * - ``ack_engine_`` rows but ``ack_engine_rx_small``
     - 13
     - 650
     - 650
     - 0
     - 927 s
   * - ``bfm_axil_drv``, ``bfm_cases``
     - 2
     - 100
     - 100
     - 0
     - 34 s
   * - ``ctx_store_`` rows of the default bench
     - 9
     - 450
     - 450
     - 0
     - 834 s
   * - ``wq_fetch_`` rows of the main bench
     - 11
     - 550
     - 550
     - 0
     - 2,839 s
   * - ``tx_builder_absorb``, ``_ack_rate``, ``_backlog``, ``_basic``, ``_faulted``, ``_faults``, ``_intake``, ``_mtu``
     - 8
     - 400
     - 400
     - 0
     - 1,738 s
   * - ``pacer_recip``
     - 1
     - 50
     - 50
     - 0
     - 9 s
   * - ``pacer_small_rates``, seeds 1 to 3
     - 1
     - 3
     - 3
     - 0
     - 30 s
   * - ``top_reset_ports``, ``top_reset_ports_small``, ``top_reset_traffic``, ``top_reset_traffic_a``, ``top_reset_traffic_small``, ``top_registers``
     - 6
     - 60
     - 60
     - 0
     - 5,725 s
   * - ``top_registers_small``
     - 1
     - 10
     - 10
     - 0
     - 191 s

A third call, on the merged design with the take pipeline, the admission
front and the new fine wheel, ran the rest of the unit rows
(``make regress T='^(tx_builder_(reset|retransmit|small|stopped|stream|throughput)|placement_.*|rx_parser_.*|top_init)$' JOBS=3``):
1,100 runs, every one passed, in 801 s. With it every unit row has run over
seeds 1 to 50 in the team simulator, across the three calls, each on the design of its day. Units changed since the first two calls were swept again at 20 to 30 seeds by their own changes, as their notes say.

A fourth call ran seeds 1 to 10 of the 19 other top-level rows with a
600 s limit (``top_admission_refusal``, ``top_commands``,
``top_completions``, ``top_deregister``, ``top_destroy_reads``,
``top_ecn_cc``, ``top_invalid_nak``, ``top_late_duplicate``,
``top_rate_change``, the two ``top_read_reorder`` rows,
``top_read_then_write``, ``top_refusal_recreate``, ``top_reincarnation``,
the three ``top_smoke`` rows, ``top_wait_lost_first`` and
``top_wire_format``) in the team simulator, three at a time at the lowest
priority beside a ``.ci/run``: 190 runs, every one passed.

These have not been run over the sweep's seeds:

- every top-level row with a limit of 1,500 s or more, about 30 rows. The
  longest of them (``top_pacing``, ``top_pacing_64``, ``top_throughput``,
  ``top_recovery_throughput``, the ``top_read_flood`` rows) run 10 to 60
  minutes a seed. ``top_recovery`` ran seeds 1 to 14 in the team simulator
  after the probe began to resend ``U``, every seed above 95% of lossless
  (96.8% at the lowest, seed 3). ``top_recovery_tail``,
  ``top_traffic_loss``, ``top_probe_first`` and ``top_wait_lost_first``
  ran seeds 1 to 4 then, and every run passed.

No failing seed was found, so no row was added.

After the admission front and its page hints, we ran seeds 1 to 30 of
``placement_dereg`` and then, with the faults they showed fixed, seeds 1 to
20 of every placement row in the team simulator (``scripts/run_tests.py
--seed-count 20,1``). Each fault they showed is fixed, and its seed is a
row. The sweep ran ``placement_send_rate`` with 100 random packets, where
seeds 1, 4, 9, 14 and 18 missed the bench's own coverage checks (a full
pending table, a walk host error), so the row now has 400, as
``placement_traffic`` has, and seeds 1 to 20 of it then passed. With the receive
lookups back to back, seeds 1 to 10 of every work-queue fetch row passed in
the team simulator, but ``wq_fetch_rate``, which failed on each seed only
for its take and retire rates, as listed.

With the context store's overlap clients run as processes of their own and
the ``overlap_config`` rows added, seeds 1 to 50 of all 19 ``ctx_store_``
rows passed in both simulators (``make regress T='^ctx_store_' SIM=sim
JOBS=2`` and the same with ``SIM=verilator``): 950 runs each, in 671 s and
327 s. The ``overlap_config`` rows hit the checker's ``c_config_and_write``
99 to 117 times a seed in Verilator with coverage on.

Mutants
-------

``dv/mutants/mutants.tsv`` holds the mutants, one row each: the file and
line, the old and new text, the test that must catch it, and whether it
runs. ``scripts/draw_mutants.py`` draws lines with ``shuf`` from a unit's
RTL and picks each fault from its fixed list of operators. Draws only add
rows. ``make mutants`` applies each enabled row to a copy of ``rtl/`` and
``dv/`` under ``build/mutants`` and runs its test in Verilator, and a row
passes when the test fails. Rows run ``JOBS`` at a time, those whose test
may run longest first. Each builds only the bench of its own test, without
coverage and unoptimized, and runs the test's seeds in turn until one
fails. A run stopped at its CPU time-out counts as a catch, and a run
stopped by the wall clock before that is an error, because it was starved
rather than caught. A row whose old text is no longer on its line fails by
name, and the line says whether the text is now on another line
of the file or gone.

When a change moves or rewrites a drawn line, we handle its row as
follows:

- The text moved to another line: the row's line number follows it.
- The text is gone: the row leaves the table, and a replacement is drawn
  for the same unit with ``scripts/draw_mutants.py UNIT:1``, given the test
  that catches it and enabled.
- A line was rewritten and the row was made to follow the new text: the
  row says so in its note, and a replacement is drawn as above. This is the
  case of ``m011`` and ``m014``, replaced by ``m032`` and ``m033``.

The table is committed before the new rows are run.

Status
------

Every bench and test named above is written and runs in ``make test``.
:doc:`known_issues` lists the tests that fail, the targets that are not met
or not measured, and the checks that have not yet passed in CI.
