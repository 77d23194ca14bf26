Layout
======

The block is laid out at 256 connections (``CONN_COUNT`` = 256), unit by
unit, because the whole design at that size is over a million cells after
synthesis, far past the 40,000 at which a block is laid out whole. Every
unit is laid out from the same flow settings (``syn/pnr/config.mk``) and the
same port constraints (``syn/unit_ports.sdc``). The port constraints give
every port of a unit the chip's budgets: 600 ps of the cycle outside the
unit on each side, and minimum delays of 30 ps on inputs and -20 ps on
outputs. Every figure below is at the 3,000 ps clock with 60 ps of
uncertainty.

Flow
----

``make pnr-synth`` synthesizes ``TOP`` at ``PNR_PARAMS`` (256 connections)
with the constraints ``SDC`` and keeps the synthesis stages for the
equivalence check. Synthesis keeps a RAM macro that nothing reads, because
the equivalence check compares macros at their pins and gives no answer for
a macro of the RTL that the netlist lacks. ``make pnr`` runs it, then hands
the netlist to the stock OpenROAD flow, with the router as its OpenROAD and
these settings of ``syn/pnr/config.mk``:

- both corners, WC and BC, with WC for the flow's own steps;
- 35% core utilization and a placement density of 0.55;
- every ``fakeram7`` macro of the platform, with a 2 um halo;
- hold repaired to a margin of 20 ps (``HOLD_SLACK_MARGIN``);
- the clock tree's skew bounded to 50 ps, with the router's own argument
  given to the flow's clock tree step from ``tools/``.
- hold and setup repaired once more after detailed routing, on extracted
  parasitics, by the router's own command, which ``tools/`` gives to the
  flow's detailed routing step as its hook.

Without the skew bound the tree builder spends skew on setup paths. In the
host port it left 286 ps between the clock of a RAM macro and that of the
register behind it, and hold repair stopped at its buffer limit with -74.7 ps
of hold slack at WC. With the bound the same unit meets hold by 106.3 ps at
WC and 15.5 ps at BC.

``make pnr`` then proves the routed netlist equal to the RTL and prints the
layout's figures with ``syn/pnr/summary.py``. The summary fails on a
missing report, a router violation, an antenna violation, an unrouted net,
negative setup or hold slack at either corner, or an equivalence check that
did not pass. ``make pnr-check`` repeats those two steps on a finished
layout. A unit is laid out with::

  make pnr TOP=vtr_<unit> SDC=syn/unit_ports.sdc PNR_DIR=build/pnr-<unit>

The completion unit and the host port have no connection parameter, and
the top level instantiates them the same way at every size, so they are
laid out at their defaults with ``PNR_PARAMS=`` given empty.

The flow gets two hooks of ours. After the clock tree, hold is repaired a
second time with a buffer limit of 60% of the instances (``hold.tcl``),
because the 60 ps clock uncertainty applies to hold too and the resizer's
default limit of a fifth of the instances stopped short on every block we
laid out. After the final report, ``corners.tcl`` writes the worst setup
and hold slack of each corner and the count of unrouted signal nets to
``6_corners.rpt``, because the flow's own report gives one slack over both
corners.

Hold is repaired to 20 ps rather than to zero by the resizer's repair after
the clock tree, its repair after global routing and the second repair in
``hold.tcl``. These repairs time the wires by the global routing estimate,
which gives short nets more capacitance than the extraction of the routed
design, so a short path can lose more than the margin once it is routed.
In the context store a path from ``l_data_reg[263]`` through one inverter to
``r_data_reg[263]`` had 22.1 ps of hold slack at BC after global routing
and -1.05 ps after extraction. Its data arrived 12.4 ps earlier, the clock
skew against it grew by 7.7 ps and the reconvergence credit fell by 3.1 ps.
Eight endpoints of that unit lost 20 to 24 ps this way, against a median of
0.1 ps over all endpoints. The repair after detailed routing therefore
works on extracted parasitics, repairs hold to 5 ps and routes the nets it
changed again. In the context store it added 190 hold buffers, and the
unit ended with 15.3 ps of hold slack at BC.

Units
-----

The last round laid out nine units with the repair after detailed routing,
each by one run of ``make pnr TOP=vtr_<unit> SDC=syn/unit_ports.sdc
PNR_DIR=build/pnr-<unit> JOBS=3`` (``PNR_PARAMS=`` empty for the completion
unit and the host port) on commit ``d20c965`` of the layout branch. The
table gives the figures that ``syn/pnr/summary.py`` printed. The ACK engine
and the pacer were laid out in the round before, without that repair, and
were not run again.

=================== ================= ========== =============== ===============
Unit                Cells (synthesis) Cells      Setup WC, BC    Hold WC, BC
=================== ================= ========== =============== ===============
``vtr_cc``          5,811             11,952     503.6, 1,271.9  105.1, 17.8
``vtr_gap_tracker`` 42,211            76,197     380.1, 1,592.1  96.7, 17.9
``vtr_completion``  23,956            58,284     65.7, 1,262.6   83.0, 13.3
``vtr_csr``         40,270            81,902     470.0, 1,343.7  105.2, 12.5
``vtr_host_port``   26,241            94,641     189.3, 1,112.3  106.3, 15.5
``vtr_rx_parser``   41,281            102,336    271.3, 1,036.8  95.4, 14.2
``vtr_rto_timer``   43,328            87,023     587.1, 1,428.8  105.3, 15.8
``vtr_ctx_store``   69,575            164,939    224.5, 1,097.8  84.8, 15.3
``vtr_ack_engine``  59,796            121,143    82.7, 1,012.3   100.9, 17.0
``vtr_pacer``       93,723            171,321    153.4, 1,185.2  95.7, 16.0
=================== ================= ========== =============== ===============

Every unit in this table routed with no router violation, no antenna
violation and no unrouted net, met setup and hold at both corners, and had
its routed netlist proved equal to its RTL. The first six rows match the
round before to within 12 cells and 1.5 ps, because the repair after
detailed routing found nothing to mend in them but slew and load limits
(four pins in the receive parser, nine in the host port) and 8 hold
buffers in the receive parser. The context store needed it: before that
repair its extracted hold slack at BC was -2.6 ps. The timer wheel's
synthesized netlist now keeps the two macros of its head RAM's second
bank. That bank is never written, because the head RAM is never read and
written in one cycle, and without the macros the equivalence check gave no
answer. Placement does not close (see below), and the work-queue fetch and
the builder were not run.

Placement
~~~~~~~~~

``make pnr TOP=vtr_placement SDC=syn/unit_ports.sdc
PNR_DIR=build/pnr-placement JOBS=3`` on commit ``2ce7d9b`` was stopped in
global routing, because hold could not be met. Synthesis gave 160,393 cells
(37,088 registers) and met the clock by 69.2 ps by the layout estimate. The
clock tree has 37,134 sinks in 11 levels, with an insertion delay of 598 ps
to 612 ps at WC, against about 400 ps in the context store. The port
constraints time every input from the ideal clock edge, so a port that
feeds a register directly needs about 630 ps of delay at WC to meet hold.
The unit has 2,193 input bits.

After the clock tree the two hold repairs inserted 114,652 buffers and left
-605.4 ps of hold slack at WC (``ingress_rd_data`` into
``write_engine.prev_reg[266]``), with 23,246 endpoints that the resizer
would not pad further because the padding took their setup slack. The
worst setup path then ran from ``s_walk_r_valid`` through about 1,070 ps of
hold buffers and 1,830 ps of logic to ``txck.queue.error_reg[4]``, with
2.3 ps to spare. After global routing 30,358 endpoints missed hold, the
worst by 676.1 ps. The ports that feed deep logic (the walk response
``s_walk_r_*`` into the translation RAMs, ``s_cmd_region`` into the
translation and the verdict) share their nets with direct captures, so
their hold padding and their setup paths compete. A change in the RTL does
not remove the padding, which every captured input bit needs.

In the chip, the register that drives a port of placement sits behind a
clock tree of its own, so the ideal edge is the wrong reference for the
port budgets. We ran one trial of ``make pnr`` on the same RTL and flow
(commit ``d20c965``) with a copy of ``syn/unit_ports.sdc`` that puts every
port delay on a virtual clock of the same period and uncertainty, and a
hook before the clock tree that has the router give that virtual clock the
tree's arrival at the registers (340 ps early, 591 ps late). The trial
passed every check: 161,084 cells after synthesis and 348,705 after
layout, 46 macros, no router or antenna violation, no unrouted net, 77.2 ps
and 779.7 ps of setup slack and 32.3 ps and 13.2 ps of hold slack at WC and
BC, and the routed netlist proved equal to its RTL. Its worst setup path
runs from port to port (``s_verdict_expected[4]`` to ``pend_reserve``).
The repair after detailed routing mended -3.5 ps of hold at BC with 760
buffers. These constraints are not the flow's, so the trial is not a row
of the table. Taken into ``syn/unit_ports.sdc``, they would change every
unit's layout, and every unit would have to be laid out again.

Earlier round
~~~~~~~~~~~~~

This round was made before the skew bound, on earlier RTL. Each row is one run of ``make pnr TOP=vtr_<unit> SDC=syn/unit_ports.sdc
PNR_DIR=build/pnr-<unit>`` on the RTL of this branch, with the figures
that ``syn/pnr/summary.py`` printed. ``JOBS`` was 1 to 3, which sets only
the thread count. Every routed netlist in the table was proved equal to
its RTL, and none has an antenna violation.

.. list-table::
   :header-rows: 1
   :widths: 14 13 11 22 10 10 10 10

   * - Unit
     - Cells after synthesis (registers)
     - Cells after layout
     - Macros
     - Area, cells and macros (um2)
     - Violations, unrouted nets
     - Setup slack WC, BC (ps)
     - Hold slack WC, BC (ps)
   * - ``vtr_cc``
     - 5,407 (1,350)
     - 11,584
     - 6 ``fakeram7_256x32``
     - 1,289 and 2,107
     - 0, 0
     - 165.7, 1,095.6
     - 45.8, 17.0
   * - ``vtr_completion``
     - 23,369 (5,481)
     - 56,493
     - 4 ``fakeram7_128x64``, 8 ``fakeram7_256x256``, 8 ``fakeram7_256x32``
     - 5,803 and 26,598
     - 0, 0
     - 341.1, 1,396.2
     - 53.8, 6.1
   * - ``vtr_host_port``
     - 26,241 (7,167)
     - 88,821
     - 12 ``fakeram7_64x256``
     - 9,189 and 18,673
     - 0, 0
     - 110.7, 1,006.4
     - 21.4, 16.0
   * - ``vtr_csr``
     - 40,086 (8,883)
     - 80,270
     - 4 ``fakeram7_256x32``
     - 9,083 and 1,404
     - 0, 0
     - 612.0, 1,261.2
     - 97.1, 15.7
   * - ``vtr_rx_parser``
     - 40,577 (8,781)
     - 120,786
     - 12 ``fakeram7_256x256``, 4 ``fakeram7_256x32``, 1 ``fakeram7_64x256``
     - 11,988 and 36,477
     - 0, 0
     - 72.9, 949.9
     - 34.0, 13.3
   * - ``vtr_gap_tracker``
     - 42,211 (10,245)
     - 80,380
     - 3 ``fakeram7_256x32``
     - 8,961 and 1,053
     - 0, 0
     - 376.9, 1,588.3
     - 72.4, 16.6
   * - ``vtr_rto_timer``
     - 44,683 (13,378)
     - 98,468
     - 8 ``fakeram7_2048x39``, 6 ``fakeram7_256x32``
     - 10,712 and 29,202
     - 0, 0
     - 455.5, 1,264.7
     - 107.8, 16.3
   * - ``vtr_ctx_store``
     - 65,469 (15,878)
     - 147,170
     - 10 ``fakeram7_256x256``, 4 ``fakeram7_64x256``
     - 15,470 and 34,154
     - 0, 0
     - 581.9, 1,273.7
     - 87.1, 14.5

Most of the cells added in layout are hold buffers. The resizer's timing
repair buffers, nearly all of them for hold, make up 40% to 60% of the
cells after layout. The 60 ps uncertainty applies to hold as well, so a
path of a few gates between two registers misses hold without a buffer,
and every input port needs buffers to cover its 30 ps minimum delay
against the clock tree's insertion delay.

In that round these units were not laid out:

- ``vtr_ack_engine``. Its synthesis at 256 connections misses the clock by
  10.8 ps by the layout estimate, on a path from the receive drain queue's
  read pointer to the ``s_expiry_ready`` output, so ``make pnr`` stops
  after synthesis. The path is to be mended in the RTL, which is being
  changed on another branch.
- ``vtr_pacer``, ``vtr_placement``, ``vtr_wq_fetch`` and
  ``vtr_tx_builder``. Not reached in this round. In the whole design's
  netlist they hold 17,660, 33,674, 49,620 and 61,090 registers, against
  16,164 for the context store, so the last three are several times the
  size of any unit above. The pacer, placement and the work-queue fetch are
  being changed on other branches, and their layouts would be of RTL that
  is about to change.

The congestion control unit was laid out once before the hold margin was
added, with 329.1 ps and 1,191.4 ps of setup slack and 50.0 ps and 6.1 ps
of hold slack at WC and BC. The row above is the run with the margin.

Whole design
------------

The whole design was synthesized at 256 connections with the chip
constraints (``syn/vtr.sdc``) by ``make pnr-synth TOP=vtr_top JOBS=1``. The
run took about 7 minutes. It meets the clock by 27.7 ps by the layout
estimate. The whole design is not laid out, because it is far past 40,000
cells.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 1,298,948 (298,451 registers)
   * - Area
     - 829,303.6 um2
   * - Worst slack, layout estimate
     - 27.7 ps
   * - Worst slack, nets unbuffered
     - -408.6 ps
   * - Macros
     - 336: 102 ``fakeram7_256x256``, 73 ``fakeram7_256x32``, 72
       ``fakeram7_2048x39``, 57 ``fakeram7_64x256``, 32 ``fakeram7_128x64``

The macro count is read from the synthesis cell report. Eight of the
``fakeram7_64x256`` are the header queue of the builder's record update.

The worst path by the estimate runs from the read pointer of the ACK
engine's receive drain queue (``u_ack_engine.u_rx.u_drain_fifo``) into the
engine's read step count, and the plain report's worst endpoints are on
the same path. The receive cache of the work-queue fetch decided the
previous run, which missed by 6,125.6 ps, because synthesis built its two
first-free searches over the 1,024-bit page and entry free masks as chains
of up to 286 cells into the live-value table of the page RAM. The cache now
holds its next free entry and page in registers, loaded from searches
written as balanced trees (see :doc:`arch/wq_fetch`). Synthesized alone
with every port timed (``make synth TOP=vtr_wq_rcache
SDC=syn/unit_ports.sdc``), it meets the clock by 20.7 ps with
``SYNTH_PARAMS=CONN_W=8`` and by 155.1 ps at full size.

The reset is timed as a data input, 300 ps after the clock in
``syn/vtr.sdc`` and 600 ps in ``syn/unit_ports.sdc``, with no false path.
Several units use it as data (for example the ACK engine's receive side
takes ``init_done && !rst`` as its enable, and the receive parser and
placement gate valid outputs with ``!rst``), so real paths run from
``rst`` through a few logic levels and several enables of 100 to 285
pins into wide registers. In the previous run they missed by up to
2,246 ps into the ACK engine's receive registers
(``u_ack_engine.u_rx.rreq_m_reg``). In this run the worst of them ends on
the engine's receive intake registers with 291.8 ps to spare, and most of
its delay is the fan-out of the reset tree and of those enables, which the
resizer buffers after placement.

Gate-level test
~~~~~~~~~~~~~~~

``make pnr-gate`` runs ``top_smoke`` in the simulator on the netlist that
``make pnr-synth`` writes for the whole design, with the platform's cell
models and our macro models, from X, two instances back to back. The bench
is built with the smoke test alone (``GATE_TEST_SET``), because the other
top-level tests read signals inside the RTL's hierarchy. A shell in place
of ``vtr_top`` asserts that every valid and ready is known from the first
edge after reset, and that each last is known while its valid is asserted.
The lasts (``m_axi_wlast``, ``m_axis_tx_tlast``) ride in their ports' data
queues, which are not reset, and the AXI reset rules ask only for the
valids to be driven low.

Run before the fix below, the netlist left reset with every valid and ready
known in both instances, and kept them known through the units'
initialization and the register setup of the test. At cycle 7,385 of the
run (reset ends at cycle 7) ``m_axi_arvalid`` went unknown in both
instances, so ``make pnr-gate`` failed. We stopped the run about 680 cycles
later, so the smoke test's own checks were not reached.

Two more runs printed the unknown registers of the host port and of
placement around that cycle. The first registers to go unknown are
placement's transmit check stage valid (``u_placement.txck.c1_valid_reg``)
at cycle 7,377, then the translation pipeline's stage valids, the walker's
valids and the transmit check queue's walk flags. At cycle 7,385 the host
port's walk credit, walk tag queue, tag busy bits and the AR arbiter's held
grant to the walker go unknown together, and ``m_axi_arvalid`` follows.
``c1_valid_reg`` goes unknown only when the transmit check request's valid
(``s_txck_valid``, from the transmit builder) or placement's ``init_done``
is unknown in the cycle before.

The RTL tests start from random two-state values, so they cannot see this.
A four-state RTL run of ``top_smoke`` does not show it either, because
without ``VTR_MACROS`` every RAM is built in flops. With ``VTR_MACROS``
defined, the macro models of ``dv/lib/macros``, 256 connections, seed 1
and monitors bound into the builder and placement, the four-state RTL run
goes wrong at about the same cycle (7,380). The
requester snapshot that the context store answers to the builder's
segmenter is unknown, so the entry's window, hole and send decisions are
unknown, then its kind and payload, and ``m_txck_valid`` follows.

The cause is the live-value table of the banked ``vtr_ram_1r1w``, which
keeps the bank of each row's last write and had no reset. A read of a row
never written took an unknown bank. A write in the same cycle goes to the
bank that the read leaves free, so its bank and its own table entry became
unknown, and every later read of the written row returned X. The context
store's cache RAM was the first to do this, at cycle 4,696, followed by
the receive cache's private data and the send and read work lists of the
work-queue fetch. The table is now reset to bank 0, so ``vtr_ram_1r1w``
has a reset input. The banks themselves are still not reset.

After the fix, the same four-state run with the macro models reached the
end of ``top_smoke`` and printed its pass line, with no unknown on the
segmenter's ``m_txck_valid`` or on placement's ``s_txck_valid`` and
``c1_valid_reg`` in either instance. The simulator still exits with an
error, because bound checkers fire on unknown values that a two-state run
never has. Reads of the work-queue doorbell's peek RAM at an unknown
address are reported in most cycles (about 4,800 in each instance). That
read is enabled in every cycle at the row of ``drop_conn``, which is only
defined in the cycle before ``drop_valid``. Placement's fence entry queue
returns 12 words with unknown bits in each instance, and the context
store's first response queue one. These were also reported by the
four-state run without the macros and were not traced.

On the netlist of ``make pnr-synth`` above, ``make pnr-gate`` passed.
Every valid and ready stayed known in both instances to the end of
``top_smoke`` (cycle 20,559), and the test's own checks passed.

Macro trials
------------

The register-file macros never routed clean in a unit layout, so we laid
out one macro of each type alone, between input and output registers, in
``syn/harness/vtr_macro_harness.v``. The harness takes the macro type as
``MACRO_TYPE`` and a core utilization that leaves room around the macro::

  make pnr TOP=vtr_macro_harness RTL_FILELIST=syn/harness/harness.f \
    RTL_TOP_FILE=syn/harness/vtr_macro_harness.v PNR_PARAMS=MACRO_TYPE=<n> \
    SDC=syn/unit_ports.sdc CORE_UTILIZATION=<u> PNR_DIR=build/pnr-h<n>

.. list-table::
   :header-rows: 1

   * - Type
     - Macro
     - Utilization
     - Cells after layout
     - Router violations
     - Setup slack WC, BC (ps)
     - Hold slack WC, BC (ps)
   * - 0
     - ``fakeram7_64x21``
     - 23%
     - 621
     - 0
     - 2,100.4, 2,227.1
     - 59.1, 13.3
   * - 1
     - ``fakeram7_64x25``
     - 25%
     - 671
     - 0
     - 2,111.9, 2,230.0
     - 62.2, 10.0
   * - 2
     - ``fakeram7_64x28``
     - 26%
     - 744
     - 0
     - 2,106.3, 2,227.5
     - 66.2, 9.2
   * - 3
     - ``fakeram7_64x256``
     - 19%
     - 5,538
     - 0
     - 2,079.9, 2,203.3
     - 52.6, 4.9
   * - 4
     - ``fakeram7_128x64``
     - 35%
     - 995
     - 0
     - 2,118.8, 2,232.7
     - -115.5, -78.3
   * - 5
     - ``fakeram7_256x32``
     - 7%
     - 1,893
     - 0
     - 2,088.8, 2,220.0
     - 78.3, 9.1
   * - 6
     - ``fakeram7_256x34``
     - 7%
     - 1,916
     - 0
     - 2,080.7, 2,213.5
     - 42.2, 8.7
   * - 7
     - ``fakeram7_256x256``
     - 10%
     - 7,201
     - 0
     - 2,048.8, 2,187.5
     - 36.5, 8.8
   * - 8
     - ``fakeram7_2048x39``
     - 3%
     - 12,153
     - 0
     - 1,991.9, 2,160.2
     - 69.1, -1.7
   * - 11
     - ``fakeregfile_128x64``
     - 9%
     - not finished
     - 232, 178, 137, 208, 183 and 318 in the first six rounds
     - not reached
     - not reached

The violations of the register file are the ones seen in the unit layouts.
Of the last 318, 314 lie on M4 at the macro's pin edge, between the wires
to its signal pins and its own VDD and VSS pins (metal spacing, end-of-line
spacing and keep-out, corner spacing). We stopped that run after six rounds
of the router. The one-port macros carry the same pins and supply straps,
but their M4 obstruction covers the whole outline, where the register
file's leaves 0.1 um free along each pin edge. We take that gap to be what
lets the router bring wires in beside the straps.

Every one-port trial was proved equal to the harness RTL. The
``fakeram7_128x64`` trial ran before the second hold repair was added, and
misses hold at its input ports. The ``fakeram7_2048x39`` trial misses hold
at BC by 1.7 ps on a path from a register into the macro's write data,
whose hold time is 50 ps. The trials repaired hold to zero, and the routed
parasitics took the last picoseconds back, which is why hold is now
repaired to a 20 ps margin. The trials were not rerun with the margin. The
two smaller register files were not laid out alone.

The RAM wrappers therefore use the ``fakeram7`` macros alone (see "RAMs"
in :doc:`architecture`).
