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
assertions are the bench's own (link, memory and register port protocol),
and the units' bound checkers are compiled in only for the ``_sva`` rows.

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
     - ``top_smoke`` and ``top_traffic`` with every unit's bound checkers
       compiled into both instances (``dv/top/vtr_top_tb_sva.f``), in the
       team simulator.
   * - ``top_read_flood_sva``, ``top_read_flood_small_sva``
     - ``top_read_flood`` on the default and the smallest build with every
       unit's bound checkers, seeds 1 and 2.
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
       packet of the last message of one connection, which only the
       retransmission timer recovers. It reports the cost of one timeout.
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
       the transmit check rate when every check misses, walk host errors on
       transmit checks.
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
  (``make formal``), as bounded proofs whose depths :doc:`known_issues`
  gives. Neither runs in CI yet.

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
until accepted.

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
                          ``top_read_flood_small``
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
test, its top and file list, seeds, wall-clock time-out, DPI-C sources,
plusargs, the module that starts from random two-state values, and the top
parameters. Rows that agree on top, file list, C sources and parameters
share one build:

- Verilator compiles each shared build once and runs every seed of every
  test on that binary. A build gets threads by its share of the runs, two
  at least, so the two-instance bench builds on most of ``JOBS``.
- The team simulator's hook (``tools/sim_run.sh``) compiles each shared
  build once on its own (``--compile-only``) to check it, then compiles
  again in every run. Its batch mode compiles once for many runs, but not
  with the random two-state start of ``vtr_top``, and the two-instance bench
  compiles in about 1.5 s, so we keep one call a run.
- A build that fails or times out fails each of its tests by name, in that
  simulator. Nothing is skipped.
- A row may name the one simulator it runs in (the last column), and the
  runner lists such tests at its start. Every top-level row names both.

Verilator copies a task into every call. The top-level tests call the
environment's tasks hundreds of times, and each test module carried its own
copy of them (about 3 MB of C++ a module), so a build with every test module
took over 20 minutes to verilate and 5 GB of memory on a loaded machine. The
environment therefore marks each of its tasks ``no_inline_task``, which only
Verilator reads, and the runner gives ``vtr_top_tb`` two options of its own
(``VERILATOR_BENCH_OPTIONS`` in the runner): ``-Wno-IMPURE``, because those
tasks reach into the instances, and ``-fno-access-control`` for the C++
compiler, because Verilator emits the forked branches of such a task as
private members. Functions are still inlined. We tried ``-fno-inline-funcs``,
which halves the C++, but most tests then stopped on the AXI4 memory model's
protocol check (an ARID reused while its read was in flight), which the same
tests pass with inlining, so it is not used.

Most of the remaining C++ is the design (24.7 MB for ``vtr_top``, shared by
both instances), so a build with every test module costs about what the
short set used to. We measured the Verilator builds of the bench with the
runner in Verilator alone, one call for each parameter corner at ``JOBS=2``
and 3 (so two builds at once, ``-j 2`` each), while other work kept the
load average of the 8-core machine between 20 and 45. The first and last
rows were built by hand with the same options. CPU time is that of the two
largest compiler processes, sampled every 10 s:

.. list-table::
   :header-rows: 1
   :widths: 34 12 12 14 14 14

   * - Build
     - C++
     - Verilate, wall
     - Compiler CPU
     - Peak RSS of a process
     - Wall
   * - short set, inlined (before)
     - 40.4 MB
     - 39 s
     - over 480 s
     - 1.26 GB
     - stopped after 1,500 s
   * - every test, ``no_inline_task``
     - 43.3 MB
     - 75 s
     - 740 s
     - 1.35 GB
     - 1,513 s
   * - every test, 64 connections
     - 41.8 MB
     - 69 s
     - 590 s
     - 1.32 GB
     - 1,269 s
   * - every test, ``-fno-inline-funcs``
     - 22.8 MB
     - not kept
     - 395 s
     - 1.27 GB
     - 1,154 s

Verilator groups the C++ files into as many units as it has build jobs, so
with ``-j 2`` each build is two compiler processes of about 20 MB of C++
each, and their wall time depends on the load far more than on the
options. On an idle machine the default build should take about seven
minutes with ``-j 2``, the CPU time of its larger unit, but we have not
timed one there. Of the other options we looked at, ``-O0`` compiled one
1.6 MB design file in 7.3 s of CPU against 18.4 s at ``-O1``, at a cost in
run time that we have not measured, so the builds keep Verilator's default
``-Os``. No trace or coverage option is on in ``make test``.

Jobs wait in one queue, largest first by their time-outs, so the two
two-instance builds start first and their runs follow as soon as each build
is done. ``JOBS`` sets how many jobs run at once. The Verilator build of the
two-instance bench holds up to 1.35 GB a compiler process, so ``JOBS=8``
stays well inside the machine's memory.

A run passes only with exit status 0, exactly one ``TEST PASSED`` and no
failure message. Every top-level test has a cycle watchdog (``+max_cycles``,
3,000,000 cycles unless its row sets more) that fails it, and a wall-clock
time-out in its row, set so that the watchdog fires first in both
simulators. The runner kills and fails a run that passes its time-out.
``dv/known_failing.tsv`` lists the tests that fail on the design as it
stands, per simulator where they differ, each with what it saw. They run and
are reported as XFAIL, and a listed test that passes is reported as XPASS.

Continuous integration
----------------------

``.ci/run`` calls ``make ci``, which runs lint, test, elab and mutants in
turn under time-outs of their own (15, 80, 10 and 25 minutes), whatever the
step before gave. ``.ci/run`` allows 110 minutes in all, to cover the steps
and its package set-up. A build of a bench may take 3,000 s. The top-level
time-outs (600 s, 1,500 s for the tests whose watchdog is 4,000,000 cycles
or more, 1,800 s for the read floods and an hour for the pacing rows) leave
room for the two-instance builds inside the test step.

The last ``.ci/run`` on a fresh clone ran while other work kept the shared
8-core machine at a load average of 20 to 40. Lint took 35 s, elab 3 s, and
the test step 2,838 s, of which the three Verilator builds of the
two-instance bench took 1,267 s, 1,311 s and 1,646 s side by side. That run
was of a tree with a receive side of the work-queue fetch that was later
taken back, on which both read floods failed and reached the 1,500 s
time-out they had then in Verilator. Since then the read floods pass in the
team simulator (142 s to 252 s). The next ``.ci/run`` on a fresh clone,
at a load average of 20 to 25, took 67 s of lint, 2,603 s of test, 3 s of
elab and 608 s of mutants, and closed with 533 passed and 2 failed. The
two failures were the Verilator runs of the read floods, which had printed
nothing after 20 minutes of CPU and were stopped by hand. They are now
listed as failing in Verilator with a 1,800 s time-out, and the test step
has 80 minutes. The bench has since stopped asking the transaction model
every cycle whether it is quiet, and the read floods pass in Verilator in
86 s and 95 s. The latest ``.ci/run`` on a fresh clone, at a load average
of 10 to 26, took 42 s of lint, 2,358 s of test (1,249 s and 1,360 s for
two of the Verilator builds of the two-instance bench), 2 s of elab and 657
s of mutants, and closed with 562 passed and 1 failed. The failure was
``top_recovery`` in Verilator at 94.5% of lossless goodput, on a retire
stream of the work-queue fetch that was then taken back (see
:doc:`known_issues`).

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
                                                    ``top_rx_mixed``
ACK frames at one request per packet                ``top_ack_rate``,             ``make test``
                                                    ``top_ack_rate_conns``
goodput at least 95% of lossless                    ``top_recovery``,             ``make test``
                                                    ``top_recovery_throughput``
90% line and branch coverage                        all tests in Verilator        ``make coverage``,
                                                                                  ``make coverage-top``
30 mutants caught                                   mutant table                  ``make mutants``
timing at 333 MHz, routed, equivalent               synthesis and layout          ``make synth``, ``make pnr``
=================================================== ============================= ==================

Line and branch coverage
------------------------

``make coverage`` builds every bench that runs in Verilator with line and
user coverage, runs every seed of every test row on it, merges the data and
writes lines and branches per RTL file to ``build/coverage/summary.txt``.
Verilator places one line point per statement block, so about 6,900 lines
of the RTL carry a count. Branches are the if, else, case and condition arms,
each counted once over every instance of its module. No line or branch is
excluded. The target is 90% of both.

The figures below were measured with ``make coverage`` on the current RTL.
Both builds of the top-level bench with coverage (the short set at the
default size and at 64 connections) stopped at the runner's build limit of
2,400 s on the shared machine, so no top-level test is counted and the
figures come from the unit benches and the initialization bench
(``top_init``). The unit runs did not finish in the same call, so they were
completed on the same builds and merged by the same summary code. Every run
passed, apart from ``wq_fetch_rate``, which is listed as failing.

======================== ==================== ====================
Unit                     Lines                Branches
======================== ==================== ====================
``vtr_ack_engine``       99.6% (548/550)      97.7% (260/266)
``vtr_cc``               100.0% (127/127)     96.4% (53/55)
``vtr_completion``       98.1% (255/260)      96.5% (110/114)
``vtr_csr``              99.3% (844/850)      98.9% (455/460)
``vtr_ctx_store``        100.0% (160/160)     100.0% (84/84)
``vtr_gap_tracker``      100.0% (350/350)     100.0% (124/124)
``vtr_host_port``        100.0% (87/87)       100.0% (44/44)
library (``rtl/lib``)    100.0% (193/193)     97.6% (80/82)
``vtr_pacer``            99.6% (819/822)      99.5% (430/432)
``vtr_placement``        99.7% (706/708)      96.7% (356/368)
``vtr_rto_timer``        99.4% (358/360)      99.1% (105/106)
``vtr_rx_parser``        100.0% (536/536)     97.9% (189/193)
``vtr_tx_builder``       98.3% (730/743)      97.1% (462/476)
``vtr_top.v``            72.2% (13/18)        60.0% (6/10)
``vtr_wq_fetch``         99.5% (1,086/1,092)  98.3% (403/410)
all RTL                  99.4% (6,812/6,856)  98.0% (3,161/3,224)
======================== ==================== ====================

The uncovered lines and branches are spread thinly. The largest groups are
in ``vtr_wq_fetch.v`` (6 lines, 7 branches), ``vtr_tx_update.v`` (6 lines,
6 branches), ``vtr_tx_segment.v`` (6 lines, 3 branches),
``vtr_completion.v`` (5 lines, 4 branches) and ``vtr_csr_table_seq.v`` (5
lines, 2 branches: the refusal of a CQ or vector command by the completion
unit, and a decode arm that the dispatch never reaches). The csr bench has
since been given such refusals. Run alone after that change (``make
coverage T='^csr_'``), it covers 846 of the 850 csr lines (99.5%) and 455
of the 460 branches (98.9%), and leaves only the unreachable decode arm in
``vtr_csr_table_seq.v``.
``vtr_top.v`` is below the target only because no top-level run is counted.

Top-level coverage
~~~~~~~~~~~~~~~~~~

``make coverage-top`` measures the top-level tests alone, on one Verilator
build of the bench with every test module at the default size. Two changes
make that build finish where the coverage builds above did not. The bench
files carry no coverage points (``dv/top/vtr_top_coverage.vlt``), because
only the RTL is counted, and the C++ is compiled at ``-O1`` in place of
Verilator's ``-Os`` (``dv/top/vtr_top_tb_coverage.f``). The rows are in
``dv/top/tests_coverage.tsv``, one seed each. The build limit is 5,400 s.

We ran it on the shared 8-core machine at ``JOBS=2``. With the short set
alone (``TEST_SET=1``) the build took 335 s at a load average of about 10
and the six runs 57 s together. With every test module the build took
1,137 s at a load average of about 23. The 32 rows of the first call took
2,145 s in all, most of it in ``top_rx_small_send``, which fails and waits
out its CQEs, and no other row took more than 94 s. ``top_pacing_64``,
``top_throughput`` and ``top_recovery`` were then run on the same build with
the runner's command and took 1,312 s, 144 s and 317 s. They are in the
set now, and the figures below are the merge of all 35 runs.
``top_read_flood`` did not end within 1,500 s there either, because the
bench then asked the transaction model every cycle whether it was quiet,
so it is left out, with the 1,024-connection pacing row, the ``_sva`` rows and the rows of
the smallest build.

======================== ==================== ====================
Unit                     Lines                Branches
======================== ==================== ====================
``vtr_ack_engine``       98.9% (612/619)      96.2% (282/293)
``vtr_cc``               99.2% (126/127)      96.4% (53/55)
``vtr_completion``       93.5% (243/260)      87.7% (100/114)
``vtr_csr``              97.9% (832/850)      93.3% (429/460)
``vtr_ctx_store``        98.8% (158/160)      97.6% (82/84)
``vtr_gap_tracker``      99.2% (386/389)      98.6% (138/140)
``vtr_host_port``        100.0% (87/87)       100.0% (44/44)
library (``rtl/lib``)    100.0% (175/175)     96.2% (75/78)
``vtr_pacer``            80.5% (662/822)      63.0% (272/432)
``vtr_placement``        99.6% (709/712)      97.3% (360/370)
``vtr_rto_timer``        95.3% (343/360)      90.6% (96/106)
``vtr_rx_parser``        100.0% (536/536)     97.4% (188/193)
``vtr_tx_builder``       98.3% (761/774)      96.8% (456/471)
``vtr_top.v``            100.0% (18/18)       100.0% (10/10)
``vtr_wq_fetch``         85.3% (957/1,122)    84.8% (356/420)
all RTL                  94.2% (6,605/7,011)  89.9% (2,941/3,270)
======================== ==================== ====================

Every run passed apart from the three listed as failing
(``top_rx_small_send``, ``top_rx_small_send_conns`` and
``top_ack_rate_conns``), whose data is counted too. Without
``top_pacing_64`` the pacer reached 67.0% of lines and 42.1% of branches,
because the connections of every other test run at the peak of 100 Gb/s. The
unit-bench figures above were taken on earlier RTL with fewer lines, so the
two sets are not merged here. A whole call takes more than an hour on the
loaded machine, so ``make coverage-top`` stays out of CI.

Status
------

Every bench and test named above is written and runs in ``make test``.
:doc:`known_issues` lists the tests that fail, the targets that are not met
or not measured, and the proofs and coverage that are not yet in CI.
