Retransmission timers
=====================

``vtr_rto_timer`` keeps one retransmission timer per connection on a two-level
wheel. A tick is 333 cycles (999 ns). The near wheel has 2,048 slots of one
tick and the far wheel 1,024 slots of 1,024 ticks, so the wheel spans 2^20
ticks, which covers the largest RTO of 1,001,001 ticks with room to spare.
Every slot holds a doubly linked list of connections, so an entry can be
unlinked and relinked at its new deadline in a fixed number of accesses.

Each tick, the near slot of that tick is spliced onto the expiry queue in one
access, so every entry in a near slot must be due at exactly that tick. We
keep it so by moving each far slot into the near wheel one far period (1,024
ticks) before it opens, and by placing an entry in the near wheel only when
its deadline falls in the current or the next far period. The splice fires
the timers inside the wheel, but a timer has fired for the rest of the block
only when its expiry leaves on ``m_expiry``. The queue is popped by a
pipeline that offers one expiry a cycle, and the requirement is timed there.

Operation
---------

A connection is created with its initial RTO, which is clamped to the range
8 to 1,001,001 ticks. An arm command (also used to restart) takes the
connection out of whatever list it is on and links it at the tail of the slot
of its new deadline. The deadline is

    deadline = tick + RTO + 1

where ``tick`` is ``tick_now`` in the cycle after the command is accepted.
The extra tick rounds the command's position inside its tick up, so a timer
never fires early in real time. When the reset-backoff flag is set, the RTO
returns to the initial RTO and the retry count to zero first. Each arm
increments the connection's 4-bit arming count.

An arm made while the retry count is zero (after any reset of backoff) is
first linked at its probe deadline, ``tick + (RTO >> PROBE_SHIFT) + 1``, and
the entry's probe bit is set. When that entry is popped it is delivered with
``m_expiry_probe`` set, keeps its RTO and retry count, and goes straight back
through the arm steps with the deadline ``probe deadline + RTO - (RTO >>
PROBE_SHIFT)``, which is the deadline an arming without a probe would have
had. If that tick is no longer ahead of ``tick_now + 1`` because the pop
waited for ``m_expiry_ready``, the entry is linked at ``tick_now + 2``
instead, the nearest slot that has not been spliced. An RTO below ``1 <<
PROBE_SHIFT`` ticks gets no probe. ``PROBE_SHIFT`` is 2 in the product, and 0
turns probes off.

The expiry queue is drained in order onto ``m_expiry`` through an output
queue of four entries. Taking an entry without its probe bit off the expiry
queue doubles the connection's RTO up to 1,001,001 ticks, counts a retry
(saturating at 31) and flags ``retry_exceeded`` when the new retry count is
above ``retry_limit``. These updates are made when the expiry enters the
output queue, so a command accepted while the expiry waits for
``m_expiry_ready`` already sees them. The timer is not rearmed by an expiry.
The ACK engine rearms it after it has acted on the expiry.

A command that reaches a connection whose expiry is still on the expiry
queue withdraws that expiry, because a restart or a cancel makes it
obsolete. Once an expiry is in the output queue it is delivered.

A cancel with the reset-backoff flag also returns the RTO to the initial RTO
and clears the retry count, because the ACK engine cancels with that flag
when the cumulative PSN advances or a READ completes and nothing is left
outstanding.

A modify (``s_setup_modify``) sets both the initial and the current RTO and
leaves the entry where it is, so a running arming still fires at its old
deadline and the new RTO applies from the next arming. The one exception is
an arming that has not yet reached its probe: its RTO deadline is computed
at the probe's pop from the new RTO. A query reads the
current RTO without touching the entry. Both take two engine cycles like a
cancel, and the query answer is a single pulse on ``m_query_valid`` two
cycles after the handshake. The query of a destroyed connection returns its
last RTO.

Engine
------

Every list update apart from the pops goes through one engine, one at a time,
so the RAM hazards of those updates reduce to one rule: a read issued in a
cycle sees every write of the cycles before it. The engine steps are:

.. list-table::
   :header-rows: 1

   * - Operation
     - Cycles
     - Steps
   * - Arm or restart
     - 4
     - read the entry and its links, unlink and compute the deadline, choose
       the slot and read its tail, link at the tail
   * - Cancel, create, destroy
     - 2
     - read the entry and its links, unlink and write the record
   * - Pop stream
     - 1 per pop, and 2 to drain
     - see `Pop stream`_
   * - Splice
     - 2
     - read the slot head and tail, append the list to the expiry queue
   * - Cascade step
     - 5
     - read the far slot head, then the arm steps with the stored deadline

The splice has priority over everything and always runs within 8 cycles of
the tick starting. Commands go next. When cascade or pop work waits, it gets
one turn after every three commands, and cascade and pop alternate between
themselves. A cascade turn is one step, and a pop turn is a stream of pops.
A restart every 6 cycles therefore still leaves time for both. A cascade of
a full far slot of 4,096 entries takes about 20,000 cycles against the
341,000 cycles of a far period.

An entry on the expiry queue is told from one still in its near slot by its
deadline: a near entry whose deadline is at or before the last spliced tick is
on the queue. The comparison is modulo 2^21 ticks, so an expiry must leave the
queue within 2^20 ticks (about 1 s) of its firing.

Pop stream
~~~~~~~~~~

A pop turn opens a stream that takes the queue head off the expiry queue
every cycle while ``m_expiry_ready`` is high. The stream is built in
``vtr_rto_pop``, which drives every RAM port while the engine is in its
stream state, and the engine computes the record of the entry in stage 1.
Each pop passes four stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - read the record and the next link of the queue head, or of the
       successor that stage 1 has just read
   * - 1
     - move the head register to the next link, push the expiry into the
       output queue, and compute the new record: the backoff, or for a
       probe the RTO deadline it goes on to
   * - 2
     - write the record. For a probe, choose the slot of its deadline and
       read that slot's tail
   * - 3
     - for a probe, link it at the tail of the slot

The stages overlap without a hazard check of their own, for these reasons:

- No engine operation runs while the stream is open. The stream closes and
  the engine takes its next operation only once stages 1 and 2 are empty,
  so the engine's reads see every write of the stream.
- The entries of the queue are distinct, and a probe is linked into a wheel
  slot that no queued entry is in, so the stages never touch one entry
  between a read and its write.
- Stage 2 reads a slot's tail in the cycle that stage 3 may write the tail
  of the same slot for the probe before, and the RAM returns the old value.
  That write is forwarded to the next cycle's link.
- Linking a probe writes two next links in one cycle: the old tail's, which
  now names the probe, and the probe's own, which ends the list. The valid
  bits of the next links are therefore kept in flops with a second write
  port, and the array holds only the indices.
- The prev link of a new queue head still names the entry popped before it,
  because clearing it would meet the prev write of a probe's link in the
  same cycle. An unlink tells the queue head by the head register instead
  of by its prev link.

A pop is issued only while the output queue has room for it and for the
pop in stage 1, so no stage ever waits. The stream closes when the queue is
empty, when the output queue is full, when a splice is pending, or after 16
pops when a command or a cascade step waits. With ``m_expiry_ready`` high
the port offers one expiry a cycle, apart from about five cycles for the
splice of each tick that the stream crosses.

RAMs
----

All five arrays are above 4,096 bits and sit behind ``vtr_ram_1r1w``, which
maps them to the 1R1W register file macros. After reset the engine clears the
slot heads, slot tails and entry records in 4,096 cycles and then raises
``init_done``. The link arrays need no clearing because an entry's links are
written when it is linked.

.. list-table::
   :header-rows: 1

   * - Array
     - Depth x width
     - Contents
   * - next
     - 4,096 x 12
     - next entry in the list. Its valid bits are 4,096 flops beside the
       array
   * - prev
     - 4,096 x 13
     - previous entry in the list, with a valid bit
   * - entry
     - 4,096 x 73
     - probe (1), state (2), deadline (21), arming count (4), RTO (20),
       initial RTO (20), retry count (5)
   * - head
     - 3,072 x 13
     - first entry of each near and far slot
   * - tail
     - 3,072 x 13
     - last entry of each near and far slot

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_arm_valid``, ``s_arm_ready``
     - in, out
     - 1
     - arm, restart or cancel, from the ACK engine
   * - ``s_arm_conn``
     - in
     - 12
     - connection index
   * - ``s_arm_cancel``
     - in
     - 1
     - cancel instead of arm
   * - ``s_arm_reset_backoff``
     - in
     - 1
     - return to the initial RTO and clear the retry count before arming
   * - ``s_setup_valid``, ``s_setup_ready``
     - in, out
     - 1
     - create or destroy, from the command path
   * - ``s_setup_conn``
     - in
     - 12
     - connection index
   * - ``s_setup_destroy``
     - in
     - 1
     - destroy instead of create
   * - ``s_setup_modify``
     - in
     - 1
     - change the RTO and keep the arming, instead of create
   * - ``s_setup_rto``
     - in
     - 20
     - initial RTO in ticks
   * - ``s_query_valid``, ``s_query_ready``
     - in, out
     - 1
     - RTO query, from the command path
   * - ``s_query_conn``
     - in
     - 12
     - connection index
   * - ``m_query_valid``, ``m_query_rto``
     - out
     - 1, 20
     - answer pulse with the current RTO, no ready
   * - ``retry_limit``
     - in
     - 4
     - global retry limit register
   * - ``m_expiry_valid``, ``m_expiry_ready``
     - out, in
     - 1
     - one expiry
   * - ``m_expiry_conn``
     - out
     - 12
     - connection index
   * - ``m_expiry_count``
     - out
     - 4
     - arming count of the arming that fired
   * - ``m_expiry_retry_exceeded``
     - out
     - 1
     - retry count is above the limit, the connection goes to error
   * - ``m_expiry_deadline``
     - out
     - 21
     - tick at which the arming fired
   * - ``m_expiry_probe``
     - out
     - 1
     - the firing is the arming's tail-loss probe, and the arming goes on
   * - ``init_done``
     - out
     - 1
     - initialization sweep finished
   * - ``tick_now``
     - out
     - 21
     - current tick
   * - ``fire_valid``, ``fire_tick``
     - out
     - 1, 21
     - pulse after each splice, with the tick spliced

Arm commands to a connection that was never created or has been destroyed are
ignored. A create on a live connection cancels its timer first. Commands are
served in acceptance order, and when arms and setups or queries are both
valid they take turns.
The tick counter starts when ``init_done`` rises. No input is accepted and no
expiry is offered before then.

Parameters ``NEAR_SLOTS``, ``FAR_SLOTS`` (both powers of two), ``TICK_CYCLES``,
``RTO_MIN`` and ``RTO_MAX`` let a testbench shrink the wheel and the tick, and
``PROBE_SHIFT`` sets the probe timeout. The
far slot length is always ``NEAR_SLOTS / 2`` ticks, and ``RTO_MAX`` must stay
below ``(FAR_SLOTS - 2) * NEAR_SLOTS / 2``.

Rules for verification
----------------------

- An arming fires, that is, appears in a splice, at its deadline tick, which
  is no earlier than ``RTO x 333`` cycles after the command was accepted and no
  later than one tick plus 8 cycles after that.
- An arming's expiry is offered on ``m_expiry`` no earlier than ``RTO x 333``
  cycles after the command. With ``m_expiry_ready`` high and no tick holding
  more expiries than 90% of a tick's cycles, it is offered before its
  deadline tick ends. That is the interface's rule at the port: the deadline
  tick is the tick after the one that holds ``RTO x 333`` cycles from the
  command, so in cycles the expiry can leave up to two ticks after them.
- With ``m_expiry_ready`` high, the expiries of one firing leave one a cycle,
  apart from at most 8 cycles for the splice of every tick they span.
- An arming fires at most once, and is delivered on ``m_expiry`` exactly once
  unless a later command on its connection withdraws it first.
- ``m_expiry_deadline`` equals the deadline given above, and the expiries come
  out in firing order.
- After an expiry, the next arming without reset-backoff uses the doubled RTO,
  capped at 1,001,001 ticks.
- An arming at a zero retry count with an RTO of at least ``1 <<
  PROBE_SHIFT`` ticks fires first at ``tick + (RTO >> PROBE_SHIFT) + 1``,
  delivered with ``m_expiry_probe``, ``retry_exceeded`` clear and no change
  to the RTO or the retry count. It then fires once more at ``probe deadline
  + RTO - (RTO >> PROBE_SHIFT)``, or at two ticks after the tick in which
  the probe was popped when that deadline is not ahead of it, under the
  timing rule above, and that firing is an ordinary expiry.
- ``retry_exceeded`` is set when the retry count after the expiry is above
  ``retry_limit``, so with a limit of L the first L expiries after a reset of
  backoff are retried.

The bound checker asserts that a near slot is never spliced late, that a far
cascade finishes inside its far period, that an entry is linked only into the
slot of its own deadline and ahead of the wheel pointer, that the queue holds
only due entries, and that no arming is popped twice after its probe.

The unit bench's reference model predicts the probe and the resumed deadline,
including a resume two ticks on after a late pop. It settles an expiry when
the expiry enters the output queue, and checks the port against that order.
The ``rto_timer_probe_*`` rows run the spread, slow-ready, backoff and modify
scenarios with probes, and the other rows run the unit with ``PROBE_SHIFT``
0 to check the plain RTO timing alone. The slow-ready and spread runs reach
the late resume (10 to 33 times a run in the team simulator), and the races,
slow-ready and spread runs link probes behind the probe just linked (140 to
451 times a run).

Two rows time every expiry at ``m_expiry`` with the product's tick of 333
cycles, all 4,096 connections armed and ready always high
(``make test T=rto_timer_expiry``):

.. list-table::
   :header-rows: 1

   * - Row
     - Deadlines
     - Result in the team simulator
   * - ``rto_timer_expiry_spread``
     - 299 per tick over 14 ticks
     - every expiry offered before its deadline tick ended, the latest 302
       cycles after that tick started (628 after ``RTO x 333``)
   * - ``rto_timer_expiry_one_tick``
     - all in one tick
     - 4,096 offered in 4,156 cycles, the last 4,159 cycles (12.5 ticks)
       after its deadline tick started (4,465 after ``RTO x 333``), so the
       one-tick target is missed

The second row checks the rate and reports the lateness, because one expiry
a cycle cannot empty 4,096 in one tick of 333 cycles.

Formal proof
------------

The SymbiYosys proof in ``dv/formal/rto_timer`` runs the unit without the
probe (``PROBE_SHIFT`` 0) at 2
connections, 8 near slots, 4 far slots, a 10-cycle tick and RTOs of 1 to 7
ticks, with the expiry output always ready and accepted commands at least 12
cycles apart, so that the small wheel's far periods stay long enough for their
cascades. A shadow model beside it computes every arming's deadline tick from
the commands alone and checks that:

- an expiry is offered only for a live arming whose deadline tick has fired,
  with that deadline, its arming count and the right retry verdict, and at
  most once per arming;
- every arming fires in its own deadline tick, within 7 cycles of the tick
  starting, and is offered within 24 cycles of firing;
- the wheel rules of the bound checker hold on the internal state (slot of
  the deadline, lead over the wheel pointer, due entries only on the queue,
  splice and cascade in time).

The default task is a bounded check to a depth of 64 cycles, which covers the
13-cycle initialization, the commands and the first firings. The unbounded
task (``prove``, abc pdr) and the reachability task (``reach``) are kept in
the file but did not finish within 15 minutes, so they are not run by
default.

Not built
---------

The unit does not check generations. The ACK engine drops an expiry whose
connection has since been destroyed and created again.
