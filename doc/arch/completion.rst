Completion unit
===============

``vtr_completion`` writes CQEs into the CQ rings in host memory, moderates
interrupts per CQ and sends MSI-X-style interrupt messages, including the
event vector's message that the register block requests. Every request, whatever its source, is one
operation on a single read-modify-write pipeline over the CQ state RAM, so
doorbells, CQEs, timers and commands on one CQ are applied one at a time in
the order they were issued.

Pipeline
--------

- **Issue.** A round-robin arbiter picks among seven sources: commands, CQE
  host errors, moderation timer hints, CQ doorbells, event interrupt requests
  and the send and receive CQE channels. Flush completions arrive on these two
  channels with status ``FLUSHED``. An operation is issued only every other
  cycle and only while the CQE, message and CQ event queues have room for two
  more entries. The CQ record read starts in the issue cycle.
- **Stage 1.** The RAM data arrives. When the previous operation wrote the
  same CQ in the issue cycle, the written record is forwarded instead.
- **Stage 2.** The record is updated and written back, and the stage pushes
  at most one CQE, one message request and one CQ event.

Issuing every other cycle gives 167 M operations per second, which covers a
receive CQE every six cycles plus send CQEs and doorbells. The forwarding
path then covers exactly one earlier write, which the checker asserts.

CQE writes and messages
-----------------------

- A CQE is one 32-byte half of a 64-byte beat at ``base + (producer mod 2^n)
  x 32``, with the phase bit ``1 - ((producer >> n) & 1)``. AW and W go out
  together on the host port's CQE client, and the CQ number of each write
  waits in a 64-entry list for its B response (B returns in order on one ID).
  The list bounds the CQE writes in flight, so it must cover the host
  latency at one CQE every six cycles. With 16 entries and 1 us latency the
  unit took one CQE every 21 cycles.
- A message request carries the count of CQEs issued up to and including
  the one that raised it. It leaves only once that many CQE B responses have
  returned, so a message never overtakes the CQEs it announces.
- A message raised on a masked vector sets the vector's pending bit and is
  not queued. The mask is read when the message is raised, so a message
  already queued is sent even if its vector is masked while it waits. A
  vector set that clears the mask of a pending vector queues one message.
- The message is one beat at the vector address rounded down to 64 bytes,
  with the four strobes of the addressed word and the data in every word.
- An error response on a CQE write puts its CQ in error and raises event
  type 2 with cause ``HOST_ERROR``. An error on a message is only counted.

Moderation
----------

A CQ doorbell with the arm bit clears the count since arm. When the producer
index already differs from the new consumer index, the message is sent at
once and the CQ stays disarmed. Otherwise the CQ is armed. Each CQE written
to an armed CQ counts, and the count reaching the moderation count sends the
message and disarms. The first CQE after the arm records the tick number.
A timer sweep reads one CQ a cycle from a separate timer RAM and offers a CQ
whose deadline has passed as a hint. The pipeline acts on a hint only when
the record is still armed with CQEs and the moderation time has passed, so
stale hints do nothing. The message therefore follows the moderation time
within one sweep (``CQ_COUNT`` cycles, about three ticks at full size).

Overflow and events
-------------------

A CQE that finds ``producer - consumer`` equal to the ring size is not
written. The CQ enters error and reports it on ``m_cq_event_*`` with cause 0,
and that CQE and every later one for the CQ pulse ``stat_cq_overflow``. A CQE
for a CQ that does not exist is discarded and counted the same way. A host
error on a CQE write reports cause 6 (``HOST_ERROR``).

The event FIFO read through ``EVENT_DATA`` is the register block's. It turns
each report into event type 2, and when ``EVENT_VECTOR`` enables it, asks for
the event vector's message on ``s_event_irq_*``. We keep only a four-entry
queue for the reports, so a slow ready does not stall stage 2, and stop the
issue while it is nearly full, so no report is lost here. An event interrupt
request is an operation of its own. In stage 2 it pushes a message request
on its vector with the count of CQEs issued so far, so it follows the same
rules as a CQ's message: it leaves after the B responses of every CQE issued
before it, and a masked vector holds it pending.

RAMs
----

============ ===== ===== ===================================================
RAM          Depth Width Contents
============ ===== ===== ===================================================
CQ state     1,024 168   valid, error, armed, size, vector, base, producer,
                         consumer, count, time, count since arm, first tick
Timer        1,024 18    deadline valid and deadline tick
Vectors      64    94    address bits 63:2 and data
============ ===== ===== ===================================================

All three are ``vtr_ram_1r1w`` instances and map to register-file macros.
The initialization sweep clears the CQ state and timer RAMs (``CQ_COUNT``
cycles). Vectors are masked by reset, so their RAM needs no clearing.

Ports
-----

=============================== === =============================================
Port                            Dir Description
=============================== === =============================================
``s_cmd_*``                     in  ``op`` (0 CQ create, 1 destroy, 2 query,
                                    3 vector set), ``index`` (CQ or vector,
                                    ``INDEX_W`` bits, the wider of the two),
                                    ``data`` (mailbox words 0 to 3)
``m_cmd_done_valid``, ``status`` out 0 OK, 2 ``IN_USE``, 3 ``NOT_FOUND``
``s_cqdb_*``                    in  ``cq``, ``consumer``, ``arm``
``s_scqe_*``                    in  ``conn``, ``gen``, ``cq``, ``wr_id``,
                                    ``byte_count``, ``index``, ``opcode``,
                                    ``status``
``s_rcqe_*``                    in  the same without ``opcode`` (0x81)
``m_cq_event_*``                out ``cq``, ``cause``: CQ entered error
``s_event_irq_*``               in  ``vector``: event message request
``stat_*``                      out overflow, doorbell error, message error pulses
``m_cqe_*``, ``m_msix_*``       out host port write clients, with their B inputs
=============================== === =============================================

Rules for verification
----------------------

- CQEs of one channel keep their order. Channels are interleaved freely, so
  a producer keeps all CQEs of one work queue on one channel.
- Every CQ that enters error is reported once on ``m_cq_event_*``, in the
  order of stage 2. The message of an event interrupt request is written
  after the B responses of every CQE issued before the request was taken.
- A doorbell is ignored and pulses ``stat_doorbell_error`` when its CQ does
  not exist or ``(q - c) > (p - c)``.
- The ``stat_*`` overflow and doorbell pulses come from stage 2, two cycles
  after the edge that accepted the operation. An operation still in the
  pipeline when ``rst`` rises is dropped without a pulse.
- The generation inputs are not looked at.

Rate
----

The ``completion_rate`` run of the unit bench offers a CQE on both channels
in every cycle to 16 CQs, with every host write answered after 333 cycles
(1 us) and no backpressure. It fails when fewer than one CQE in six cycles
is taken.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Result (``make test T=completion_rate``, both simulators)
   * - CQEs taken at 1 us write latency
     - one every 6 cycles
     - one every 5.21 cycles (576 in 3,000)

Not built
---------

- Checking that no connection names a CQ on destroy is left to the
  register block.
