Pacer and transmit scheduler
============================

The pacer (``vtr_pacer``) decides when each connection may send its next
packet. It holds a peak rate, an average rate and a burst size for every
connection, computes each departure from the connection's ideal schedule, keeps
scheduled connections on a two-level timing wheel, and offers each one to the
packet builder in the cycle of its departure. The builder sends one packet per
release and reports the frame bytes it sent and whether work remains. The pacer
then computes the next departure from that report.

Schedule
--------

A connection sends in bursts at its peak rate. Packet *k* of a burst departs at
the burst's ideal start plus the bytes before it divided by the peak. A burst
closes with the packet that brings its byte count to the programmed burst size
or beyond, and the next burst starts at the closing burst's ideal start plus
its byte count divided by the average. A burst size of zero closes every burst
after one packet, which paces the connection at its average alone. Bytes are
frame bytes as sent on the transmit stream, from the Ethernet header through
the CRC trailer.

Every departure is computed from the ideal schedule, never from an actual
release, so neither rounding nor a late release accumulates. The release
happens at the departure cycle, the fractional time rounded up, or in the next
free cycle when several connections fall due together. A release is never
before its departure.

The rates in use are ``min(programmed, cap)`` for the peak and the average,
where the cap comes from congestion control. Both are then held between
10 Mb/s (0.00375 bytes per cycle) and about 170 Gb/s (just under 64 bytes per
cycle), and the average never exceeds the peak. A programmed rate of zero
therefore paces at 10 Mb/s. The burst saturates at 262,143 bytes, which keeps
every departure within the coarse wheel's span at the lowest rate.

Lateness rule
~~~~~~~~~~~~~

When a release comes more than 16 cycles (48 ns) after its departure, the
connection's whole schedule moves later by the excess, so the release sits
exactly 16 cycles after its moved departure. Lateness of 16 cycles or less is
recovered as planned. The rule covers a closed window and a builder that holds
off releases. A connection woken after its next departure has its schedule
moved at the wake-up instead (see below). A connection never catches up with a
burst above its peak.

Release loop
~~~~~~~~~~~~

A connection's next departure is computed from the builder's report of its
previous release, so a connection paced at its peak goes round a loop: the
release, the builder's set-up up to the packet's size, the report, and the
schedule pipeline and wheel insert. The release stays within 16 cycles of
its departure when the report is accepted at least 24 cycles before that
departure. The builder reports once it knows the packet's size from the
snapshots and the descriptor, before the packet's transmit check and its
record lock, so no page walk and no lock held by the ACK engine is in the
loop. With 1,118-byte frames at 19.1 bytes a cycle the departures are 58
cycles apart, and the builder's share of the loop is 34 cycles at most (see
:doc:`tx_builder`).

Connection states
~~~~~~~~~~~~~~~~~

Each connection is idle, scheduled or in service, with a pending bit. A
connection in service can also be marked as cleared (see below).

- A wake-up of an idle connection schedules it. When its departure is less
  than 16 cycles after the wake-up, or has passed, the whole schedule moves
  later so that the departure falls 16 cycles after the wake-up. The release
  that follows is then on time against the moved departure, and the lateness
  figures count only the pacer's own delay. A wake-up of a scheduled
  connection changes nothing. A wake-up during service sets the pending bit.
- A release moves the connection into service and applies the lateness rule.
- The builder's report computes the next departure. When work remains or the
  pending bit is set, the connection is scheduled again, otherwise it goes
  idle. The pending bit is cleared.
- A report for a connection that is not in service is ignored.

We chose to accept a wake-up port only in the cycle its wake-up enters the
pipeline, and the release handshake has priority over every input. Acceptance
order is therefore processing order, and a wake-up that races a release is
either seen before it (and the builder finds the work) or after it (and sets
the pending bit).

The one exception is a wake-up of the connection held in the release
register. That connection is scheduled, so the wake-up would change nothing,
and it is taken without entering the pipeline. The held release stays
offered, and the wake-up ports never wait for the builder to take it.

Rate changes and clear
~~~~~~~~~~~~~~~~~~~~~~

A rate write or a cap update takes effect from the next departure computed
after it. The departure that is already computed (the scheduled one, or the
one of the packet in service) is kept, and a new burst starts there with the
new rates. A clear, which the register block issues at connection create and
destroy, sets the peak, average and burst to zero, removes the cap, and starts
the schedule at the clear cycle. A connection that is on a wheel when it is
cleared keeps its release cycle, because the wheel lists are singly linked and
cannot be unlinked. The builder drops such a release by generation.

A connection that is in service when it is cleared is marked as cleared (a
fourth state). Its report then belonged to the connection before the clear,
so the report's bytes are not paced and the connection is scheduled due at
once when work remains. Otherwise a destroy that meets a packet in service
would pace that packet at the cleared rate of 10 Mb/s, and the re-created
connection would wait milliseconds for its first release, because a wake-up
of a scheduled connection changes nothing.

Enable
~~~~~~

The pacer's time base counts only the cycles in which ``CONTROL.ENABLE`` is
set (``cfg_enable``, registered once). While it is clear no release is
offered, no entry is taken from the release queues, and the time base and
the wheel cursor stand still. Every schedule therefore resumes where it
stopped. A departure that was due in *d* cycles when ENABLE was cleared is
due *d* cycles after it is set, and a departure that fell due just before
the stop goes as soon as ENABLE is set. Wake-ups, reports, rate writes,
cap updates and clears are taken as usual, so work posted meanwhile is
scheduled against the stopped time and leaves once ENABLE is set.

An offer already made when ENABLE is cleared stays up until the builder
takes it, because the release port is a valid/ready stream. The builder
takes a release in the cycle it is offered, so at most one release follows
the clear. While the held connection is not offered, operations on it enter
the pipeline as on any other connection, and no command waits for ENABLE.

ACK frames are not released by the pacer and are sent whatever ENABLE holds.

Arithmetic
----------

Rates are 8.24 fixed-point bytes per cycle. Internally a departure is a 40.24
fixed-point cycle count. The shared 40.8 time format is too coarse: 10,000
bursts rounded at 2^-8 cycles can drift by 39 cycles.

The reciprocal unit (``vtr_pacer_recip``) turns a rate into cycles per byte
whenever a rate or cap changes. It clamps the rate, normalizes it to *m* in
[2^31, 2^32), looks up an 11-bit seed in a 256-entry table indexed by the eight
bits below the leading one, and runs two Newton-Raphson steps. A last stage
finds the smallest *k* with ``m * (y + k) >= 2^63`` from the low 36 bits of the
product, so the result is exactly ``ceil(2^63 / m)``. The mantissa (33 bits)
and a shift (0 to 14) are stored. The seed table is a generated constant
(``scripts/gen_pacer_seed.py``). No stage has more than a 24x11, 21x21 or
18x18 multiply.

A departure offset is ``bytes * mantissa * 2 >> shift`` in units of 2^-24
cycles, with the shifted-out bits rounded up. The reciprocal is never below the
exact value, so a departure is never computed early, and it is at most 2^-31
above, so 10,000 packets at the lowest rate drift by at most a few cycles and
at 88 Mb/s by well under one.

Pipeline
--------

One operation enters the schedule pipeline per cycle: a release, a report, a
wake-up, a clear, a rate write or a cap update, in that priority. An operation
waits while any operation on the same connection is in the pipeline or while
that connection is held in the release register, except a wake-up of the held
connection, which is taken at once and dropped. A report, clear, rate write or
cap update also waits while a rate change of its connection is in the
reciprocal path. A wake-up and a release need only the schedule record.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - arbitration and hazard check, read of the rate and schedule records
   * - 1
     - burst byte count and close test, mantissa select, new rates and caps
   * - 2
     - two partial products (19x17, 19x16), effective average
   * - 3
     - product
   * - 4
     - scale by the shift, carry of the dropped bits
   * - 5
     - departure = burst start + offset
   * - 6
     - round up, lateness and lead tests, next state, insert decision
   * - 7
     - schedule record write, insert into the wheel queue, lateness output

Stages 2 to 6, apart from the effective average, are placed in the departure
unit (``vtr_pacer_departure``). It has no handshake and no reset of its own,
and stage 7 in ``vtr_pacer`` registers its decision together with the
connection carried in the pipeline occupancy.

Rate changes also enter the reciprocal path from stage 2. The two reciprocal
units take 15 cycles, and the rate record is written when they finish. The
schedule write of stage 7 has already restarted the burst by then, using the
old reciprocals.

Wheels
------

The fine wheel has 4,096 slots of 8 cycles and the coarse wheel 4,096 slots of
2^15 cycles, which is one fine turn. A slot is a singly linked list with its
head in a slot RAM and the links in a per-connection link RAM. Insertion is at
the head, one read and one write. Tails are not kept, because no list is ever
spliced whole: the cascade moves entries one at a time to their own fine slots.

The wheel engine (``vtr_pacer_wheel``) issues one operation per cycle into a
read stage and an execute stage. A head read in the cycle of a write to the
same slot is forwarded from a one-entry write register.

Fine wheel
~~~~~~~~~~

A cursor names the last fine slot read out. The cursor reads slot *s* once
slot *s - 2* is open, so each list is read up to two slots before it opens.
An insert whose slot is at or before the cursor goes straight to the release
queues, one up to 4,095 slots ahead goes to its fine slot, and a later one to
its coarse slot.

Each fine slot holds two chains, and inserts go to them in turn, so the first
chain is never shorter than the second. The walk reads the two chains
alternately. A chain's next pointer comes back from the link RAM in the
cycle after its read, one cycle before that chain's next read is issued, so
a slot is walked at one entry a cycle without a path from the RAM's output
to its address. Each head and each link also records whether the entry after
it has a successor. The walk therefore knows that a read is the last of its
slot when it issues it.

The slot read runs beside the main pipeline. It reads both chain heads of the
slot after the cursor, clears the slot, and keeps the heads in a next-slot
register while the current slot is still being walked. The walk takes the next
slot in the cycle after the last read of the current one, so consecutive
slots are walked without a gap. The slot read uses the fine head RAM's read
port, so no fine insert or cascade move to a fine slot is issued beside it.
Empty slots are not kept, and the cursor moves over them at one every two
cycles.

.. list-table::
   :header-rows: 1

   * - Hazard
     - Handling
   * - insert into the slot that the slot read reads in the next cycle
     - the insert's head write is forwarded to the slot read
   * - insert into a slot already read or walked
     - cannot happen, because such an insert goes to the release queues
   * - slot read and fine insert on the head RAM's one read port
     - the insert waits for the next cycle
   * - slot clear and fine insert on the head RAM's one write port
     - cannot meet, because the insert was held off in the read's cycle
   * - chain read while the same chain's previous read is in execute
     - the chain waits, and the other chain is read
   * - a connection read by the walk and inserted again
     - cannot meet, because a connection is inserted only after its release

The list entries go into eight release queues of eight entries, one queue per
cycle within a slot. Entries of one slot are pushed before those of the next,
so each queue holds its entries in due order, apart from an insert that goes
straight to a queue. In each cycle the pacer takes the due queue head that has
waited longest into the release register, with waits compared saturated at 255
cycles, and the release is offered in its due cycle.

A walk read or a straight insert is issued only while every queue has two free
places, because the operation in the execute stage may push in the same cycle.
The queues drain only as the builder takes releases. The builder in turn may
stop taking releases until the pacer takes its reports, and a report needs
room in the insert queue. An insert that is already due therefore never waits
for room in the release queues. When they are full it goes to the fine slot
after the cursor, and the list walk moves it to its release queue once the
queues have drained. Without this, 65 or more connections that are due at once
while the builder waits on a report stop both units for good.

Cascade
~~~~~~~

An entry may enter a fine slot only after the cursor has passed that slot in
the current turn. A coarse slot is therefore moved in two passes.

- When the cursor reaches the middle of the turn before coarse slot *c*, the
  pass walks slot *c*. Entries in the first half of their fine turn go to their
  fine slots. The others go to a hold list.
- When the cursor reaches the start of turn *c*, the pass walks the hold list
  into the fine wheel.

Inserts aimed at coarse slot *c* after its first pass has begun go to the hold
list. Each pass has 2,048 slots (16,384 cycles) before its first entry is due,
and the cursor does not cross the next pass boundary until the pass has ended,
so an overrun delays releases and loses nothing.

RAMs
----

All RAMs are 1R1W and go through ``vtr_ram_1r1w``, which maps them to
``fakeregfile`` tiles in the synthesis build. The sizes are for the default
4,096 connections.

.. list-table::
   :header-rows: 1

   * - RAM
     - Entries x bits
     - Contents
   * - rate record
     - 4,096 x 188
     - peak, average, burst, cap, both mantissas and shifts
   * - schedule record
     - 4,096 x 85
     - burst start (40.24), bytes in the burst, state, pending bit
   * - link
     - 4,096 x 29
     - next connection with its valid bit and successor bit, fine slot, cycle
       within the slot
   * - fine heads
     - 4,096 x 29
     - two chains (head connection, valid bit, successor bit) and the chain
       of the next insert
   * - coarse heads
     - 4,096 x 13
     - head connection with its valid bit

The release queues (8 x 8 entries) and the insert queue (32 entries) are
flops. After reset the pacer writes every rate and schedule record and every
head (4,096 cycles) and asserts ``init_done``. The link RAM is read only
through valid heads and is not cleared.

Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``vtr_pacer``
     - time base, issue and hazard check, rate and schedule records, stage 1,
       record writes, insert queue, release register
   * - ``vtr_pacer_departure``
     - departure product, scale and sum, lateness and lead tests, next state
   * - ``vtr_pacer_recip``
     - reciprocal of a rate in cycles per byte
   * - ``vtr_pacer_seed``
     - reciprocal seed table (generated)
   * - ``vtr_pacer_wheel``
     - fine and coarse wheels, cascade, release queues and due selection

Ports
-----

Parameters are ``CONN_COUNT`` (64 to 4,096) and ``WAKE_PORTS`` (default 4).
Every input stream is valid/ready and is accepted only after ``init_done``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``, ``rst``
     - in
     - 1
     - clock, synchronous reset
   * - ``init_done``
     - out
     - 1
     - initialization sweep finished
   * - ``time_now``
     - out
     - 40
     - cycles with ``cfg_enable`` set since ``init_done``, the pacer's time
       base
   * - ``cfg_enable``
     - in
     - 1
     - ``CONTROL.ENABLE``
   * - ``s_rate_*``
     - in
     - conn, peak 32, average 32, burst 32
     - rate write (8.24 bytes per cycle, burst in bytes)
   * - ``s_clear_*``
     - in
     - conn
     - clear of the rate state at create and destroy
   * - ``s_cap_*``
     - in
     - conn, rate 32
     - congestion control cap, all ones for none
   * - ``s_wake_*``
     - in
     - ``WAKE_PORTS`` x (conn, cause 3)
     - wake-ups, merged round-robin inside the pacer
   * - ``s_report_*``
     - in
     - conn, bytes 16, more 1
     - builder report after each release
   * - ``m_release_*``
     - out
     - conn
     - release to the builder
   * - ``stat_*``
     - out
     - valid, conn, ideal 40, late 16
     - a release's departure cycle (rounded up) and its lateness in cycles,
       saturated, a few cycles after the release

Rules for verification
----------------------

Times below are pacer time (``time_now``), which stands still while
``cfg_enable`` is clear.

- No release is taken from the second cycle with ``cfg_enable`` clear on,
  except an offer made before it that is still waiting.

- A release is never before its departure and, when the pacer knew the
  departure at least 24 cycles ahead, at most 16 cycles after it with the
  release port ready. A departure that has already passed, or is less than
  24 cycles away when its wake-up or report is accepted, is released at most
  40 cycles after that acceptance.
- The peak is checked on the releases as a leaky bucket at the peak rate with a
  tolerance of 16 cycles. The bucket's increment for a packet uses the peak in
  force when its report is processed.
- The rate over whole bursts equals the average within 0.1%.
- At most one input transfer or release is accepted per cycle, and the model
  can apply them in acceptance order.
- Only a wake-up of an idle connection, or a report with work remaining or a
  pending wake-up, schedules a connection, and every scheduled connection is
  released exactly once.
- A wake-up of the connection held for release is accepted within 16 cycles
  however long the release port is held off. With the release port always
  ready, every wake-up is accepted within 64 cycles of being offered.

Tests
-----

The testbench (``dv/pacer``) acts as the builder and checks every release
against its own model of the ideal schedule, in double-precision arithmetic
with 0.01 cycles of slack.

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic and checks
   * - ``pacer_recip``
     - 20,000 rates including every power of two and the clamp limits,
       against exact 128-bit division
   * - ``pacer_rates``
     - 1,024 connections summing to 90% of the line rate, 12 packets each,
       1 KiB to 4 KiB frames, peaks up to four times the average, bursts of
       up to four frames. Lateness, peak bucket and rate per connection.
   * - ``pacer_extremes``
     - 10 Mb/s, 100 Mb/s, 1 Gb/s, 10 Gb/s, 100 Gb/s and four-frame bursts at
       line rate over 1 Gb/s
   * - ``pacer_respecify``
     - 64 connections with 300 rate writes, cap updates and clears in
       mid-burst, some bursts above the 262,143-byte limit
   * - ``pacer_race``
     - wake-ups echoed within 12 cycles of a release on four ports, reports
       without work, 2,000 stray wake-ups, reports for a connection outside
       service, a connection stalled for 80,000 cycles and resumed
   * - ``pacer_backpressure``
     - release port ready 60% of the time with stalls of 200 to 2,000 cycles,
       and 4,000 stray wake-ups that meet connections waiting in the release
       register. Never early, peak bucket, lateness rule, and the wait of a
       wake-up of the held connection.
   * - ``pacer_reset``
     - reset in mid-traffic, every input offered from the first cycle after
       reset, traffic again
   * - ``pacer_held_reports``
     - 64 connections at the line rate with 4,210-byte frames, against a
       builder that takes no release while eight of its reports wait, so
       every report reschedules a connection that is already due
   * - ``pacer_clear_service``
     - 200 clears of connections in service with reports up to 300 cycles
       late, each connection idle until its new rate is written and then
       woken. A connection cleared in service must be released within 64
       cycles of its report.
   * - ``pacer_walk``
     - 128 connections whose second departures all fall in one fine slot,
       16 in each of its cycles. The releases from the slot's last cycle on
       must come at one a cycle, the walk rate of a crowded slot.
   * - ``pacer_enable``
     - 64 connections woken with enable clear, then enable cleared twelve
       times in mid-traffic for 500 to 40,000 cycles and once for 300,000,
       with clears and rate writes that must complete meanwhile. No release
       with enable clear, pacer time standing still, and every release
       checked against the schedule in pacer time.
   * - ``pacer_small_rates``, ``pacer_small_race``
     - the rates and race traffic with ``CONN_COUNT`` = 64
   * - ``pacer_rates_full``
     - 1,024 connections for 10,000 packets each (``tests_long.tsv``, outside
       CI)

Every test in ``tests.tsv`` passes in both simulators, and the bound
checkers are on in every run. The figures below are from seed 1 in the
simulator used for coverage, on the wheel that walks one entry a cycle.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``pacer_rates``
     - ``pacer_extremes``
   * - releases (known 24 cycles ahead)
     - 12,288 (11,264)
     - 662 (656)
   * - largest lateness of a release known in time
     - 2.00 cycles
     - 1.00 cycle
   * - releases within 1 cycle of their departure
     - 99.4%
     - 92.2%
   * - largest time from acceptance to a release already due
     - 9 cycles
     - 0 cycles
   * - worst rate error over whole bursts
     - 0.0037%
     - 0.0003%
   * - largest wait of a wake-up at its port
     - 41 cycles
     - 0 cycles

The time from acceptance to a release already due was 0 cycles in
``pacer_rates`` before the slots were read two ahead. It is now 9 cycles,
because an insert that goes straight to a release queue can wait behind an
entry of a later slot at the head of the same queue (see
:doc:`../known_issues`). The bound for such a release is 40 cycles.

In ``pacer_walk`` the 128 releases of the crowded slot came in 128
consecutive cycles, one a cycle, in both simulators. Before the change the
same test released them at 0.512 a cycle, in a copy of the bench with the
previous wheel in the team simulator.

At the top level, ``top_pacing`` (``make test T=top_pacing SIM=sim``, every
checker bound) releases every packet within 7 cycles of its departure,
which is the lateness that one release a cycle cannot avoid on that
schedule. On the previous wheel, which walked one entry every two cycles
and read one slot ahead, the same row had 413 releases more than 16 cycles
late, the latest by 114. Intermediate builds, run in the team simulator
without the bound checkers, show where the cycles went. Walking one entry a
cycle but reading the next slot only after the last read of the current one,
which lost three cycles at every slot change, left 24 releases more than 16
cycles late (the latest by 23). Reading the heads into the next-slot register
brought the latest to 15 cycles. Reading two slots ahead and picking the due
head that has waited longest brought it to the figure for one release a
cycle on that schedule.

In ``pacer_backpressure`` a wake-up of the connection held for release waited
at most 9 cycles, and any wake-up at most 51 cycles, while the release port
stalled for up to 2,000 cycles. Before wake-ups of the held connection were
taken, the same test saw one wait 1,646 cycles.

Seeds 1 to 20 of every row in ``tests.tsv`` (240 runs) pass on this wheel in
the team simulator (``make regress T=^pacer_ REGRESS_SEEDS=20,1
REGRESS_SIM=sim``), so no failing seed was added as a row.

The rates test runs 12 packets per connection, not 10,000, so its rate figure
rests on spans of 0.4 to 2.3 million cycles.

The 10,000-packet run (``make measure T=pacer_rates_full``, frames of 94 to
600 bytes, so that it ends in 269 million cycles) passed on the wheel that
walks one entry a cycle in 1,215 s in the coverage simulator, with the
machine partly loaded. It made 10,240,000 releases, and every connection
drained.

- Largest lateness of a release known in time: 5.22 cycles (the bound is
  16 cycles, 48 ns), against 14.69 on the previous wheel. Lateness
  histogram in cycles: 9,672,582 releases within 1, 545,415 within 2,
  20,953 within 4, 26 within 8, none above.
- Largest time from acceptance to a release already due: 17 cycles (the
  bound is 40), against 9 on the previous wheel. These are the 1,024 first
  releases, each due when its connection is accepted.
- Worst rate error over whole bursts: 0.000006% (the bound is 0.1%).
- Largest wait of a wake-up at its port: 47 cycles.
- No release early and no peak-bucket violation.

Not built
---------

- Retransmission preemption is the builder's choice per connection. The
  pacer paces the connection's packets, primary or retransmitted, alike.
- The wake-up cause is not used.
- The lateness at the MAC port is not measured here, because a frame also waits
  for its payload and for the frame ahead of it on the stream.
- The release queues compare 32 bits of time, so a release port held off for
  more than 2^31 cycles is not supported. A connection idle for more than
  2^39 cycles may wait up to 2^28 cycles before it is released.
