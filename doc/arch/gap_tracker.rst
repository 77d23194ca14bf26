Gap tracker
===========

The gap tracker (``vtr_gap_tracker``) keeps the receive-side PSN state of
every connection: the expected PSN, the top of the received span and up to
``GAP_RANGES`` missing ranges. It judges every data packet that the parser
hands over, and it changes its state only when admission confirms the packet.

We hold four things per connection:

* the expected PSN, the first PSN not yet received;
* the top offset, one past the highest received PSN, counted from the expected
  PSN (0 to 64, and 0 when nothing above the expected PSN has arrived);
* ``GAP_RANGES`` slots, each either empty or pointing at one entry of the
  range pool;
* the refusal mark, a valid bit and the low six bits of the PSN of the last
  access refusal.

A range entry holds the low six bits of its first missing PSN and its length.
Every range lies inside the 64-PSN window above the expected PSN, so six bits
place it exactly, and an entry stays valid while the expected PSN moves. The
received bitmap is never stored. It is rebuilt from the ranges for every
lookup: a PSN below the top is received unless a range covers it.

Range pool
----------

The pool holds ``CONN_COUNT`` entries in 8 banks of ``CONN_COUNT/8``, and each
bank has its own free list. Slot k of connection c always takes its entry from
bank (k + c) mod 8, so the slots of one connection fall in different banks and
one read of every bank returns all of its ranges.

A new range takes the lowest empty slot whose bank still has a free entry.
When no empty slot has one, because every slot is in use or because every
reachable bank is empty, the packet gets the verdict no-range and is dropped.

Verdicts
--------

Let d be (PSN - expected) mod 2^24.

.. list-table::
   :header-rows: 1

   * - Case
     - Verdict
     - State change on commit
   * - d >= 2^23 (late duplicate)
     - duplicate
     - none
   * - 64 <= d < 2^23
     - window
     - none
   * - d < top and no range covers d
     - duplicate
     - none
   * - d < top, inside a range
     - accept
     - the range shrinks, splits or is freed
   * - d >= top
     - accept
     - top becomes d + 1; a range [top, d) is opened when d > top
   * - accept that needs a range, none to be had
     - no-range
     - none

A packet at the start or end of its range shrinks the range. A one-packet
range is freed and reported as a closed gap. A packet inside a range splits
it: the lower part [start, d) stays in its slot and the upper part
[d + 1, end) takes a new slot, which is reported as an opened gap, as is a
new range below an arrival beyond the top. When the packet fills the expected
PSN, the expected PSN moves to the next missing PSN, which is the start of the
lowest remaining range or the top.

Refusal mark
------------

Admission decides a packet that it refuses with an access NAK with
``s_decide_mark`` high and commit low, and the connection's state is written
back with the mark set at the packet's PSN and its ranges unchanged. Only the admission of
the refused PSN can move the expected PSN past it, so while the mark is up
the refused PSN lies in the window and six bits place it, as for a range
start. A later lookup whose PSN is in the window and above the marked one
gets ``m_verdict_barred`` beside its verdict, and admission drops it. A
commit of the marked PSN clears the mark, a commit below it keeps it, and
create clears it. The mark is computed at R0 from the same view
as the verdict and rides the loop with it, so a run of one connection sees
a mark set by the packet just before it through the forwarding register.

Every verdict carries the snapshot that a commit would leave: the expected PSN
and the 64-bit bitmap in which bit i is set when PSN expected + i is received
(bit 0 is then always clear), plus the opened and closed flags. For verdicts
other than accept the snapshot is the current state, and both flags are clear.
Admission forwards the snapshot of a committed packet into the write fence, so
it is taken from the same read that produced the verdict.

Pipeline
--------

A lookup runs through a front of three stages that read the state, then
through a loop that handles one packet at a time.

* F0: the lookup is taken and the gap word is read.
* F1: the slot pointers of the gap word address the 8 entry banks.
* F2: the entries come back and the view (gap word and entries) is held.
* R0: offsets of the PSN and of each range from the expected PSN, and which
  range the PSN falls in.
* R1: the verdict, the new ranges, the slot for a new range and the advance of
  the expected PSN (a minimum over the other range starts).
* R2: the new expected PSN and the bitmap, built from the new ranges.
* Verdict: the result waits in the output register for its handshake, then
  for the decision.

A commit pops the free list of the new range's bank (its head becomes the
slot pointer) and pushes a freed entry back in the decision cycle. The gap
word and the changed entries are written one cycle later.

The next packet enters R0 in the cycle after the decision, so a lookup costs
4 cycles plus the decision delay. With the verdict taken at once and the
decision at most 2 cycles after the handshake, the unit sustains one lookup
every 6 cycles for any mix of connections, including a run of one
connection. ``s_lookup_ready`` is low while the front holds a lookup, so the
next lookup reads its state while the previous one is still in the loop.

Forwarding
~~~~~~~~~~

A lookup enters the front only when the front is empty, so while its view is
in flight at most one other packet (the one in the loop) can commit. Each
commit loads its whole new view (gap word and entries) into a forwarding
register. A lookup whose connection matches that register takes the
forwarded view at R0 instead of what it read. This also covers the case
where the matching commit is older and the memory already holds the same
data. A command clears the forwarding register.

The bank ports are single-ported. A commit write has priority, so an entry
read that falls on a write cycle waits one cycle and keeps the gap word it
already read.

Commands
--------

Commands take priority over lookups. While ``s_cmd_valid`` is high no lookup
is taken, and the command is taken once the pipeline has drained. It reads
the gap word, pushes every entry that the connection holds back to its bank,
and writes the new word one cycle later.

* Create sets the expected PSN to ``s_cmd_psn``, the top to zero and every slot
  to empty.
* Destroy clears the word.

Create also returns any ranges still held, so a create without a destroy
cannot leak entries. A lookup taken after the command handshake sees its
effect.

Every connection's generation sits in a small RAM beside the gap words,
read with every gap word and written by create, which also clears the mark
held there. A destroy whose generation
differs is ignored: it neither clears the word nor returns ranges. A lookup
whose generation differs is answered with the window code and
``m_verdict_stale`` set, and its decision never commits, so a packet of an
earlier incarnation cannot move the state of the new one. Admission should
count it as ``NOT_READY``.

A query (``s_query_valid``) is taken like a command once the pipeline has
drained, with a command going first. It reads the gap word, and in the next
cycle ``m_query_valid`` pulses with the expected PSN on ``m_query_expected``.
There is no ready on the answer. The command path uses it for the expected
PSN of ``CONN_QUERY``.

Reset and initialization
------------------------

After reset the unit writes every gap word to zero (expected PSN 0, no
ranges) and fills each free list with entries 0 to ``CONN_COUNT/8 - 1``. The
sweep takes ``CONN_COUNT`` cycles plus one. Until ``init_done`` rises,
``s_lookup_ready``, ``s_cmd_ready`` and ``s_decide_ready`` are low and no
verdict is shown. A reset drops every lookup and decision in flight.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Size at 4,096 connections
     - Wrapper
     - Access per lookup
   * - Gap words
     - 4,096 x 111 bits
     - ``vtr_ram_1p`` (one-port macros)
     - one read, one write
   * - Generations and refusal marks
     - 4,096 x 15 bits
     - ``vtr_ram_1p`` (one-port macros)
     - one read, one write
   * - Entry banks, 8
     - 512 x 12 bits each
     - ``vtr_ram_1p`` (one-port macros)
     - one read, at most one write per bank
   * - Free lists, 8
     - 512 x 9 bits each
     - ``vtr_fifo`` in RAM storage (``vtr_ram_1r1w``, register-file macros)
     - at most one pop or one push per bank

A gap word holds the expected PSN (24 bits), the top offset (7 bits) and,
per slot, a valid bit and a 9-bit entry index. That fills three columns of
``fakeram7_2048x39`` exactly, so the refusal mark (a valid bit and six PSN
bits) sits beside the generation, which uses 8 bits of its own 39-bit
column.
The pipeline carries both RAMs' words as one view, and a commit or mark
writes both. At 256 connections the entry banks and free lists are small
enough to stay in flops.

At full size the unit takes 8 ``fakeram7_2048x39`` (6 for the gap words and
2 for generations and marks), 16 ``fakeram7_256x32`` and 32
``fakeregfile_128x64``, and it meets 3,000 ps with 72 ps to spare by the
layout estimate (``make synth TOP=vtr_gap_tracker``). The worst path lies in
the range update, not in the mark.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``, ``rst``
     - in
     - 1
     - clock, synchronous active-high reset
   * - ``init_done``
     - out
     - 1
     - initialization sweep finished
   * - ``s_lookup_valid``, ``s_lookup_ready``
     - in, out
     - 1
     - lookup handshake
   * - ``s_lookup_conn``
     - in
     - ``CONN_W``
     - local connection index
   * - ``s_lookup_psn``
     - in
     - 24
     - packet PSN
   * - ``s_lookup_gen``
     - in
     - 8
     - generation of the packet's connection
   * - ``m_verdict_valid``, ``m_verdict_ready``
     - out, in
     - 1
     - verdict handshake, one verdict per lookup in lookup order
   * - ``m_verdict_conn``, ``m_verdict_psn``
     - out
     - as the lookup
     - the lookup being judged
   * - ``m_verdict_code``
     - out
     - 2
     - accept, duplicate, window or no-range (``VTR_VERDICT_*``)
   * - ``m_verdict_expected``
     - out
     - 24
     - expected PSN after a commit (SACK base)
   * - ``m_verdict_bitmap``
     - out
     - 64
     - received bitmap after a commit, bit i for PSN expected + i
   * - ``m_verdict_gap_opened``, ``m_verdict_gap_closed``
     - out
     - 1
     - the commit opens a range, or frees one
   * - ``m_verdict_stale``
     - out
     - 1
     - the lookup's generation is not the connection's, code is window
   * - ``m_verdict_barred``
     - out
     - 1
     - the PSN lies in the window above the connection's refusal mark
   * - ``s_decide_valid``, ``s_decide_ready``
     - in, out
     - 1
     - decision handshake
   * - ``s_decide_commit``
     - in
     - 1
     - 1 to commit, 0 to abort
   * - ``s_decide_mark``
     - in
     - 1
     - with commit low, set the refusal mark at the verdict's PSN
   * - ``s_cmd_valid``, ``s_cmd_ready``
     - in, out
     - 1
     - command handshake
   * - ``s_cmd_destroy``
     - in
     - 1
     - 0 for create, 1 for destroy
   * - ``s_cmd_conn``, ``s_cmd_psn``
     - in
     - ``CONN_W``, 24
     - connection, and the initial expected PSN of a create
   * - ``s_cmd_gen``
     - in
     - 8
     - new generation of a create, current one of a destroy

Parameters are ``CONN_COUNT`` (a power of two, 16 to 4,096), ``GAP_RANGES``
(2 to 8), and ``PSN_W`` and ``WINDOW`` (24 and 64 in the product, smaller only
in the formal proof).

Rules for verification
----------------------

* Every verdict is answered by exactly one decision, in the handshake cycle
  or at most 4 cycles after it. Full rate needs the decision within 2 cycles.
* A commit is allowed only for an accept verdict that is not barred.
  Admission aborts every other verdict.
* A mark is allowed only with commit low, on an accept verdict that is
  neither barred nor stale.
* A decision before the verdict handshake is a protocol error.
* Verdicts come in lookup order. Every decision takes effect before the next
  verdict is computed, so the next verdict of any connection sees it.
* At every cycle after the sweep, each pool entry is either on its bank's
  free list or held by exactly one slot of one connection.

The bound checker (``vtr_gap_tracker_chk``) asserts these rules, the stream
rules of the three handshakes, the freshness of every view (through a write
count per connection) and pool ownership entry by entry. It also follows one
connection (index 5) with an abstract model that keeps only the expected PSN
and a received bitmap, and asserts each verdict and snapshot against it.

The unit bench drives lossy, duplicated and reordered traffic against a
reference model of the ranges and checks every verdict and snapshot. Its
tests are:

.. list-table::
   :header-rows: 1

   * - Test
     - Size
     - What it adds
   * - ``gap_tracker_random``
     - 64 connections, 8 ranges
     - 6% loss, aborts, verdict backpressure, create and destroy under
       traffic, PSN wraparound, resets in mid-traffic
   * - ``gap_tracker_exhaust``
     - 64 connections, 8 ranges
     - 40% loss on every connection, so banks run empty
   * - ``gap_tracker_rate``
     - 64 connections, 8 ranges
     - one lookup every 6 cycles with the decision 2 cycles late, one
       connection back to back and then a mix, no lookup held back
   * - ``gap_tracker_ranges2``
     - 64 connections, 2 ranges
     - 20% loss, so the slots run out
   * - ``gap_tracker_full``
     - 4,096 connections, 8 ranges
     - the default size, traffic on 256 of them

Every test but ``gap_tracker_rate`` ends by creating one connection at most 8
PSNs short of the wrap and driving it across with the same loss, because
random traffic reaches the wrap only on connections created close to it.

Formal proof
------------

The proof in ``dv/formal/gap_tracker`` runs at 16 connections, 2 ranges,
5-bit PSNs and an 8-PSN window. Its harness drives every input freely from
reset, assumes only the decision rules above, and asserts two properties as
immediate assertions:

* pool conservation: after the sweep, every entry of every bank is on its
  free list or in exactly one slot of one connection, counting a gap word
  that waits in the write stage in place of the one in memory;
* verdict correctness for connection 5 against the same abstract model as
  the checker.

The proof is bounded at a depth of 34 cycles from reset. The sweep takes 17 of
them, and the cover task (``reach``) shows that a no-range verdict is reached
by step 33. An unbounded attempt with PDR did not converge within half an
hour, so none is claimed.

The harness also drives ``s_decide_mark`` freely, so refusal marks are
written during the proof. A mark changes no range or verdict code, so both
properties must still hold, and the ``bmc`` task passed again at depth 34
once the mark was added. The cover task was not rerun then, and no property
checks the barred flag itself, which the placement bench checks instead.

Not built
---------

* Per-connection statistics. Drop causes are counted downstream from the
  verdict.
