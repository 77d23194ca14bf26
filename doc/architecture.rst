Architecture
============

Vettore-RNIC is one synchronous block on one 333 MHz clock with one
synchronous reset. Thirteen units sit between the register port, the host
port and the two MAC streams, and ``vtr_top`` only instantiates and connects
them. What the ports and registers show is fixed in :doc:`interface`. This
note covers how the units share the work, where state lives, and the budgets
the units are built to. Each unit's own note is listed at the end.

.. code-block:: text

                 AXI4-Lite                          AXI4 host memory
                     |                                     |
                 vtr_csr ---- commands ----+        vtr_host_port
                     |                     |         |     |     |
               doorbells            vtr_ctx_store   reads writes B/R
                     |                     |         |     |
     vtr_wq_fetch -> vtr_pacer -> vtr_tx_builder -> m_axis_tx -> MAC
           ^            ^   ^          ^
           |          vtr_cc |     ACK requests
           |            ^  vtr_rto_timer  |
           |            |         ^       |
     s_axis_rx -> vtr_rx_parser -> vtr_gap_tracker -> vtr_placement -> vtr_completion
                        |                   |
                        +-> vtr_ack_engine <+

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Module
     - Job
     - Main storage
   * - ``vtr_csr``
     - AXI4-Lite registers, command mailbox, doorbells, events, statistics
     - flops
   * - ``vtr_ctx_store``
     - configuration, requester and responder records, 64-line active cache
       with locked read-modify-write and forwarding
     - three record SRAMs, cache
   * - ``vtr_wq_fetch``
     - send and receive rings, descriptor prefetch with per-connection
       credit, descriptor store, responder read work, receive descriptor cache
     - queue state, 2,048 send descriptors, 1,024 read work items, 1,024
       receive descriptors
   * - ``vtr_pacer``
     - rate state, reciprocal unit, fine and coarse wheels, releases
     - rate SRAM, wheel slot SRAMs
   * - ``vtr_tx_builder``
     - choice of retransmission or primary data, segmentation, payload reads,
       staging, header build, CRC-32 and UDP checksum, ACK frames, the
       transmit stream
     - staging, two 1R1W banks by beat parity
   * - ``vtr_rx_parser``
     - ingress buffer, IPv4 and IPv6 parsing, CRC and checksums, hash lookup,
       source check, drop counting
     - ingress buffer, hash table
   * - ``vtr_placement``
     - region table, key, bounds and rights checks, page walks with a
       look-ahead port, translation cache, realigned writes, write fence,
       transmit payload translation
     - region SRAM, translation cache
   * - ``vtr_gap_tracker``
     - expected and highest PSN, missing ranges from the shared pool, window
       and duplicate verdicts, SACK snapshot
     - gap SRAM, 8 pool banks with free lists
   * - ``vtr_ack_engine``
     - receive side ACK requests and ACK contents; send side cumulative
       advance, hole marking, retirement, ECN echo to CC, timer restarts
     - pending ACK queue
   * - ``vtr_rto_timer``
     - two-level timer wheel, backoff, retry count
     - timer SRAM, slot heads and tails
   * - ``vtr_cc``
     - multiplicative decrease on ECN echo, additive increase sweep
     - CC SRAM
   * - ``vtr_completion``
     - CQEs in order, CQ moderation and arming, interrupt messages, events
     - CQ SRAM, vector table
   * - ``vtr_host_port``
     - AXI4 master, read tag pool with reserves, R routing, write
       arbitration, B routing
     - tag table

The library (``rtl/lib``) holds the FIFO, skid buffer, round-robin arbiter,
the one-port and 1R1W RAM wrappers and the two-stage 512-bit CRC-32.

Receive pipeline
----------------

1. **Ingress.** Whole frames are written to the 32 KiB ingress buffer. The
   header of each frame is also passed at once to placement's walker through
   a look-ahead port, so a translation miss is walked while the frame is
   still arriving. A frame that finds no room is dropped whole.
2. **Parse and CRC.** The parser checks the Ethernet, IP and UDP headers,
   the checksums and the CRC trailer. A packet is never placed before its
   CRC passes, because a flipped header bit could otherwise send payload into
   a buffer of another message. This is the one store-and-forward point.
3. **Lookup.** A 4-way hash table maps the destination connection number to
   the local index, and the source address is checked against the
   configuration snapshot. The generation read here travels with the packet.
4. **Gap read and admission.** The gap tracker reads the connection's gap
   word and its ranges (one access per pool bank) and gives a verdict. Beside
   it, admission checks the receive descriptor, the region, the SEND length
   and a free responder slot. A duplicate requests an ACK and stops here.
5. **Commit.** Only a packet that is both accepted and admitted changes the
   gap state. The packet takes with it a snapshot of the new expected PSN and
   the 64-bit bitmap from the same read.
6. **Placement.** Placement translates through the cache, splits at page and
   4 KiB boundaries and issues realigned writes in packet order on one write
   ID, so B responses return in order.
7. **Write fence.** Every admitted packet enters a FIFO in admission order
   with its connection, PSN, flags and snapshot, and leaves when the B
   responses of its writes and of all earlier packets are back. Packets with
   no writes pass in order too.
8. **Responder update.** The packet leaving the fence locks the responder
   record, writes its snapshot as the placed PSN and bitmap, and acts on the
   PSNs the placed PSN passes: receive completions, completion of the oldest
   read, queuing of read response work.
9. **Completions and ACKs.** Completions go to the completion unit, retire
   requests and ECN marks to the ACK engine, ACK requests to the ACK engine,
   which builds each ACK from the newest responder record.

The snapshot rule is what keeps ACKs honest. The snapshot taken after packet
``p`` covers exactly the packets admitted up to ``p``, and all of them have
left the fence when ``p`` does, so the placed view never claims a PSN whose
bytes are not in host memory.

Transmit pipeline
-----------------

1. **Wake-up.** A doorbell, an admitted READ_REQUEST reaching the placed
   PSN, a marked hole, a reopened window, an RNR wait ending or a timeout
   sends a wake-up to the pacer.
2. **Schedule.** The pacer keeps each connection idle, scheduled or in
   service. A wake-up of an idle connection inserts it at the later of now
   and its next departure. A wake-up during service sets a pending bit.
3. **Release.** A fine slot's list is read one slot before it opens and its
   entries are released at their exact cycles, or in the next free cycle
   when several fall due together.
4. **Build.** The builder picks a retransmission or the next primary packet
   by the connection's mode, locks the requester record, segments, checks
   and translates the local buffer, allocates staging for the whole packet
   and issues payload reads of at most 256 bytes, one tag each. A tag is
   freed at its last R beat.
5. **Checksum pass.** When a packet's data is all staged, an in-order pass
   computes the CRC-32 and, on IPv6, the UDP checksum that covers the CRC.
6. **Send pass.** The frame streams out without gaps. The two staging banks
   by beat parity let both passes read a beat every cycle.
7. **Report.** The builder returns the frame bytes and whether work remains,
   and the pacer computes the next departure and reinserts or idles the
   connection.

ACK frames from the ACK engine go between data frames, at most four in a
row while data waits.

Pacing arithmetic
-----------------

Rates are held as 8.24 fixed-point bytes per cycle. A pipelined reciprocal
unit (table seed and Newton-Raphson, no divide operator) turns the effective
peak and average, the smaller of the programmed rate and the CC rate, into
cycles per byte whenever either changes. Departure times are 40.8 fixed-point
cycle counts. Each departure is computed from the ideal schedule, never from
an actual release, and a release more than 16 cycles late shifts the whole
schedule by the excess, so catching up can never exceed the peak.

The fine wheel has 4,096 slots of 8 cycles (98.3 us) and the coarse wheel
4,096 slots of 2^15 cycles (403 ms). A coarse slot is moved into the fine
wheel ahead of time, and an entry only enters a fine slot that the pointer
has passed in the current turn, so entries never alias. Slots are singly
linked lists, so an insert is one head access. A fine slot holds two chains
that are walked in turn, one entry a cycle, and slots are read two ahead of
the open one (see :doc:`arch/pacer`).

Send side reliability
---------------------

Every transmitted message takes the connection's next transmit message
sequence. The message-start bitmap, aligned to the oldest unacknowledged
PSN, gives a PSN's message by a population count, and the descriptor store
finds the descriptor by a set-associative lookup on connection and sequence.
A retransmission re-reads its payload from host memory at ``index x MTU``,
so there is no retransmit buffer.

The timer wheel has 2,048 near slots of one tick and 1,024 far slots of
1,024 ticks. Slot lists are doubly linked, so a restart unlinks the entry
and inserts it at its new deadline at once. A far slot is cascaded at least
1,024 ticks before it opens, so every entry of a near slot is due, and the
slot is spliced onto the expiry queue at its tick in one access. A pipeline
pops that queue onto ``m_expiry`` one expiry a cycle, and an arming has
fired for the rest of the block when its expiry leaves there. Each arming
carries a count, so an expiry of a replaced arming is dropped.

State ownership
---------------

Every field has one writer. The context store serializes the two records
that several units update, and each unit keeps its own RAMs for the rest.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - State
     - Written by
     - Kept in
   * - Configuration: addresses, ports, remote connection, MTU, queues, CQs,
       domain, mode, generation, state
     - commands
     - context store, configuration SRAM
   * - Requester record: next and oldest unacknowledged PSN, message-start,
       hole and retransmitted bitmaps, cursor, sequences, retry count, RNR wait
     - builder and ACK engine, locked
     - context store
   * - Responder record: placed PSN and bitmap, message-end and read-request
       bitmaps, receive sequence, reads done, ECN seen, coalescing count,
       pending NAK
     - fence exit and ACK engine, locked
     - context store
   * - Expected PSN, highest PSN, range pointers
     - gap tracker
     - gap SRAM and pool
   * - Rates, reciprocals, burst state, next departure, wheel links
     - pacer (rates from commands, caps from CC)
     - pacer
   * - CC rate and its timestamps
     - CC
     - CC SRAM
   * - Deadline, RTO, backoff, links, arming count
     - timers
     - timer SRAM
   * - Ring indices, credit, descriptors, read work
     - work-queue fetch
     - work-queue fetch
   * - Regions, translations
     - commands, walker
     - placement
   * - CQ indices, arming, moderation, vectors
     - completion unit, commands
     - completion unit

A locked record is written back within 16 cycles, and no client waits on
anything outside the store while holding a lock. A second lock of the same
record waits and is answered with the written-back value, forwarded without
a second SRAM read.

RAMs
----

RAMs sit behind ``vtr_ram_1p`` and ``vtr_ram_1r1w``. An array over 4,096
bits maps to the one-port ``fakeram7`` macros of the ASAP7 platform, with the
tiling of least cost. A macro costs its footprint with the 2 um halo plus
200 um2 for the routing channel along its pin edge, so a few large macros
win over a field of small ones. The register-file macros are not used,
because no layout of one has routed clean (see :doc:`layout`, "Macro
trials").

A 1R1W array over the limit is two one-port banks of the same tiling, each
holding every row, and a live-value table of one flop per row. The read
takes the bank that the table names for its row, and the write of the same
cycle goes to the other bank, or to bank 0 when there is no read. The table
then records the written bank for that row. A read of the row being written
therefore returns the old data, as the flop build does. The table is
reset to bank 0, unlike the banks, because it decides which bank every
read and write takes. Left unknown, it turned the bank of a write unknown
whenever the same cycle read a row never written. The cost is twice the macro bits
of a 1R1W array and a table read in front of the bank address.

The receive cache's page RAM of 32,768 rows is one port instead, with a
held write and no table, because its user never writes in two cycles
that both read (see :doc:`arch/wq_fetch`).

The table is our estimate for the default build. The unit notes give the
final widths.

.. list-table::
   :header-rows: 1
   :widths: 30 22 14 34

   * - RAM
     - Depth x width
     - Kind
     - Macros
   * - Context configuration
     - 4,096 x 512
     - 1P
     - 32 ``fakeram7_256x256``
   * - Context requester
     - 4,096 x 448
     - 1P
     - 24 ``fakeram7_2048x39``
   * - Context responder
     - 4,096 x 320
     - 1P
     - 18 ``fakeram7_2048x39``
   * - Gap word
     - 4,096 x 128
     - 1P
     - 8 ``fakeram7_2048x39``
   * - Gap pool (8 banks)
     - 512 x 48 each
     - 1P
     - 32 ``fakeram7_128x64``
   * - Hash table
     - 1,024 x 148
     - 1P
     - 20 ``fakeram7_256x32``
   * - Pacer rate state
     - 4,096 x 320
     - 1P
     - 18 ``fakeram7_2048x39``
   * - Pacer fine and coarse slots
     - 4,096 x 29 and 4,096 x 13
     - 1P
     - 4 ``fakeram7_2048x39``
   * - Timer entries
     - 4,096 x 80
     - 1P
     - 6 ``fakeram7_2048x39``
   * - Timer near and far slots
     - 2,048 x 25, 1,024 x 25
     - 1P
     - 1 ``fakeram7_2048x39``, 4 ``fakeram7_256x32``
   * - CC state
     - 4,096 x 48
     - 1P
     - 4 ``fakeram7_2048x39``
   * - Queue state
     - 4,096 x 96
     - 1P
     - 6 ``fakeram7_2048x39``
   * - Send descriptor store
     - 2,048 x 320
     - 1P
     - 9 ``fakeram7_2048x39``
   * - Read work items
     - 1,024 x 288
     - 1P
     - 36 ``fakeram7_256x32``
   * - Receive descriptor cache
     - 1,024 x 224
     - 1P
     - 4 ``fakeram7_256x256``
   * - Region table
     - 1,024 x 256
     - 1P
     - 4 ``fakeram7_256x256``
   * - Translation cache
     - 256 x 128
     - 1P
     - 4 ``fakeram7_128x64``
   * - Staging (2 banks)
     - 384 x 512 each
     - 1R1W
     - 24 ``fakeram7_128x64`` each, twice
   * - Ingress buffer
     - 512 x 512
     - 1R1W
     - 4 ``fakeram7_256x256``, twice
   * - CQ state
     - 1,024 x 192
     - 1P
     - 24 ``fakeram7_128x64``
   * - Vector table
     - 64 x 98
     - 1P
     - 4 ``fakeram7_64x25``
   * - Read tag table
     - 128 x 64
     - 1P
     - 1 ``fakeram7_128x64``

That is about 343 macros and 1,280 bits of context per connection. The
layout runs at 256 connections, where the per-connection RAMs shrink by 16.

Budgets
-------

We recomputed every budget from the requirements.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Figure
   * - Logic per stage
     - One 32-bit add and a mux (about 1.1 ns at the slow corner) or one
       16x16 multiply (about 1.5 ns) in the 3.0 ns cycle. Wider multiplies
       take two stages.
   * - Stream capacity
     - 64 bytes a cycle is 170.7 Gb/s, so 100 Gb/s of frames uses 59% of it.
   * - Transmit
     - A 4 KiB packet is a 4,190-byte frame on IPv4 and 4,210 on IPv6, 66
       beats either way. 100 Gb/s of payload is one packet per 109.2 cycles.
   * - Staging reads
     - The checksum pass and the send pass each read 66 beats per 109
       cycles, 132 reads in all, which one read port cannot give. Two banks
       by beat parity give each pass a beat every cycle.
   * - Receive
     - A 64-byte payload packet is a 158-byte frame (178 on IPv6), 3 beats.
       One every 6 cycles is 55.5 million packets a second, so every
       per-packet RAM port and read-modify-write loop has 6 cycles.
   * - Gap tracker
     - One gap-word read and write and at most one read and one write per
       pool bank per packet, two accesses per 6 cycles on one-port RAMs.
   * - Host reads
     - 12.5 GB/s at 1 us is 12,500 bytes in flight, 49 tags of 256 bytes.
       128 tags (four held back) cover 124 x 256 bytes, 2.5 us of latency.
       At 32 tags the payload tags cover 7 KiB, so the full rate holds only
       up to 0.57 us of host latency. Page walks share the pool too. When
       every 1 KiB packet misses the translation cache at 1 us, about 12
       walks are in flight, and at most 32.
   * - Host writes
     - A 4 KiB packet at an unaligned address is 65 write beats per 109
       cycles, 60% of the write channel, plus CQEs.
   * - Staging space
     - 12.5 GB/s for 2.6 us of host latency is 32.5 KB, plus one frame in
       each pass, about 41 KB against 48 KiB.
   * - Ingress
     - 32 KiB holds seven 4 KiB frames, 1.5 us at the full stream rate.
       With 32 walks outstanding and the next page prefetched, 4 KiB
       packets at 100 Gb/s need about three new pages a microsecond. Small
       packets at one per 6 cycles are sustained only while they hit in the
       translation cache.
   * - Pacing
     - At 90% of line rate, 158-byte frames come due one every 4.7 cycles
       and 4 KiB frames one every 124. The pacer releases at most one a
       cycle, and the 16-cycle tolerance absorbs collisions within a slot.
   * - Slowest rate
     - A 4,210-byte frame at 10 Mb/s is 1.12 million cycles (3.4 ms). A
       burst gap is bounded at 2^27 cycles, the coarse wheel's span.
   * - Timers
     - A tick is 333 cycles. The far wheel spans 1,048,576 ticks, more than
       the largest RTO of 1,001,001. A full slot of 4,096 entries is spliced
       in one access and handled at one entry a cycle, 12.3 ticks.
   * - Context
     - 512 + 448 + 320 bits per connection, 5 Mbit at 4,096 connections.

The 100 Gb/s payload target exceeds what a 100 GbE line carries once
preamble, FCS and gap are counted (about 97 Gb/s at 4 KiB). The link model
runs at the stream's rate, so the target is measured at the streams.

Unit notes
----------

.. toctree::
   :maxdepth: 1
   :glob:

   arch/*

Timing at full size
-------------------

We synthesize every unit alone, and the whole design, at the default
parameters (4,096 connections) with ``VTR_MACROS`` defined, at the slow
corner with a 3,000 ps clock. ``make synth`` runs the whole design into
``build/synth``. ``make synth-units`` runs ``make synth TOP=<unit>`` once for
each unit, into ``build/synth/<unit>``. Both read ``rtl/vtr.f`` and
``syn/vtr.sdc``. With four threads (``JOBS=4``) a unit takes one to three
minutes and the whole design about 14, with 6.3 GB at its peak.

The synthesis step gives two slacks. The layout estimate times the netlist
with the buffers, clock tree and wires that layout will add, and the step
passes or fails on it. The plain path report times the netlist as written,
so a net that reaches every row of a tiled RAM (32 or 64 macro pins) shows a
delay of 1 to 3 ns that the resizer will remove. Synthesis spends spare time
on area, so a path near zero slack by the estimate is not always a long one.
The number of logic levels tells the long ones apart.

The chip constraints name only the chip's ports, so a unit's own ports carry
no delay and their paths are not timed in the standard run. A second run
gives every port of the unit the chip's budget (600 ps in, 600 ps out) from
``syn/unit_ports.sdc``. Its slack is in the column "All ports", measured by
``make synth-units SDC=syn/unit_ports.sdc SYNTH_UNITS_DIR=build/synth-ports``,
when the port delays were still on the unit's clock. The file now puts them
on a virtual clock (see :doc:`layout`), which synthesis gives no latency, so
an input path starts later by the clock tree that synthesis expects, and
the column was not rerun.

.. list-table::
   :header-rows: 1
   :widths: 15 9 9 9 26 8 8 8 8

   * - Top
     - Cells
     - Registers
     - Area (um2)
     - Macros
     - Estimate (ps)
     - Plain (ps)
     - All ports (ps)
     - Measured by
   * - ``vtr_ctx_store``
     - 62,174
     - 13,445
     - 205,158
     - 423 (32 ``fakeram7_256x256``, 384 ``fakeregfile_128x64``, 7 ``fakeregfile_64x64``)
     - 163
     - -430
     - 85
     - ``make synth-units``
   * - ``vtr_host_port``
     - 24,565
     - 7,095
     - 5,702
     - 24 ``fakeregfile_32x46``
     - 887
     - 934
     - not rerun
     - ``make synth TOP=vtr_host_port``
   * - ``vtr_csr``
     - 42,830
     - 8,887
     - 7,156
     - 4 ``fakeram7_256x32``
     - 554
     - 552
     - not rerun
     - ``make synth TOP=vtr_csr``
   * - ``vtr_rx_parser``
     - 40,236
     - 9,041
     - 24,859
     - 64 (24 ``fakeram7_128x64``, 32 ``fakeregfile_128x64``, 8 ``fakeregfile_64x64``)
     - 33
     - 246
     - 49
     - ``make synth-units``
   * - ``vtr_placement``
     - 127,781
     - 29,904
     - 65,424
     - 172 (160 ``fakeregfile_128x64``, 12 ``fakeregfile_64x64``)
     - 21
     - -89
     - 96
     - ``make synth TOP=vtr_placement``
   * - ``vtr_gap_tracker``
     - 14,802
     - 2,600
     - 43,117
     - 56 (8 ``fakeram7_2048x39``, 16 ``fakeram7_256x32``, 32 ``fakeregfile_128x64``)
     - 72
     - -267
     - not rerun
     - ``make synth TOP=vtr_gap_tracker``
   * - ``vtr_wq_fetch``
     - 154,454
     - 29,963
     - 263,842
     - 486 (32 ``fakeram7_2048x39``, 4 ``fakeram7_256x256``, 4 ``fakeram7_256x32``, 446 ``fakeregfile_128x64``)
     - 111
     - -4,188
     - not rerun
     - ``make synth TOP=vtr_wq_fetch``
   * - ``vtr_wq_rcache``
     - 224,740
     - 45,430
     - 308,051
     - 84 (76 ``fakeram7_2048x39``, 8 ``fakeram7_256x256``)
     - not run
     - not run
     - 155
     - ``make synth TOP=vtr_wq_rcache SDC=syn/unit_ports.sdc``
   * - ``vtr_completion``
     - 13,220
     - 3,360
     - 11,211
     - 34 (32 ``fakeregfile_128x64``, 2 ``fakeregfile_64x64``)
     - 73
     - -67
     - not rerun
     - ``make synth TOP=vtr_completion``
   * - ``vtr_ack_engine``
     - 53,532
     - 11,784
     - 7,441
     - none
     - 105
     - -159
     - not rerun
     - ``make synth TOP=vtr_ack_engine``
   * - ``vtr_rto_timer``
     - 4,315
     - 316
     - 48,972
     - 176 ``fakeregfile_128x64``
     - 774
     - -333
     - 793
     - ``make synth-units``
   * - ``vtr_cc``
     - 5,644
     - 1,096
     - 18,442
     - 64 ``fakeregfile_128x64``
     - 710
     - 282
     - 448
     - ``make synth-units``
   * - ``vtr_pacer``
     - 138,228
     - 31,116
     - 167,063
     - 44 ``fakeram7_2048x39``
     - 27
     - -555
     - not rerun
     - ``make synth TOP=vtr_pacer``
   * - ``vtr_tx_builder``
     - 235,356
     - 58,046
     - 62,747
     - 154 (80 ``fakeregfile_128x64``, 74 ``fakeregfile_32x46``)
     - 88
     - -5,462
     - not rerun
     - ``make synth TOP=vtr_tx_builder``
   * - ``vtr_top``
     - 1,821,149
     - 378,356
     - 2,028,716
     - 706 (34 ``fakeram7_128x64``, 392 ``fakeram7_2048x39``, 120 ``fakeram7_256x256``, 88 ``fakeram7_256x32``, 16 ``fakeram7_256x34``, 56 ``fakeram7_64x256``)
     - 74
     - -1,165
     - see Estimate
     - ``make synth``

Area counts the macros. Every unit meets the clock by the estimate, and so
does the whole design, by 74 ps on a path from the ACK engine's receive
drain queue's read pointer to its own ready. The whole design used to miss by 76 ps on a path from the ACK
engine's receive drain queue through the receive descriptor consume into
the work-queue fetch's request key. The drain outputs now leave the engine
through a two-entry register slice, which cut it. The rows of the
work-queue fetch, ACK engine and packet builder were run alone on the
current RTL after their last changes, with ``make synth TOP=<unit>`` and
two threads, and so were those of the register block, host port,
placement, gap tracker and completion unit after theirs. Their "All
ports" figures were not rerun, except placement's (``make synth
TOP=vtr_placement SDC=syn/unit_ports.sdc``). The other unit rows were
measured before the pipelining of those units was merged. The
``vtr_top`` row is on the current RTL. Synthesis spends spare time on area, so a figure close to zero
moves by tens of picoseconds between runs.

The receive cache of the work-queue fetch (``vtr_wq_rcache``) has its own
row because its first-free searches decided the whole design's timing.
With every port timed it keeps 155 ps at full size and 20.7 ps at 256
connections (``SYNTH_PARAMS=CONN_W=8``), where its worst path runs through
the state word forwarding into the live count. Its run with the chip
constraints alone was not made. The ``vtr_wq_fetch`` row was measured
before the searches became trees.

Placement forms the sum of a region's base and length in two halves over
two cycles of the region command, because synthesis built it as a 65-bit
ripple chain from the register block's command arguments into the region
table, and the page walker's entry index is a carry select of two halves
for the same reason.

The ``vtr_top`` row is on the RAM mapping that the layout uses. Every RAM is
built from the one-port ``fakeram7`` macros, and a 1R1W array is two such
banks with a live-value table (see :doc:`layout`). Its worst plain path
ends on the receive cache's entry free mask in the work-queue fetch
(``u_wq_fetch.u_recv.u_cache.entry_free_reg``), and it has not been read
out.

The unit rows are on the earlier mapping. Most of their macros are 1R1W
arrays of 4,096 entries, which tile into 32 rows of ``fakeregfile_128x64``
because no deeper 1R1W macro exists, and those tiles make the 32- and
64-pin nets that dominate their plain reports.

Worst paths
~~~~~~~~~~~

The path that the estimate finds worst in each run follows. Levels count the
cells after the start register.

.. list-table::
   :header-rows: 1
   :widths: 14 24 24 7 8 23

   * - Top
     - From
     - To
     - Levels
     - Estimate (ps)
     - Logic
   * - ``vtr_ctx_store``
     - ``u_tags.pointer_reg``
     - ``cache_forward_data_reg``
     - 46
     - 163
     - Victim choice, hazard compare, enable of the 512-bit forward register
   * - ``vtr_host_port``
     - ``init_done_reg``
     - ``tag_cookie_reg``
     - 22
     - 877
     - Read grant and free tag pick
   * - ``vtr_csr``
     - ``arg_reg``
     - ``u_seq.step_reg``
     - 42
     - 455
     - Argument checks and the sequencer's next step
   * - ``vtr_rx_parser``
     - ``u_ingress.u_crc.state_reg``
     - ``u_ingress.u_crc.m_crc_reg``
     - 25
     - 33
     - CRC combine of the folded beat
   * - ``vtr_placement``
     - ``txck.c2_vaddr_reg``
     - ``xlat`` way RAM read address
     - 50
     - 21
     - Transmit check bounds compare, then the lookup issued from the
       request, the cache arbiter and the set index
   * - ``vtr_gap_tracker``
     - ``u_update.r1_rel_start_reg``
     - ``u_update.r2_advance_reg``
     - 57
     - 34
     - Serial minimum over the eight range starts, then the advance mux
   * - ``vtr_wq_fetch``
     - ``q_sq_fetch``
     - ``is_end_reg``
     - 43
     - 111
     - From the send fetch index to the ring end flag; the gates of this path have not been read out
   * - ``vtr_completion``
     - ``s2_rec_reg``
     - ``writer.msix_fifo.wr_ptr_reg``
     - 56
     - 36
     - Moderation decision on the CQ record, vector mask lookup, interrupt FIFO push
   * - ``vtr_ack_engine``
     - ``u_rx.u_drain_fifo.rd_ptr_reg``
     - ``u_rx.u_drain_fifo.m_valid_reg``
     - 63
     - 105
     - From the drain FIFO's read pointer back to its own valid flag; the gates of this path have not been read out
   * - ``vtr_rto_timer``
     - ``u_info_ram`` row select
     - ``u_tail_ram`` write enables
     - 25
     - 774
     - Info RAM read mux and the arming update into 32 macro rows
   * - ``vtr_cc``
     - ``p2_entry_reg``
     - ``p3_sum_reg``
     - 34
     - 710
     - 32-bit rate plus increase step
   * - ``vtr_pacer``
     - ``u_insert_fifo.rd_ptr_reg``
     - ``u_wheel.u_fine_head`` bank address
     - 54
     - 27
     - insert slot against the cursor, the hold-off of a fine insert beside a
       slot read, the issue mux and the live-value table's bank select
   * - ``vtr_tx_builder``
     - ``u_send.u_info_fifo.rd_ptr_reg``
     - ``u_send.port_late_reg``
     - 50
     - 88
     - From the send pass's frame information queue to the port lateness; the gates of this path have not been read out
   * - ``vtr_top``
     - ``u_ack_engine.u_rx.u_drain_fifo.rd_ptr_reg``
     - ``u_ack_engine.u_rx.u_drain_fifo.s_ready_reg``
     - 63
     - 74
     - From the ACK engine's drain queue's read pointer back to its own ready; the gates of this path have not been read out

Paths close to the clock
~~~~~~~~~~~~~~~~~~~~~~~~

Several units keep less than 50 ps by the estimate. None misses, but each
is one change away from it, so we list what would give margin.

- **Placement** (18 ps alone, ``make pnr-synth TOP=vtr_placement
  SDC=syn/unit_ports.sdc``). The walker forms its 52-bit entry index
  (``w0_vpn_reg - w0_base_vpn_reg``) and its 58-bit entry address as carry
  selects. Each half is added in parallel, the upper one for both carries
  of the lower. With 32 walks and a 32-entry transmit translation queue the
  entry address had kept only 2 ps as one chain. The unit's worst path is
  the transmit check's last-byte sum from C1 into C2. Its bounds compare in
  C2 goes on through the cache arbiter into the way RAMs' read address,
  which keeps 105 ps before buffering. Translation cache fills choose their
  way from short tags in flops and do not use the read port, so they add no
  input to that arbiter.
- **ACK engine** (102 ps, from 8 ps). The drain walk picks, looks up,
  matches and hands over to the transmit half in one cycle. Its consumes,
  activations and read-sequence results now leave through a two-entry
  register slice, and receive faults wait behind it, so the drain no longer
  reaches into the work-queue fetch.
- **Receive parser** (33 ps). The CRC combine of a folded beat follows the
  state register. A second fold stage would split it.
- **Gap tracker** (34 ps). ``advance`` takes the lowest remaining range start
  with a chain of eight compares. A tree of compares cuts the chain to three
  levels.
- **Pacer** (27 ps). The wheel classifies the insert at the head of the
  insert queue against the cursor in the cycle that it reads the head RAM,
  and the slot read beside the main pipeline makes a fine insert wait, so
  the classification also steers the head RAM's address and bank select.
  Classifying the queue's next entry one cycle ahead would cut it. The
  figure is from the wheel that walks one entry a cycle, on the RAM wrapper
  with two one-port banks and a live-value table. The earlier figure of
  37 ps was on the previous RAM mapping, and the two are not comparable.
- **Transmit builder** (20 ps). The worst path runs from the record
  update's write index into the data of its four-entry output queue,
  which came with the pipelined record update. Registering the queue's
  write data one cycle later would cut it, and would add a cycle from
  lock to hand-off.

The completion writer used to add the CQE address behind its queue's read
mux and kept 10 ps. The address is now added before the queue, and the unit
keeps 36 ps on the interrupt decision that feeds the message queue. The
register block's command path into placement's region table, which missed
by 9 ps in an earlier run of the whole design, is no longer among the worst
paths.

Layout
------

The block is laid out unit by unit at 256 connections, from one flow
config and one port constraint file. The flow, the figures of every unit
laid out, the whole design's synthesis at that size, its gate-level test
and the macro trials that chose the one-port macros are in :doc:`layout`.
