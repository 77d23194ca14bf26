Completion unit
===============

``vtr_completion`` writes CQEs into the CQ rings in host memory, moderates
interrupts per CQ, sends MSI-X-style interrupt messages and keeps the
asynchronous event queue. Every request, whatever its source, is one
operation on a single read-modify-write pipeline over the CQ state RAM, so
doorbells, CQEs, timers and commands on one CQ are applied one at a time in
the order they were issued.

Pipeline
--------

- **Issue.** A round-robin arbiter picks among eight sources: commands, CQE
  host errors, moderation timer hints, CQ doorbells, connection error events
  and the send, receive and flush CQE channels. An operation is issued only
  every other cycle and only while the CQE and message queues have room for
  two more entries. The CQ record read starts in the issue cycle.
- **Stage 1.** The RAM data arrives. When the previous operation wrote the
  same CQ in the issue cycle, the written record is forwarded instead.
- **Stage 2.** The record is updated and written back, and the stage pushes
  at most one CQE, one message request and one event.

Issuing every other cycle gives 167 M operations per second, which covers a
receive CQE every six cycles plus send CQEs and doorbells. The forwarding
path then covers exactly one earlier write, which the checker asserts.

CQE writes and messages
-----------------------

- A CQE is one 32-byte half of a 64-byte beat at ``base + (producer mod 2^n)
  x 32``, with the phase bit ``1 - ((producer >> n) & 1)``. AW and W go out
  together on the host port's CQE client, and the CQ number of each write
  waits in a 16-entry list for its B response (B returns in order on one ID).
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
written. The CQ enters error and raises event type 2 with cause 0, and that
CQE and every later one for the CQ pulse ``stat_cq_overflow``. A CQE for a CQ
that does not exist is discarded and counted the same way. Events go to a
64-entry FIFO. An event that finds it full is lost and sets the overflow
flag. With ``cfg_event_enable`` set, every queued event also sends a message
on ``cfg_event_vector``.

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
``s_scqe_*``, ``s_fcqe_*``      in  ``conn``, ``gen``, ``cq``, ``wr_id``,
                                    ``byte_count``, ``index``, ``opcode``,
                                    ``status``
``s_rcqe_*``                    in  the same without ``opcode`` (0x81)
``s_cerr_*``                    in  ``conn``, ``cause``: event type 1
``cfg_event_vector``, ``enable`` in  from ``EVENT_VECTOR``
``event_pop``, ``event_head``   --  ``EVENT_DATA`` read and value
``event_count``, ``overflow``   out ``EVENT_STATUS``
``stat_*``                      out overflow, doorbell error, message error pulses
``m_cqe_*``, ``m_msix_*``       out host port write clients, with their B inputs
=============================== === =============================================

Rules for verification
----------------------

- CQEs of one channel keep their order. Channels are interleaved freely, so
  a producer keeps all CQEs of one work queue on one channel.
- A doorbell is ignored and pulses ``stat_doorbell_error`` when its CQ does
  not exist or ``(q - c) > (p - c)``.
- The ``stat_*`` overflow and doorbell pulses come from stage 2, two cycles
  after the edge that accepted the operation. An operation still in the
  pipeline when ``rst`` rises is dropped without a pulse.
- The generation inputs are not looked at.

Not built
---------

- Checking that no connection names a CQ on destroy is left to the
  register block.
