Congestion control
==================

``vtr_cc`` holds one congestion control rate per connection, in bytes per
cycle as 8.24 fixed point. An ECN echo cuts the rate multiplicatively and a
periodic sweep raises it additively back toward the connection's peak. Every
change is sent to the pacer as a cap, which the pacer applies as
``min(programmed, cap)`` to the peak and the average.

Operation
---------

Rate programming carries the same peak that the pacer receives. It sets both
the CC rate and the stored peak to that value, clears the decrease history and
sends the new rate as a cap.

An echo decreases the rate when no decrease has happened in the last
``cfg_decrease_interval`` ticks. The new rate is

    max(floor(rate x factor / 2^16), min(rate, FLOOR))

where ``factor`` is ``cfg_decrease_factor`` in 0.16 format and ``FLOOR`` is
62,915 (10 Mb/s at 3.0 ns, 0.00375 bytes per cycle). A rate that is already
below the floor is left where it is. An echo inside the interval is ignored.
A decrease that leaves the rate unchanged records the decrease time but sends
no cap.

Every ``cfg_increase_period`` ticks (a period of 0 counts as 1) a sweep visits
every connection in index order. A connection whose rate is below its peak is
raised by ``cfg_increase_step`` and capped at the peak, and the new rate is
sent. A sweep that falls due while another runs starts right after it, so the
period must be longer than the ``CONN_COUNT`` cycles a sweep takes.

The tick counter starts when ``init_done`` rises and advances every 333 cycles.
The decrease time is kept as a 16-bit tick stamp with a hold bit. The sweep
clears the hold bit once the interval has passed, so the interval and the sweep
period together must stay below 65,536 ticks (65 ms).

Pipeline
--------

One operation is issued per cycle, chosen in this order: rate programming,
then echoes and sweep visits taking turns. Each runs through a read-modify-write
pipeline of five stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - P0
     - pick the operation, read the entry
   * - P1
     - entry arrives from the RAM
   * - P2
     - two 16x16 partial products of the rate and the factor, rate plus step,
       interval check
   * - P3
     - sum of the partial products, raised rate capped at the peak, floor limit
   * - P4
     - floor applied, entry written back, cap pushed

An operation is not issued while another operation on the same connection is
in P1 to P4, so back-to-back echoes on one connection each see the previous
result. The bubble costs at most four cycles. The cap queue has 8 entries, and
an operation is issued only when the queue has room for every operation in
flight, so backpressure on ``m_cap`` stalls the inputs and never loses a cap.

The entry RAM is 4,096 x 81 bits (rate 32, peak 32, stamp 16, hold 1) behind
``vtr_ram_1r1w``, which maps it to the 1R1W register file macros. After reset
it is cleared in ``CONN_COUNT`` cycles and then ``init_done`` rises. No input
is accepted and no cap is offered before then.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_rate_valid``, ``s_rate_ready``
     - in, out
     - 1
     - rate programming, from the command path
   * - ``s_rate_conn``
     - in
     - 12
     - connection index
   * - ``s_rate_peak``
     - in
     - 32
     - programmed peak, 8.24 bytes per cycle
   * - ``s_rate_gen``
     - in
     - 8
     - generation, stored with the entry
   * - ``s_ecn_valid``, ``s_ecn_ready``
     - in, out
     - 1
     - ECN echo seen in an ACK, from the ACK engine
   * - ``s_ecn_conn``
     - in
     - 12
     - connection index
   * - ``s_ecn_gen``
     - in
     - 8
     - generation of the ACK that carried the echo
   * - ``cfg_decrease_factor``
     - in
     - 16
     - multiplicative factor, 0.16
   * - ``cfg_decrease_interval``
     - in
     - 16
     - shortest time between two decreases of one connection, in ticks
   * - ``cfg_increase_step``
     - in
     - 32
     - additive step, 8.24
   * - ``cfg_increase_period``
     - in
     - 16
     - sweep period in ticks
   * - ``m_cap_valid``, ``m_cap_ready``
     - out, in
     - 1
     - new cap for the pacer
   * - ``m_cap_conn``
     - out
     - 12
     - connection index
   * - ``m_cap_rate``
     - out
     - 32
     - CC rate, 8.24
   * - ``init_done``
     - out
     - 1
     - initialization sweep finished
   * - ``stat_decrease``
     - out
     - 1
     - pulse per echo that lowered the rate, for ``CC_DECREASES``

Rules for verification
----------------------

- Caps of one connection come out in the order of the operations that caused
  them. Caps of different connections may interleave.
- An echo and a sweep visit of the same connection are applied in the order
  they are issued. That order is free when the echo arrives while a sweep is
  running.
- A rate never exceeds its peak through an increase and never drops below
  ``min(rate, FLOOR)`` through a decrease.

Every rate command stores its generation in the entry, and an echo of another
generation is ignored. The ACK engine's echo carries the generation of the ACK
that held the mark.

Not built
---------

The sweep does not skip connections that are not created. Their rate and peak
are zero, so the visit changes nothing.
