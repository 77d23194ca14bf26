Placement and protection
========================

Placement (``vtr_placement``) admits every parsed data packet beside the gap
tracker's verdict, writes admitted payload straight to its final host address,
and reports each admitted packet to the ACK engine once all of its host writes
have their B responses. It also checks and translates the transmit payload of
the packet builder. We keep 1,024 memory regions, a 256-entry translation
cache and a page walker with 32 walks outstanding.

The unit is split into these files:

* ``vtr_plc_region``: region table, per-connection domain and MTU, commands
  and the deregister drain;
* ``vtr_plc_xlat``: translation cache, with ``vtr_plc_xlat_lru`` for the
  victim order of its sets;
* ``vtr_plc_walk``: page walker, its miss table and next-page prefetch;
* ``vtr_plc_xpipe``: the translation queue, which translates the first and
  last page of several accesses at once and answers them in order;
* ``vtr_plc_ahead``: hint candidates and the table of pages hinted last;
* ``vtr_plc_hint``: the hint path, which looks up the pages of each
  candidate's bytes and walks the pages missed;
* ``vtr_plc_admit_front``: header checks and receive descriptor lookups;
* ``vtr_plc_admit``: region, key and bounds checks, the translation queue
  and the write plan;
* ``vtr_plc_decide``: the S5 decision with the responder slot request, the
  pending entry and the NAK, duplicate, drop, job and fence outputs;
* ``vtr_plc_txck``: the transmit check;
* ``vtr_plc_write``: realigned host writes and ingress frees;
* ``vtr_plc_fence``: the write fence.

Admission
---------

Admission takes one packet a cycle into S1 and sends its gap lookup as the
packet leaves S2, so the gap tracker works while the later checks run. The
stages are:

* S1: the connection's domain and MTU are read. The header is checked
  against the MTU (``INVALID``), and a SEND sends the lookup of its receive
  descriptor. A READ_RESPONSE that the parser marked as matching no
  outstanding read (``s_pkt_read_unmatched``) is refused as ``INVALID``
  here as well. The packet then waits in a packet queue of four entries,
  and the descriptor answers in an answer queue of four, in request order.
  A request is sent only while its answer has a place, so up to four
  lookups are in flight and S1 never waits for an answer.
* S2: the head of the packet queue enters once its answer is there (any
  packet other than a SEND enters at once). The region entry is read with
  the packet key, or with the descriptor's key for a SEND. The start
  address is the address plus the offset, or the buffer plus the offset
  for a SEND. The gap lookup is sent as the packet moves on, and S2 holds
  the packet while the gap tracker is not ready.
* S3: key, domain and right are compared, and the end address is formed.
* S4: bounds are checked and the packet enters the translation queue
  (four entries), which translates its first and last page. A packet that
  needs no host write (a refusal, an empty payload, a READ_REQUEST) passes
  through the queue without a lookup. A miss holds the packet, and the
  packets behind it, until its walk returns, while their own lookups and
  walks go on.
* S5: the decision. The verdict is held with its ready low until every fact
  is known, then taken in the same cycle as the decision, so the gap
  tracker's rule of a decision within two cycles of the handshake always
  holds.

The gap lookup used to leave with the packet at S1. The gap tracker holds
two lookups, one in its loop and one waiting, so only two packets could be
anywhere in admission, and the descriptor wait and the region checks of
those two set the rate. A trace of ``top_rx_small_send`` in the team
simulator counted S1 busy for 4.0 cycles per SEND, 2.0 of them waiting for
the descriptor answer, and the gap tracker refused the next lookup for 2.4
cycles per packet while its verdict waited for the packet to reach S5.
Admission committed one SEND every 6.38 cycles. With the lookup at S2 the
verdict is what the decision waits for, and the gap tracker's loop of four
cycles sets the rate.

The right needed is remote write for a WRITE, local write for a
READ_RESPONSE and a SEND buffer, and remote read for a READ_REQUEST source.
An access of zero bytes is not checked. A packet that fails several checks
is refused under the lowest-numbered cause: ``RNR`` (no receive
descriptor), then ``ACCESS``, then ``INVALID``. Its pages are translated
only when it passes every other check, so an ``INVALID`` packet whose page
is absent stays ``INVALID``. A
READ_REQUEST that passes every check asks the work-queue fetch for a
responder slot in S5. The request carries whether the PSN is the expected
one, which is the case exactly when the verdict's new expected PSN lies above
the PSN. A refusal of the slot is an RNR NAK.

A SEND or READ_RESPONSE last packet, or a READ_REQUEST, that is admitted
above the expected PSN keeps an entry of the ACK engine's pending table until
the placed PSN reaches it. Admission reserves that entry by pulsing
``pend_reserve`` with the commit, and when ``pend_free`` is low it drops the
packet as ``NO_RANGE`` with no NAK, so the sender recovers it by
retransmission. A READ_REQUEST is judged before it asks for a slot, so a
granted slot is never thrown away. This is safe because only our own
reservation lowers ``pend_free``, which therefore stays high from the slot
request to the decision.

An access refusal is decided with ``m_decide_mark`` high, so the gap tracker
marks its PSN, and an accept verdict that comes back with
``s_verdict_barred`` lies above a marked PSN. Such a packet is dropped as
``ACCESS`` ahead of every admission check, with no NAK, no slot request and
no pending entry, so a packet of a faulty message never reaches host memory
once its first bad packet has been refused.

A verdict other than accept is aborted. A duplicate asks for an ACK, and
window and no-range verdicts are only counted. A lookup of another
generation comes back as a window verdict with ``s_verdict_stale`` set, and
we count it as ``NOT_READY``, because the packet belongs to an earlier
incarnation of the connection. A refused packet is aborted, NAKed and
counted, so gap state never moves for it. Every packet, admitted or
not, sends a job to the write engine, so the ingress buffer is freed in
arrival order.

Translation
-----------

The cache has 64 sets of 4 ways. An entry is tagged with the region index
and the virtual page number at the region's page size, and holds the frame
address (bits 63:12). The set index is the low six bits of the page number
XORed with the region index. Valid bits are flops. A lookup is granted by fixed priority (admission,
transmit check, hints) and answered two cycles later. The RAMs return the old entry when a set
is written in the cycle it is read, so the entry written then is forwarded into that lookup's
compare.

A fill is written one cycle after the walker gives it, without the read port. Each way also
keeps an 8-bit short tag in flops (page number bits 13:6 XORed with the region index), and
valid ways of a set never share one. A fill whose short tag matches a way rewrites that way,
so a page is never held twice. Otherwise it takes an invalid way, else the set's pseudo least
recently used way (a 3-bit tree a set, moved by hits and fills). A fill that matches the short
tag of another page evicts that page, which costs at most a later walk.

The walker takes a walk request by the same priority, forms the entry
address ``table + 8 x (vpn - base vpn)`` over two stages, and drops a request
whose page is already being walked. Up to 32 walks are outstanding, each
with its own cookie on the host port's walk client, and the host port keeps
a walk read buffer of 32 beats to match, so every walk read finds room for
its line. The entry address is formed in two halves (carry select), like
the entry index, because a single 58-bit add left no slack. A returning line fills the
cache with the requested entry and, one cycle later, with the next entry of
the same line when it is present (next-page prefetch). Every walk end and
every prefetch is broadcast with its page and result in the cycle its fill is
written, and a waiting requester takes the frame from the broadcast, so a
page that missed just before its prefetch landed does not wait for its own
walk. The walker remembers its last four fills. A walk request for one of
those pages is answered from it at issue, with no host read, because a
lookup granted just before the fill was written answers miss. The list is
compared at W1. At W2 the newest entry, in the cycle after it is written,
and the prefetch being given are compared again. A match there holds the
read and answers the request from the list a cycle later, so no host read
is made of a page among the last four filled. A flush forgets them.

Admission and the transmit check each own a translation queue. A queue
entry holds one access, its first and last page and the requester's own
fields. Lookups go out in entry order, one page a cycle, and an answer two
cycles later either completes the page or marks it for a walk. When the
queue has no lookup waiting, an arriving access is looked up in the cycle it
enters, and a hit that completes the head leaves in the cycle it arrives. Walk requests
go out lowest entry first, and every page of every entry compares itself
with each walk broadcast from the moment its access enters, so a walk that
ends between the lookup and the walk request is still seen. The head leaves
once its pages are done, or at once when the first page failed. An entry
released while one of its lookups is in flight drops that answer, because the
slot may already hold a new access.

Look-ahead translation starts the walks of pages before the packets that
need them reach the translation queue. A SEND's buffer is known only once
its descriptor answer is back, so no parser hint names it, and at 1 us of
host latency a walk holds the translation queue for about 350 cycles.
Each candidate names a range of bytes, and comes from one of four sources:

* a parser hint names the bytes of a WRITE or READ_RESPONSE packet;
* a SEND's descriptor answer names the bytes of its receive buffer, as the
  answer arrives;
* a written access that enters the translation queue names the page after
  its last byte, and the page after that for a fast stream (below);
* a transmit check that enters its translation queue names the second page
  after its last byte.

The transmit candidate shares the written-access source of ``vtr_plc_ahead``.
It waits in a register of its own while admission gives a candidate, and
the next transmit candidate replaces it. A paced stream of 4 KiB packets
needs it because the walker's prefetch stops at the end of a page-table
line. Without it, the check whose last page opens a line waits a whole walk
(about 350 cycles) while the checks around it hit, and its packet leaves
late and bunches the packets behind it on the wire. The second page is
asked for a packet earlier than the next page would be, so its walk ends
before the check that needs it at 50 Gb/s.

``vtr_plc_ahead`` compares each candidate with a table of the last 32 pages
hinted (region and the low 16 bits of the 4 KiB page number). A candidate
that is found is dropped. One new candidate a cycle enters the table and a
queue of four together, a descriptor answer first, then a written access,
then a parser hint. A buffer or access candidate that must wait keeps a
register of its own, where the next candidate of its source replaces it.
A parser hint waits there too, and the parser drops the hints behind it. A
false match of the table only loses a hint. The table is cleared while a
deregister is active.

``vtr_plc_hint`` is a pipeline that takes a candidate a cycle. It reads the
region entry, checks the key and bounds, and sizes a window from the
candidate's first page to the page of its last byte, at most four pages and
cut at the region's last page so that no walk reads past the page table. It
looks up the window one page a cycle, at the lowest priority of the cache,
and each miss joins a queue of four walks. A lookup leaves only while that
queue has a place for every lookup still unanswered, so a miss never waits
for room. Work for a region being deregistered is dropped at every stage,
because the region may be registered again with another table.

A stream of SENDs has each buffer's first and last page asked for when its
descriptor answer arrives, which is the receive read-ahead ahead of its
SEND, less one descriptor read. Pages past the buffers are not hinted from
the descriptors, because each later buffer is hinted by its own answer.
The accesses add the next page, which serves WRITE streams and one fast
SEND stream whose read-ahead is short. The look-ahead is kept small
because the translation cache holds 256 pages. Four pages ahead of every
stream would need 320 entries at 64 connections, so hinted pages would
evict live ones and each page would be walked many times.

A stream at line rate crosses a 4 KiB page about every 110 cycles, a third
of a walk, so it needs a second page ahead. Each table entry keeps its age
in ticks of 64 cycles, and an access that names a page of the table makes
it fresh again. An access whose next page is already in the table and
fresh comes from a stream that came back to its page within about 250
cycles, so it moves on once to the page after, which is hinted if new. At
one packet every 6 cycles at most about 42 streams come back that soon,
so the second pages are bounded by the packet rate, not by the number of
connections. At 64 connections of 64-byte SENDs each stream comes back
every 384 cycles and gets one page ahead.

The candidates do not wait for the translation queue, so the first walks
of all the connections whose first SENDs are inside admission (about
eleven packets from S1 to the translation queue) leave together.

.. list-table::
   :header-rows: 1

   * - Measure (team simulator)
     - Result
     - Measured by
   * - 64-byte SENDs over 8 and 16 buffer streams at random bytes of their
       lines, one every 6 cycles, 333 cycles of host latency, after one
       SEND of each stream
     - every SEND admitted within 13 cycles of its offer, no walk by
       admission
     - ``make test T=placement_send_streams``
   * - ``top_rx_small_send_layout`` and ``_small``, seeds 1 to 64 at each
       corner
     - port at 6.00 cycles after the first 120 SENDs on every seed,
       receive CQEs one every 5.71 or 5.72
     - ``make regress T=top_rx_small_send_layout REGRESS_SEEDS=1,64 SIM=sim``
   * - ``top_rx_small_send_layout_conns16``, ``_conns32`` and
       ``_conns32_small``, seeds 1 to 3
     - port at 6.00 cycles, no RNR NAK, 70 to 77 page-table reads at 16
       connections and 132 to 142 at 32
     - ``make regress T=top_rx_small_send_layout_conns REGRESS_SEEDS=1,3 SIM=sim``
   * - ``top_rx_small_send_layout_conns64``, seeds 1 to 3
     - port at 6.00 cycles with 370 to 382 page-table reads, but 6, 51 and
       10 RNR NAKs (missed)
     - ``make regress T=top_rx_small_send_layout_conns64 REGRESS_SEEDS=1,3 SIM=sim``
   * - ``top_rx_small_send_layout_kib1``, seeds 1 to 3
     - 31.00 cycles a SEND, no stall, 171 page-table reads
     - ``make regress T=top_rx_small_send_layout_kib1 REGRESS_SEEDS=1,3 SIM=sim``
   * - ``top_rx_small_send_pages_long``
     - 53 page-table reads, receive CQEs one every 5.91 cycles, port at 6.00
     - ``make test T=top_rx_small_send_pages_long SIM=sim``

Transmit check
--------------

The packet builder asks for the check and translation of each payload read.
A check passes three steps:

* C1: the connection's domain and the region entry are read, and key,
  domain, the read right (remote read for a READ_RESPONSE source, local read
  otherwise) and a deregister of the region are checked;
* C2: bounds are checked and the first and last page are found;
* the translation queue (32 entries), then an answer register.

Checks are answered in the order they were asked, one a cycle while the
cache hits. A miss holds the answers behind it, but their lookups and walks
go on, so a run of misses costs about one walk latency, not one per check.
When every check misses, as with one region for each paced connection, the
rate is set by the walks in flight. A walk takes about 350 cycles at 1 us
of host latency, so 32 walks give one check about every 11 cycles, where
1 KiB packets at 100 Gb/s of payload need one every 27. The queue holds 32 checks so
that it never limits the walks.
The answer carries ``ok``, the physical address of ``vaddr``, that of the
next page when the access crosses a page, and the page size. An access of
zero bytes is answered ``ok`` without a check. A walk that failed on the host
answers ``ok`` low and ``error`` high, and any other refusal ``ok`` low and
``error`` low.

Writes and the fence
--------------------

A packet's payload of ``L`` bytes at physical address ``A`` becomes
``ceil((A mod 64 + L) / 64)`` aligned beats with byte strobes, in one burst,
or two when the bytes cross a 4 KiB boundary. The second burst takes the
physical address of the boundary, so a packet that crosses a page is split at
the page. Host beat ``k`` is built from ingress beats ``q + k`` and
``q + k + 1`` shifted by ``(payload byte - A) mod 64``. All placement writes
use one AXI ID, so B responses return in admission order.

The fence is a FIFO of 64 entries in admission order. The head takes the B
responses of its own bursts (zero, one or two) and then leaves as a
``placed`` event carrying the gap snapshot of its commit. A B error sets
``write_error`` in the event.

Every placement B response is taken in the cycle it is offered, into a queue
of 128 (two bursts for each fence entry), and the head reads its responses
from there. The B channel is shared with CQE and interrupt writes, and the
ACK engine can wait for the completion unit, which waits for its own CQE B
responses. A B response held until the head could leave would therefore
close a loop through the ACK engine, and with 8 connections of 64-byte
SENDs at 1 us host latency it stopped the receive path after 37 writes.

A walk whose read returns SLVERR or DECERR is a host error, not a fault. A
packet that waits on it is committed with no writes, and its fence entry
carries the burst code 3, so it leaves at its turn with ``write_error`` set
and the ACK engine moves its connection to error. The transmit check answers
such a walk with ``ok`` low and ``error`` high.

Deregister
----------

Deregister raises a block on the region in the cycle of its handshake and
writes an invalid entry into every copy of the region table three cycles
later. From the handshake on, a packet of the region that would write, or
whose walk failed on the host, is refused at its decision (``ACCESS``), and a
walk for it is answered at once as a fault. A READ_REQUEST of the region is
refused in the same way until it asks for its responder slot, and admitted
after that, because a granted slot is never given back. The block used to rise after the
table write, and a packet that had read the region before the write could
commit after the command was taken. With the SEND page hints the placement
bench met that case (``placement_dereg`` in Verilator, seed 1). The cache is then swept: each of the 64 sets is read once and the
ways tagged with the region are cleared, so other regions keep their
entries. Lookups wait during the sweep (66 cycles), and a fill that meets the
sweep in its set may be lost, which only costs a later walk. Walks of the
region still outstanding are marked so their results fill nothing. The command completes when the fence has popped every
entry it held when the block rose, no walk of the region is outstanding, the
sweep is over, and no packet checked against the region is left in
admission.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Wrapper
   * - Region table, three copies (admission, transmit, hints)
     - 1,024 x 242 bits each
     - ``vtr_ram_1r1w``
   * - Connection domain and MTU, two copies
     - ``CONN_COUNT`` x 18 bits each
     - ``vtr_ram_1r1w``
   * - Cache ways, four
     - 64 x 114 bits each
     - ``vtr_ram_1r1w``
   * - Fence
     - 64 entries of the event
     - ``vtr_fifo``
   * - Translation queues, admission and transmit check
     - 4 and 32 entries
     - flops

Each reader of the region table runs at its own rate, so the table is held
once per reader and every write goes to all copies.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Group
     - Direction
     - Fields
   * - ``s_cmd_*``, ``m_cmd_done_valid``, ``m_cmd_status``
     - in, out
     - op (register, deregister, connection), conn, region, rights, page,
       key, pd, base, length, table, mtu; status OK, NOT_FOUND or
       REGION_BUSY
   * - ``s_xlat_hint_*``
     - in
     - conn, gen, key, vaddr, len
   * - ``s_pkt_*``
     - in
     - the parsed packet, as the parser gives it
   * - ``ingress_rd_*``, ``m_ingress_free_*``
     - out
     - ingress read port and frees in order
   * - ``m_lookup_*``, ``s_verdict_*``, ``m_decide_*``
     - out, in, out
     - gap tracker client (``s_verdict_stale`` marks a lookup of another
       generation, ``s_verdict_barred`` one above the refusal mark, and
       ``m_decide_mark`` sets the mark)
   * - ``m_rdesc_*``, ``s_rdesc_*``
     - out, in
     - conn, gen, seq; hit, addr, key, length
   * - ``m_rslot_*``, ``s_rslot_*``
     - out, in
     - conn, gen, expected, psn, msg_id, key, vaddr, len, sink key and
       address; granted, slot
   * - ``m_nak_*``, ``m_dup_ack_*``
     - out
     - conn, gen, psn, syndrome; conn, gen
   * - ``m_placed_*``
     - out
     - conn, gen, psn, opcode, flags, msg_id, msg_len, ecn_ce, rslot,
       snapshot_psn, snapshot_map, gap_changed, write_error
   * - ``m_drop_valid``, ``m_drop_cause``
     - out
     - one pulse per refused or dropped packet
   * - ``pend_free``, ``pend_reserve``
     - in, out
     - a pending entry of the ACK engine is free; admission takes one (a
       one-cycle pulse, only while ``pend_free`` is high)
   * - ``s_txck_*``, ``m_txck_*``
     - in, out
     - conn, gen, key, vaddr, len, remote; ok, error, paddr, paddr_next,
       page
   * - ``m_walk_ar_*``, ``s_walk_r_*``
     - out, in
     - host port walk client
   * - ``m_place_aw_*``, ``m_place_w_*``, ``s_place_b_*``
     - out, in
     - host port placement client

Parameters are ``CONN_COUNT``, ``INGRESS_BEATS`` and ``FENCE_DEPTH``.

Rules for verification
----------------------

* Every verdict is taken in the cycle of its decision.
* ``pend_reserve`` rises only with a commit and while ``pend_free`` is high,
  exactly for the packets that need a pending entry.
* Placed events leave in admission order, and each follows the landing of
  every byte its packet wrote.
* A placement B response is taken in the cycle it is offered, whatever the
  placed events wait for.
* No burst crosses 4 KiB, and no write touches a byte outside an admitted
  packet's translated range.
* Ingress frees come in arrival order with the frame's beat count.
* After reset nothing is accepted until ``init_done``.
* Transmit checks are answered in request order.

The bench (``vtr_placement_tb``) runs placement with the gap tracker, the
host port and the AXI4 memory model, and a stand-in for the receive
descriptor lookup that takes a lookup every cycle and answers in order
after ``rdesc_latency`` cycles (2 unless the plusarg is given), against a model of regions, page
tables, the gap window with its missing ranges and admission written from
the specification. A refused or dropped packet is sent again, repaired when
needed, so the expected PSN keeps moving as it would with a real sender. A
stand-in for the ACK engine holds one pending entry and frees it at random.
Landing is checked per byte from the placement write channel, stamped at the
burst's B response. The ``dereg`` and ``reset`` plusargs select deregister
and reset under traffic. The deregister run first fills the cache with the
region's pages and afterwards registers the region again over new frames, so
a translation that outlived the deregister would misplace data. When the
command completes, every write of the region that was committed must have
landed, while its placed event may still wait for the bench. One line of
region 0's page table answers walks with SLVERR, and transmit checks of
region 0 must read it as a host error. About one packet in fifty is looked
up with another generation (the twentieth packet is, if none before it
was), and its drop must be counted as ``NOT_READY`` while every other drop
is not. The model keeps each connection's refusal
mark, checks the barred flag and the mark of every decision, and expects a
barred packet to be dropped as ``ACCESS`` with no NAK.

With the ``b_hold`` plusarg (``placement_b_hold``) placed events are refused
for 600 cycles in every 1,500 of the random traffic. The bench checks in
every run that ``place_b_ready`` is high whenever a placement B response is
offered. The fence that held responses behind its head failed this at once.

With the ``refusal`` plusarg (``placement_refusal``) the traffic is followed
by a directed run on one connection. Eight one-packet WRITEs at consecutive
PSNs are offered back to back in the order 0, 1, 3, 4, 5, 2, 6, 7, where
packet 3 leaves its region. It must give exactly one NAK and one mark, four
barred drops, and three packets placed (2 among them, because it lies below
the mark). The resends, again back to back, must clear the mark with packet
3 and place the rest with none barred.

With the ``txck_traffic`` plusarg (``placement_txck_traffic``) random
transmit checks are offered one after another for as long as the random
traffic runs. A transmit look-ahead page then meets the page after a
written access at the look-ahead path, and must wait in its own register
until the access has entered.

With the ``causes`` plusarg (``placement_causes``) two packets at the
expected PSN of one connection each fail two admission checks: a WRITE with
a wrong key tag at offset 5 must be refused as ``ACCESS`` and a SEND with no
receive descriptor at offset 17 as ``RNR``. The model checks the drop cause
of every NAKed refusal in every run.

With the ``streams`` plusarg (``placement_send_streams`` with 8 streams,
``placement_send_streams_16`` with 16) the run is a SEND stream test alone.
Each connection's receive buffers follow one another in the 4 MiB region,
each at a random byte of a 64-byte line with one free line after it, and
connection 0 starts on the last line of page 7, whose table entry ends its
line. After one SEND of each connection the rest are offered round robin
one every 6 cycles at 333 cycles of host latency, and every SEND must be
admitted within 40 cycles of its offer.

Every run must meet a full pending table. When the traffic met none, the
stand-in holds its entry while one-packet SENDs at ``E + 1`` and ``E + 2``
arrive, so the second is dropped, and it is placed after ``E``.

Every run ends with four phases: 200 transmit checks of cached pages
offered back to back with every answer taken at once (measured), 100 checks
with misses, faults and host errors back to back under answer backpressure,
200 64-byte WRITEs of one connection to cached pages with placed events
always taken (measured), and 200 one-packet 64-byte SENDs of that
connection into posted descriptors on the same pages (measured). The
figures are from the team simulator.

With the ``txck_stream`` plusarg (``placement_txck_stream``) a fifth phase
offers 64 checks of 4 KiB, one every 223 cycles at 333 cycles of host
latency, each starting 65 bytes into its page of the 1,024-page region from
page 900 on, so every eighth check ends on a page that opens a line of the
page table. After the first four, every check must be answered within 20
cycles of its offer.

The same phase on seeds 2, 10, 14 and 20 (``placement_walk_after_fill``)
gives walk requests that meet a fill of their own page in the walker. The
walker's checker fails any host read of a page among its last four fills.

With the ``txck_miss`` plusarg (``placement_txck_miss``) a fifth phase
registers a region of 1,024 pages of 4 KiB and offers 400 checks back to
back, each on an even page of its own, with answers always taken and the
memory at 333 cycles of latency with no jitter. Every check misses, because
no page is asked twice and a walk prefetches only the odd page after its
own. The rate is taken from the first answer to the last. The target is one
check every 20 cycles, below the 27 cycles of 1 KiB packets at 100 Gb/s of
payload. With eight walks and an eight-entry queue the phase gave one
every 42.77 cycles.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Result (seed 1)
     - Measured by
   * - Transmit checks on cache hits
     - one a cycle
     - 200 in 205 cycles, 0.98 a cycle
     - ``make test T=placement_traffic``
   * - Transmit checks, every one a miss, 1 us host latency
     - one every 20 cycles
     - one every 11.13 cycles
     - ``make test T=placement_txck_miss``
   * - Transmit checks of a 4 KiB stream at 50 Gb/s, 1 us host latency,
       after the first four
     - within 20 cycles of the offer
     - 6 cycles each
     - ``make test T=placement_txck_stream``
   * - 64-byte WRITEs of one connection
     - one every 6 cycles
     - one every 4.03 cycles
     - ``make test T=placement_traffic``
   * - 64-byte SENDs of one connection, descriptor answers 2 cycles after
       the request
     - one every 6 cycles
     - one every 4.04 cycles
     - ``make test T=placement_traffic``
   * - The same, answers 6 cycles after the request
     - one every 6 cycles
     - one every 4.06 cycles
     - ``make test T=placement_send_rate``

The admission figures are the gap tracker's own limit, four cycles a lookup
when every decision comes in the cycle of its verdict. A packet reaches S5
four cycles after its gap lookup (S3, the translation queue's lookup and
answer, and the S5 register), before its verdict, so that limit is reached
for SENDs as for WRITEs. The translation queue itself takes a packet a
cycle.

Not built
---------

* A duplicate fill can put a page in two ways of a set. Both hold the same
  frame.
