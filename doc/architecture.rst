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
has passed in the current turn, so entries never alias. Slots are linked
lists with head and tail, so an insert or a splice is one access.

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
slot is spliced onto the expiry queue at its tick in one access. That splice
is the firing. Each arming carries a count, so an expiry of a replaced
arming is dropped.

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
bits maps to the ASAP7 macros, with the tiling that gives the smallest
footprint. The table is our estimate for the default build. The unit notes
give the final widths.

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
     - 4,096 x 25 each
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
     - 48 ``fakeregfile_128x64``
   * - Ingress buffer
     - 512 x 512
     - 1R1W
     - 32 ``fakeregfile_128x64``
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
       up to 0.57 us of host latency.
   * - Host writes
     - A 4 KiB packet at an unaligned address is 65 write beats per 109
       cycles, 60% of the write channel, plus CQEs.
   * - Staging space
     - 12.5 GB/s for 2.6 us of host latency is 32.5 KB, plus one frame in
       each pass, about 41 KB against 48 KiB.
   * - Ingress
     - 32 KiB holds seven 4 KiB frames, 1.5 us at the full stream rate.
       With eight walks outstanding and the next page prefetched, 4 KiB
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

We synthesized every unit on its own, at its default parameters (4,096
connections) and with ``VTR_MACROS`` defined, through ``make synth`` with the
unit as ``TOP``, a file list of the library and the unit, and
``syn/vtr.sdc``. The clock is 3,000 ps at the slow corner. Every run took
under a minute.

The synthesis step gives two slacks. The layout estimate times the netlist
with the buffers, clock tree and wires that layout will add, and the step
passes or fails on it. The plain path report times the netlist as written,
so a net that reaches every row of a tiled RAM (32 or 64 macro pins) shows a
delay of 1 to 2 ns that the resizer will remove. Synthesis spends spare time
on area, so a path near zero slack by the estimate is not always a long one.
The number of logic levels tells the long ones apart.

The chip constraints name only the chip's ports, so a unit's own ports carry
no delay and their paths are not timed in the standard run. We synthesized
each unit a second time with every port given the chip's budget (600 ps in,
600 ps out). That run is not part of the flow and its slack is in the last
column.

.. list-table::
   :header-rows: 1
   :widths: 16 11 11 30 11 11 10

   * - Unit
     - Cells
     - Registers
     - Macros
     - Estimate (ps)
     - Plain (ps)
     - All ports (ps)
   * - ``vtr_pacer``
     - 41,748
     - 9,059
     - 256 ``fakeregfile_128x64``
     - 37
     - -1,003
     - 22
   * - ``vtr_rto_timer``
     - 4,304
     - 316
     - 176 ``fakeregfile_128x64``
     - 925
     - -418
     - 731
   * - ``vtr_cc``
     - 5,644
     - 1,096
     - 64 ``fakeregfile_128x64``
     - 710
     - 282
     - 448
   * - ``vtr_gap_tracker``
     - 14,329
     - 2,496
     - 54 (6 ``fakeram7_2048x39``, 16 ``fakeram7_256x32``,
       32 ``fakeregfile_128x64``)
     - 34
     - -297
     - 22
   * - ``vtr_ctx_store``
     - 61,896
     - 13,445
     - 423 (32 ``fakeram7_256x256``, 384 ``fakeregfile_128x64``,
       7 ``fakeregfile_64x64``)
     - 187
     - -332
     - 23
   * - ``vtr_tx_builder``
     - 122,222
     - 27,388
     - 48 ``fakeregfile_128x64``
     - 98
     - -198
     - 110
   * - ``vtr_rx_parser``
     - 40,090
     - 9,041
     - 64 (24 ``fakeram7_128x64``, 32 ``fakeregfile_128x64``,
       8 ``fakeregfile_64x64``)
     - 79
     - 213
     - 80
   * - ``vtr_host_port``
     - 18,884
     - 4,945
     - none
     - 768
     - 854
     - 607
   * - ``vtr_placement``
     - refused
     - 
     - 
     - 
     - 
     - 
   * - ``vtr_placement`` (limit raised)
     - 60,954
     - 14,602
     - 172 (160 ``fakeregfile_128x64``, 12 ``fakeregfile_64x64``)
     - 80
     - -89
     - 2
   * - ``vtr_ack_engine``
     - 39,466
     - 8,984
     - none
     - 8
     - -296
     - 74
   * - ``vtr_wq_fetch``
     - 29,638
     - 7,043
     - 138 (30 ``fakeram7_2048x39``, 8 ``fakeram7_256x256``,
       4 ``fakeram7_256x32``, 96 ``fakeregfile_128x64``)
     - 8
     - -123
     - 31
   * - ``vtr_completion``
     - 16,878
     - 4,271
     - 34 (32 ``fakeregfile_128x64``, 2 ``fakeregfile_64x64``)
     - 3
     - -109
     - 7
   * - ``vtr_csr``
     - 42,645
     - 8,822
     - 4 ``fakeram7_256x32``
     - 452
     - 468
     - 387

Every unit that synthesizes meets the clock by the estimate. The placement
unit is refused because the write engine's data FIFO (``w_fifo`` in
``vtr_plc_write``, 8 x 577 bits with ``STORAGE("FLOP")``) holds 4,616 bits in
flops, over the 4,096-bit limit for a memory that is not mapped to a macro.
The row below it is a run with the limit raised to 8,192 bits, for timing
only.

The units hold 1,433 macros in all, against about 343 in the RAM table
above. Most of the difference is 1R1W arrays of 4,096 entries, which tile
into 32 rows of ``fakeregfile_128x64`` because no deeper 1R1W macro exists.
Those tiles also make the 32- and 64-pin nets that dominate the plain
report.

The worst paths follow. For each unit the first row is the path that the
estimate finds worst, and the next rows are the next distinct paths of the
plain report. Levels count the cells between the two registers. A plain
slack is left empty where the path is not among the 3,000 worst endpoints.

.. list-table::
   :header-rows: 1
   :widths: 12 19 19 6 8 8 28

   * - Unit
     - From
     - To
     - Levels
     - Estimate (ps)
     - Plain (ps)
     - Logic
   * - pacer
     - ``departure6_reg``
     - ``add7_reg``
     - 53
     - 37
     - -39
     - Decision stage: 64-bit late excess, its sign and limit tests, and the
       operation mux
   * - 
     - ``add7_reg``
     - ``u_sch_ram`` write data
     - 52
     - 
     - -1,003
     - Write stage: 64-bit ``start7_reg + add7_reg``, sweep mux, then 32
       macro rows
   * - 
     - ``u_insert_fifo.rd_ptr_reg``
     - ``u_wheel.u_coarse_head`` read address
     - 40
     - 
     - -922
     - Insert FIFO head read mux, slot index, then 45 macro pins
   * - rto_timer
     - ``u_info_ram`` row select
     - ``placed_info_reg``
     - 29
     - 925
     - 
     - 32-row read mux of the info RAM and the arming update
   * - 
     - ``u_head_ram`` row select
     - ``u_next_ram``, ``u_prev_ram`` write data
     - 10
     - 
     - -418
     - Head RAM read mux straight into 64 macro write pins
   * - 
     - ``engine_reg``
     - ``u_info_ram`` write address
     - 5
     - 
     - 173
     - Address mux to 64 macro pins
   * - cc
     - ``p2_entry_reg``
     - ``p3_sum_reg``
     - 34
     - 710
     - 569
     - 32-bit rate plus increase step
   * - 
     - ``init_done_reg``
     - ``u_entry_ram`` write address
     - 2
     - 
     - 282
     - Sweep address mux to 64 macro pins
   * - 
     - ``p4_entry_reg``
     - ``u_entry_ram`` write data
     - 23
     - 
     - 295
     - Decrease with its floor, write-back mux, then 32 macro rows
   * - gap_tracker
     - ``u_update.r1_rel_start_reg``
     - ``u_update.r2_advance_reg``
     - 57
     - 34
     - -297
     - Serial minimum over the eight range starts, then the advance mux
   * - 
     - ``use_fwd_reg``
     - ``u_update.r1_beyond_reg``
     - 33
     - 
     - 610
     - Forwarding select (207 loads), window compare
   * - 
     - ``u_update.m_conn``
     - free list ``ram_count_reg``
     - 22
     - 
     - 778
     - Bank decode and free count update
   * - ctx_store
     - ``u_tags.pointer_reg``
     - ``cache_forward_data_reg``
     - 44
     - 187
     - -332
     - Victim choice (pointer compare, three find-first picks, encode),
       hazard compare, enable of the 512-bit forward register
   * - 
     - ``u_tags.pointer_reg``
     - ``r_evict_reg``
     - 45
     - 
     - -251
     - Same victim choice, then the dirty and valid lookup
   * - 
     - ``u_tags.pointer_reg``
     - ``u_tags.lock_reg``
     - 45
     - 
     - -202
     - Same victim choice, then the lock update
   * - tx_builder
     - ``u_stage.engine_offset_reg``
     - ``u_stage.engine_paddr_reg``
     - 54
     - 98
     - -198
     - Chunk size (room, minimum with the bytes left), 22-bit boundary
       subtract and zero test, then a 64-bit add or the next page
   * - 
     - ``u_segment.state_reg``
     - ``u_segment.vaddr_reg``
     - 47
     - 
     - 8
     - 64-bit ``laddr_reg + offset_reg`` under a state decode
   * - 
     - ``u_segment.payload_reg``
     - ``u_segment.header_reg``
     - 38
     - 
     - 274
     - Header field arithmetic
   * - rx_parser
     - ``u_ingress.s1_index_reg``
     - ``u_ingress.u_crc.fold1_reg``
     - 20
     - 79
     - 763
     - First-beat test (245 loads), masked 512-bit CRC fold
   * - 
     - ``u_ingress.u_crc.state_reg``
     - ``u_ingress.u_crc.m_crc_reg``
     - 27
     - 
     - 213
     - CRC combine of the folded beat
   * - 
     - ``u_ingress.s1_index_reg``
     - ``u_ingress.u_csum.group1_reg``
     - 41
     - 
     - 492
     - Checksum first-level sums behind the header mask
   * - host_port
     - ``r_slice.m_data_reg``
     - ``r_slice.skid_data_reg``
     - 21
     - 768
     - 
     - Read response tag lookup and skid load
   * - 
     - ``init_done_reg``
     - ``tag_client_reg``, ``tag_cookie_reg``
     - 24
     - 
     - 854
     - Read grant and free tag pick (73 loads)
   * - 
     - ``r_slice.m_data_reg``
     - ``shared_tags`` FIFO
     - 29
     - 
     - 1,089
     - Tag return into the shared tag FIFO
   * - placement (limit raised)
     - ``xlat.w1_table_reg``
     - ``xlat.w2_addr_reg``
     - 57
     - 80
     - -60
     - 64-bit page table entry address
   * - 
     - ``xlat.w0_vpn_reg``
     - ``xlat.w1_index_reg``
     - 55
     - 
     - -89
     - 52-bit ``w0_vpn_reg - w0_base_vpn_reg``
   * - 
     - ``txck.vaddr_reg``
     - ``txck.end_reg``
     - 50
     - 
     - 133
     - 64-bit end address of a transmit check
   * - ack_engine
     - ``u_rx.u_drain_fifo.rd_ptr_reg``
     - ``u_tx.conn_reg``
     - 62
     - 8
     - -249
     - Drain FIFO head mux, 64-bit find-first on ``left_bits``, pending
       lookup and match, read-done request, transmit arbitration, then the
       connection mux
   * - 
     - ``u_rx.u_drain_fifo.rd_ptr_reg``
     - ``u_rx.done_bits_reg``
     - 60
     - 
     - -295
     - Same pick, then the done-bit update
   * - 
     - ``u_rx.u_drain_fifo.rd_ptr_reg``
     - ``u_rx.data_reg``
     - 56
     - 
     - -290
     - Same pick, then the pending data mux
   * - wq_fetch
     - ``is_recv_reg``
     - ``m_desc_ar_addr``
     - 45
     - 8
     - -39
     - Queue select (101 loads), then 64-bit base plus slot offset
   * - 
     - ``q_sq_done``
     - ``is_end_reg``
     - 46
     - 
     - -123
     - Held count against the credit picks the queue, then ring size minus
       slot, clip to 8
   * - 
     - ``q_sq_done``
     - ``is_avail_reg``
     - 43
     - 
     - -29
     - Same selects, producer minus fetch index, clip to 8
   * - completion
     - ``writer.cqe_fifo.rd_ptr_reg``
     - ``writer.cqe_addr_reg``
     - 63
     - 3
     - -16
     - CQE FIFO head mux, 59-bit base plus slot, under the pop enable
   * - 
     - ``s2_rec_reg``
     - ``writer.msix_fifo`` storage
     - 46
     - 
     - -109
     - Moderation decision on the CQ record, then the interrupt FIFO push
   * - 
     - ``s2_rec_reg``
     - ``writer.pending_reg``
     - 44
     - 
     - -107
     - Same decision, then the writer's pending count
   * - csr
     - ``arg_reg``
     - ``u_seq.step_reg``
     - 43
     - 452
     - 468
     - Argument checks and the sequencer's next step
   * - 
     - ``arg_reg``
     - ``u_seq.error_reg``
     - 44
     - 
     - 502
     - Same checks, error code
   * - 
     - ``arg_reg``
     - ``u_seq.region_low_zero_reg``
     - 35
     - 
     - 758
     - 33-bit region sum and zero test

With every port budgeted, the thinnest port paths are in the ACK engine.
``s_ack_in_ready`` is 51 levels from the drain FIFO (74 ps) and
``s_qctx_rsp_data`` reaches ``u_tx.allow_reg`` through 53 levels (85 ps).
The context store's ``s_req_ready`` is 15 levels from ``init_done_reg``
(62 ps). Every other port path keeps more than 130 ps.

We also synthesized ``vtr_top`` with the same raised limit, in about four
minutes. It holds 478,849 cells (106,538 registers) and 1,433 macros, and
misses the clock by 9 ps by the estimate. The path crosses two units in 50
levels. The CSR drives ``m_placement_cmd_data`` from its argument registers
through muxes, and the placement unit adds ``s_cmd_base`` and
``s_cmd_length`` into ``cmd_end`` before ``region.entry_reg``. Neither unit
run shows it, because each side alone keeps its share of the cycle.

Units close to the clock
~~~~~~~~~~~~~~~~~~~~~~~~

These units miss the clock in the plain report on a path of logic, not only
through macro fan-out, and keep less than 200 ps by the estimate. The rto
timer misses in the plain report only through macro fan-out, which layout
buffers, so it needs no change. The last item is the path that the whole
design misses.

- **Placement** must synthesize first. We would split ``w_fifo`` into two
  FIFOs of 8 x 289 bits that share one handshake, each under the limit, or
  let it take ``STORAGE("AUTO")``. Its two long paths are one wide add per
  stage and keep 80 ps by the estimate.
- **Pacer.** The decision stage computes the late excess from
  ``departure6_reg`` and then tests and muxes it. We would form the excess in
  stage 6 as a three-input add of ``cycle5_reg``, ``start5_reg`` and the
  offset, so stage 7 only tests and selects. The write stage should register
  ``start7_reg + add7_reg`` before the schedule RAM rather than feed the adder
  into 32 macro rows, and the insert FIFO should present its head from a
  register before it addresses the wheel RAMs.
- **Gap tracker.** ``advance`` takes the lowest remaining range start with a
  chain of eight compares. A tree of compares, or the lowest and second
  lowest starts computed in stage 1 from ``r1_rel_start_reg``, cuts the
  chain to three compare levels.
- **Context store.** The victim line is chosen and compared for hazards in
  the same cycle that loads the 512-bit forward register. We would keep the
  next victim in a register, updated when a line is locked, filled or
  freed, so the lookup only compares tags.
- **Transmit builder.** ``engine_paddr_reg`` waits for the chunk size and the
  boundary test. We would compute ``chunk_bytes`` and ``boundary_after`` of
  the next chunk while the current one issues and hold them in registers, or
  compute both address choices and select on the zero test.
- **ACK engine.** The drain walk picks, looks up, matches and hands over to the
  transmit half in one cycle. We would register the picked bit and its
  pending data after the drain FIFO, and put a skid buffer on the read-done
  request so ``u_tx`` arbitrates from registers and ``s_ack_in_ready`` comes
  from a register.
- **Work-queue fetch.** The issue state selects the queue and then adds. We
  would register ``is_slot_reg`` shifted to bytes and the selected base in
  ``S_IS_COUNT``, so the read address is one add, and compute ``is_to_end``
  and ``is_avail`` from registered selects.
- **Completion.** ``cqe_addr`` is added behind the CQE FIFO's read mux and the
  pop handshake. We would add the base and slot before the FIFO and carry the
  address in it. The interrupt decision on ``s2_rec_reg`` feeds the writer's
  interrupt FIFO in the same cycle, and a register between them would remove
  the other two paths.
- **Commands from the CSR to placement.** The CSR should drive its command
  outputs from registers, or the placement unit should register the command
  before it forms ``cmd_end``, so the whole design meets the clock.
