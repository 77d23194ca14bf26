Register block
==============

``vtr_csr`` is the AXI4-Lite slave of the block. It holds the global
registers, the command mailbox, the doorbell forwarding, the event FIFO and
every statistics counter. It is also the only writer of the configuration
record, so every change of a connection's state goes through it: the
commands, and the errors that other units report.

A command runs in one of two sequencers, chosen by its opcode. It first
checks every argument and every piece of state it depends on (the
configuration record, the hash bucket, the CQ and region tables) and only
then starts changing things, one unit operation at a time. A command that
fails a check changes nothing. A command never has to be undone, because a
unit is only asked for a change that cannot be refused.

The register block is built from these modules:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``vtr_csr``
     - AXI4-Lite port, global registers, arguments, doorbells, event FIFO
   * - ``vtr_csr_seq``
     - dispatch: the mailbox state (pending, busy, opcode, error code), the
       choice of error report and the start of one sequencer at a time
   * - ``vtr_csr_conn_seq``
     - steps of ``CONN_CREATE``, ``CONN_MODIFY``, ``CONN_DESTROY``,
       ``CONN_QUERY`` and the error reports, with the results and type 1
       events
   * - ``vtr_csr_table_seq``
     - steps of the region, CQ and vector commands, with the region and CQ
       tables
   * - ``vtr_csr_payload``
     - argument decode, argument checks and the payload of every unit
       operation, from the arguments, the connection step and the held
       configuration record, with no state of its own
   * - ``vtr_csr_refs``
     - CQ reference counts and their sweep
   * - ``vtr_csr_stats``
     - counters

The opcodes, error codes and connection step numbers are in
``vtr_csr_steps.vh``.

Register port
-------------

We take one write and one read at a time. AW and W are accepted together or
in either order, and the write is acted on once both are held. Register
writes take one cycle, a doorbell waits until its unit takes it, and the B
response follows. A read is answered three cycles after AR is accepted: the
first cycle registers the address, the second selects the raw value (for a
counter its two 24-bit halves and a pending carry) and the third adds the
carry and registers ``rdata``. The AXI4-Lite port answers from the first
cycle after reset, also during the initialization sweep.

A write answers SLVERR, with no effect, when ``wstrb`` is not all ones, when
it is a command opcode or a doorbell written during the sweep, or when it is
an opcode or argument written while a command is busy. An opcode written
during the sweep also sets ``CMD_STATUS`` to the opcode with error
``INITIALIZING``.

Global registers are held clamped, so a value written outside a field's range
reads back as the nearest legal value. ``DESC_CREDIT`` is clamped to 1 to 64
in both fields, ``ACK_COALESCE`` to 1 to 64, ``CC_SWEEP`` to 16 or more and
``RNR_DELAY`` to 8 to 1,001,001.

Command sequencers
------------------

The dispatch starts a command once its opcode has been accepted and both
sequencers are at rest. The four connection commands go to the connection
sequencer and the five region, CQ and vector commands to the table
sequencer. An unknown opcode is finished by the dispatch itself with
``BAD_ARGUMENT``. A sequencer signals the end of its command for one cycle
with its error code, which the dispatch copies into ``CMD_STATUS`` as it
clears busy. Commands are rare and no rate is specified for them, so each
sequencer runs one command at a time. The register port and the doorbells
are served in ``vtr_csr`` and never wait for a command.

A sequencer walks the steps below for each opcode. A check step reads state
and records the lowest error code that applies. After the last check the
sequencer either finishes with that code or runs the action steps. Each
action step issues one operation on one port and waits for its answer
(``done`` for the units with a done port, the handshake for the units that
act on acceptance). Placement is driven by the connection sequencer at
create and by the table sequencer for regions, never by both at once.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Command
     - Checks
     - Actions, in order
   * - ``CONN_CREATE``
     - argument ranges, configuration snapshot (state ``FREE``), CQ table
       (both CQs created), hash query (number not present, bucket not full)
     - configuration writeback (``READY``, generation + 1), requester lock
       and writeback, responder lock and writeback, gap create, timer
       create, pacer clear, pacer rates, CC rate, work-queue create,
       placement connection, ACK engine create, CQ reference counts, hash
       insert
   * - ``CONN_MODIFY``
     - argument ranges of the selected fields, configuration snapshot
       (not ``FREE``)
     - pacer rates and CC rate (bit 0), configuration writeback (bits 1, 2
       and 3), timer modify with the new RTO (bit 2), and for bit 3 on a
       ``READY`` connection the work-queue and ACK engine error operations
       and the event
   * - ``CONN_DESTROY``
     - configuration snapshot (not ``FREE``)
     - hash remove, configuration writeback (``DRAIN``), pacer clear, timer
       destroy, ACK engine destroy, wait for the read tags busy at that
       point, work-queue destroy, gap destroy, CQ reference counts,
       configuration writeback (``FREE``)
   * - ``CONN_QUERY``
     - configuration snapshot (not ``FREE``)
     - requester and responder snapshots, gap tracker query (expected
       PSN), timer query (current RTO), work-queue fetch query (done
       indices), results
   * - ``REGION_REGISTER``
     - argument ranges, region table
     - placement register
   * - ``REGION_DEREGISTER``
     - region table
     - placement deregister
   * - ``CQ_CREATE``
     - argument ranges, CQ table
     - completion CQ create
   * - ``CQ_DESTROY``
     - CQ table, CQ reference count
     - completion CQ destroy
   * - ``VECTOR_SET``
     - address alignment
     - completion vector set

The hash entry is inserted last at create and removed first at destroy, so a
packet is looked up only while every unit holds the connection. Destroy
takes ``tag_busy`` of the host port once pacing, timer and ACKs are stopped,
and waits until every tag of that set has been free once. The set covers the
reads of every connection, so the wait can be longer than strictly needed,
but it is bounded by the host latency.

The generation is read from the configuration record and incremented at
create. Destroy keeps it, so the next create of the index moves on.

Connection errors
~~~~~~~~~~~~~~~~~

Units that move a connection to error report it on ``s_error``
(connection, generation and completion status). The dispatch takes a report
only when both sequencers are at rest and no opcode is waiting, so a report
that arrives during a command is served after it. Among several ports the
lowest one wins, and the connection sequencer serves the report. When the
configuration record still has that generation and is ``READY``, it writes
the record as ``ERROR`` with the cause, queues event type 1 and counts
``CONN_ERRORS`` (and ``RETRY_EXCEEDED`` for that cause). Otherwise the
report is dropped. Either way ``m_error_done`` pulses for the port once the
report is finished. The reporting unit has already stopped the connection's
traffic, so we send no operation back to it. Move to error by ``CONN_MODIFY`` does the same with
cause ``FLUSHED`` and, because no unit has seen the error yet, also sends
the error operation to the work-queue fetch and the ACK engine.

The error cause lives in bits 455:448 of the configuration record, above the
fields that ``rtl/vtr_defs.vh`` names.

Command ports
-------------

The units built first have their own command ports, and we drive them as they
are.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Unit
     - Port
     - Use
   * - context store
     - one client, ``m_ctx_req_*``, ``s_ctx_rsp_*``
     - configuration snapshot and writeback, requester and responder lock and
       writeback at create, snapshots for query
   * - receive parser
     - ``m_hash_cmd_*``, ``s_hash_cmd_done_*``
     - op 0 query, 1 insert, 2 remove, by local connection number; status
       bit 0 found, bit 1 full
   * - gap tracker
     - ``m_gap_cmd_*``
     - create with the initial receive PSN, destroy
   * - timers
     - ``m_timer_setup_*``
     - create with the RTO, destroy
   * - pacer
     - ``m_pacer_clear_*``, ``m_pacer_rate_*``
     - clear at create and destroy, rates at create and modify
   * - CC
     - ``m_cc_rate_*``
     - peak at create and modify
   * - host port
     - ``tag_busy``
     - read tags busy, for the destroy wait
   * - gap tracker, timers
     - ``m_gap_query_*``, ``m_timer_query_*``
     - expected PSN and current RTO for a query, answered by one pulse
   * - work-queue fetch
     - ``m_wq_query_*``, ``s_wq_query_*``
     - send and receive done indices for a query (RES7), answered with a
       valid that waits for ready

The units built alongside take a generic port. The csr drives
``m_<unit>_cmd_valid``, ``op`` (2 bits), ``index`` (12 bits, the connection,
region, CQ or vector), ``gen`` (8 bits) and ``data``, holds them until
``m_<unit>_cmd_ready``, and then waits for one ``s_<unit>_cmd_done_valid``
pulse with ``s_<unit>_cmd_done_status`` (4 bits). Only one operation is
outstanding on a port, and a done in the cycle of the handshake counts. A
unit must answer every operation it accepts, also one for a connection it
does not hold, or the command never completes. The generation is that of the
connection for connection operations and zero for region, CQ and vector
operations.

Placement, ``m_placement_cmd_*``, data 248 bits. The status is the command
error code (0 ``OK``, 3 ``NOT_FOUND``, 6 ``REGION_BUSY``), and any other value
than 0 ends the command with it.

==== ============== ========== ==================================================
Op   Operation      Index      Data fields used
==== ============== ========== ==================================================
0    register       region     base, length, table, key, domain, rights, page
1    deregister     region     none
2    connection     connection domain, MTU (sent at create, with the generation)
==== ============== ========== ==================================================

======== =====================================
Bits     Field
======== =====================================
63:0     base virtual address
127:64   length in bytes
191:128  page-table base
223:192  key
239:224  protection domain
243:240  rights (``VTR_ACC_*`` bit order)
245:244  page size code
247:246  MTU code
======== =====================================

Work-queue fetch, ``m_wq_cmd_*``, data 156 bits. The status is ignored.

==== ============== ========== ==================================================
Op   Operation      Index      Data fields used
==== ============== ========== ==================================================
0    create         connection all
1    destroy        connection none
2    move to error  connection none
==== ============== ========== ==================================================

======== =====================================
Bits     Field
======== =====================================
63:0     send queue base
127:64   receive queue base
131:128  send queue size, log2 entries
135:132  receive queue size, log2 entries
145:136  send CQ
155:146  receive CQ
======== =====================================

Completion unit, ``m_completion_cmd_*``, data 128 bits. The data is
argument words 0 to 3 unchanged (``ARG0`` in bits 31:0), so the fields sit
where the command tables of the interface put them, and the completion unit
decodes them. The index is the CQ number or, for a vector set, the vector.
The status uses the mailbox error codes. A nonzero status becomes the
command's error code and leaves the CQ table unchanged.

==== ============== ========== ==================================================
Op   Operation      Index      Data fields used
==== ============== ========== ==================================================
0    CQ create      CQ         size, vector, ring base, moderation count and time
1    CQ destroy     CQ         none
3    vector set     vector     mask, message address and data
==== ============== ========== ==================================================

Op 2 (CQ query) is not sent.

ACK engine, ``m_ack_cmd_*``, data 24 bits (the initial send PSN at create,
zero otherwise). None of its operations can fail, so the done pulse carries
no status and ends the step.

==== ============== ========== ==================================================
Op   Operation      Index      Meaning
==== ============== ========== ==================================================
0    create         connection forget any request queued for the index
1    destroy        connection stop ACKs and drop queued requests
2    move to error  connection stop ACKs for the connection
==== ============== ========== ==================================================

Doorbells
---------

A doorbell is checked for its index (below ``CONN_COUNT``, or a created CQ)
and then passed on. A send or receive queue doorbell for the connection that
a running ``CONN_CREATE`` names is refused too, because the work-queue fetch
already holds the connection before the create completes. Send and receive queue doorbells go to the work-queue
fetch on ``m_wq_db_*`` (``recv`` set for the receive queue), CQ doorbells to
the completion unit on ``m_cq_db_*``. The units apply the index rules
themselves and pulse ``wq_db_ignored`` and ``cq_db_ignored``, which we count
in ``DOORBELL_ERRORS`` together with our own refusals. The B response of a
doorbell is sent when its unit has taken it.

Events
------

Events wait in a 64-entry FIFO of flops. A read of ``EVENT_DATA`` pops it.
Type 1 comes from the connection sequencer, type 2 from the completion unit on
``s_cq_event_*``. A type 1 event has priority over a type 2 event in the same
cycle, and the other waits. ``s_cq_event_ready`` never waits for room: an
event that finds the FIFO full is dropped and sets the overflow bit. When an event is pushed and ``EVENT_VECTOR`` bit
31 is set, a request for the vector's message is raised on ``m_event_irq_*``.
Requests raised while one waits are merged into it. The completion unit takes
the request and writes the message, after the B responses of the CQEs it has
issued, and holds it while the vector is masked.

Statistics
----------

Each counter is 48 bits, kept as two 24-bit halves with a registered carry
between them, so no adder is longer than 24 bits. A read adds the pending
carry to the upper half. Reading a low word copies bits 47:32 into the
holding register, which any high word read returns.

Counter increments arrive on ``stat_inc``, two bits per counter in the order
of the table at ``0x2100`` (counter ``n`` at ``0x2100 + 8n``), so two
sources may be added in one cycle. Frame counters and byte counters come from
the frame ports (``stat_tx_frame_*`` and ``stat_rx_frame_*``), and their
``stat_inc`` bits are ignored, as are those of ``RETRY_EXCEEDED``,
``DOORBELL_ERRORS`` and ``CONN_ERRORS``, which we count ourselves. Drops come
on two ports (``stat_drop_valid`` bit 0 from the receive parser, bit 1 from
admission), and both are counted in the same cycle, so a burst of drops is
never undercounted. The lateness histograms take the release lateness from the
pacer (``stat_release_*``) and the port lateness from the builder
(``stat_port_*``). A clear and an increment in the same cycle leave the
counter at zero.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Wrapper and macro class
   * - CQ reference counts
     - 1,024 x 14
     - ``vtr_ram_1p``, SRAM
   * - CQ and region tables
     - 1,024 + 1,024 bits
     - flops
   * - Event FIFO
     - 64 x 32
     - ``vtr_fifo``, flops
   * - Counters
     - 64 x 49
     - flops

The reference counts are cleared by our own sweep of 1,024 cycles after reset.
``STATUS.INIT_DONE`` is the AND of that sweep and ``units_init_done``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst``
     - in
     - clock, synchronous reset
   * - ``units_init_done``
     - in
     - every other unit has finished its sweep
   * - ``init_done``
     - out
     - our sweep and ``units_init_done``
   * - ``s_axil_*``
     - in/out
     - AXI4-Lite slave, as in the interface note
   * - ``cfg_*``
     - out
     - global register values: enable, MAC, IPv4, IPv6, UDP port, send and
       receive credit, coalescing, CC factor, interval, step and sweep, RNR
       delay, retry limit
   * - ``m_ctx_req_*``, ``s_ctx_rsp_*``
     - out/in
     - context store client
   * - ``m_hash_cmd_*``, ``s_hash_cmd_done_*``
     - out/in
     - receive parser hash table
   * - ``m_gap_cmd_*``
     - out
     - destroy, conn, psn
   * - ``m_timer_setup_*``
     - out
     - conn, destroy, rto
   * - ``m_pacer_rate_*``, ``m_pacer_clear_*``
     - out
     - conn, peak, average, burst
   * - ``m_cc_rate_*``
     - out
     - conn, peak
   * - ``tag_busy``
     - in
     - host port read tags busy
   * - ``m_<unit>_cmd_*``, ``s_<unit>_cmd_done_*``
     - out/in
     - generic ports of placement, work-queue fetch, completion unit and
       ACK engine
   * - ``m_wq_db_*``
     - out
     - recv, conn, index
   * - ``m_cq_db_*``
     - out
     - cq, index, arm
   * - ``wq_db_ignored``, ``cq_db_ignored``
     - in
     - doorbells refused by the units
   * - ``s_error_*``
     - in
     - ``ERROR_PORTS`` connection error reports: conn, gen, status
   * - ``m_error_done``
     - out
     - one pulse per port when its report has been served or dropped
   * - ``s_cq_event_*``
     - in
     - CQ entered error: cq, cause
   * - ``m_event_irq_*``
     - out
     - event interrupt request: vector
   * - ``stat_*``
     - in
     - counter increments, frames, drops and lateness

Timing
------

At full size the block meets 3,000 ps with 553.6 ps of slack by the
synthesis layout estimate (``make synth TOP=vtr_csr``). The worst path runs
from the region length argument through the 32-bit sum of the upper end of
a region to the table sequencer's error code.

Verification rules
------------------

The bound checker (``dv/csr/vtr_csr_chk.sv``) holds these rules.

- AXI4-Lite: at most one write and one read in flight, a response only after
  its request, B and R held with stable payload until taken, only OKAY or
  SLVERR, and every ready and valid low in reset.
- The context store and hash ports hold their payload while valid waits for
  ready. A generic port and the hash port never have two operations
  outstanding, and the handshake-only ports keep their step until taken.
- At most one unit operation is driven at a time, none during the sweep, and
  none outside a busy command except the error reports, which use only the
  context store.
- The work-queue query holds its connection until taken, has at most one
  query open, and takes an answer only while one is open.

A second checker (``dv/csr/vtr_csr_seq_chk.sv``), bound to the dispatch,
holds these rules.

- At most one start per cycle (connection command, table command, error
  report or refusal of an unknown opcode), and only with both sequencers at
  rest. Each sequencer leaves rest in the cycle after its start.
- The two sequencers never run at once and never drive placement together.
- A report starts only with the mailbox idle and no opcode waiting.
- Busy is held only while an opcode waits or a sequencer runs, a command
  ends only while busy, and busy clears in the cycle after its end.

The bench (``dv/csr/vtr_csr_tb.sv``) runs at 64 connections with models of
every unit port. It predicts each command's error code, its unit operations
in order with their payloads, the records written and the results, and
compares them with a log of what the models took. Unit models answer after
random delays and with random ready. The gap tracker, timer and work-queue
query models answer with values that only the bench derives from the
connection, so every query result is traced to its own port. Placement
refuses a region register now and then, and the completion unit a CQ or
vector command. Scenarios are chosen by plusarg:

=============== ===========================================================
Scenario        Checks
=============== ===========================================================
``registers``   reset values, an access in the first cycle after reset,
                SLVERR during the sweep, read-back with clamping, partial
                strobes, unused addresses, busy refusals, doorbells during a
                create
``commands``    300 random commands with argument faults, error reports and
                doorbells between and during commands, the destroy wait on
                read tags, events and the two internal counters, then one
                hash bucket filled, a create into it when full and a
                repeated number
``stats``       every counter and bin under random increments, the carry
                into the upper half, clear, event overflow and the event
                interrupt
``reset``       reset in the middle of a create, then reset values and more
                commands
=============== ===========================================================

Not built
---------

- The high word of a counter is only reached after 2^32 increments, so the
  bench checks the holding register at zero only.
