Layout
======

The block is laid out at 256 connections (``CONN_COUNT`` = 256), unit by
unit, because the whole design at that size is over a million cells after
synthesis, far past the 40,000 at which a block is laid out whole. Every
unit is laid out with the parameters that the top gives it at that size,
from the same flow settings (``syn/pnr/config.mk``) and the same port
constraints (``syn/unit_ports.sdc``). Every figure below is at the
3,000 ps clock with 60 ps of uncertainty.

Plain ``make pnr`` does all of it. It lays out each of the thirteen units
in turn, then synthesizes the whole design at 256 connections and runs the
gate-level test on that netlist (see "Whole design"). It prints one PASS or
FAIL line for each unit and for the gate-level test, and fails if any of
them fails. ``PNR_UNITS`` names a subset of the units, and
``PNR_PARALLEL`` runs that many at once with ``JOBS`` threads each. The
plain call runs one at a time with every core. Each unit needs a few GB,
and the builder the most time (see "Units").

Flow
----

``make pnr-synth`` synthesizes ``TOP`` at ``PNR_PARAMS`` (256 connections)
with the constraints ``SDC`` and keeps the synthesis stages for the
equivalence check. Synthesis keeps a RAM macro that nothing reads, because
the equivalence check compares macros at their pins and gives no answer for
a macro of the RTL that the netlist lacks. ``make pnr-unit`` runs it, then hands
the netlist to the stock OpenROAD flow, with the router as its OpenROAD and
these settings of ``syn/pnr/config.mk``:

- both corners, WC and BC, with WC for the flow's own steps;
- 35% core utilization and a placement density of 0.55 (0.50 for
  placement and 0.35 for the work-queue fetch, both set in the same file,
  see Units);
- every ``fakeram7`` macro of the platform, with a 2 um halo;
- hold repaired to a margin of 20 ps (``HOLD_SLACK_MARGIN``);
- the clock tree's skew bounded to 50 ps, with the router's own argument
  given to the flow's clock tree step from ``tools/``;
- the virtual clock of the port constraints aligned to the clock tree by
  the router's own command, which ``tools/`` gives to the flow's clock tree
  step as its hook (``PRE_CTS_TCL``);
- hold and setup repaired once more after detailed routing, on extracted
  parasitics, by the router's own command, which ``tools/`` gives to the
  flow's detailed routing step as its hook.

Without the skew bound the tree builder spends skew on setup paths. In the
host port it left 286 ps between the clock of a RAM macro and that of the
register behind it, and hold repair stopped at its buffer limit with -74.7 ps
of hold slack at WC.

Each unit's layout then proves the routed netlist equal to the RTL and
prints the layout's figures with ``syn/pnr/summary.py``. ``make pnr-check``
repeats those two steps on a finished layout, and fails if either fails.
The summary fails on any of these:

- a missing report, or a figure that is missing or not a whole count;
- a router violation, an antenna violation, or a net other than power and
  ground with two or more pins and no wire, clock nets included;
- a design that the router does not call routed;
- a setup or hold slack other than exactly one of each at WC and at BC, a
  negative one (a slack that prints as -0.000 counts as negative), or one
  that shows no path was timed;
- a clock other than ``clk`` and the virtual port clock, or any clock
  whose period is not 3,000 ps;
- a finding of the timer's constraint check (an unconstrained endpoint, an
  input or output without its delays, an unclocked register, a loop);
- an equivalence check that did not pass.

The corner report (``6_corners.rpt``) is written after the final
extraction, so both corners are timed on the routed parasitics.

``make pnr`` gives each unit the parameters of its instance in
``rtl/vtr_top.v`` (``PNR_PARAMS_<unit>`` in the Makefile). These differ
from a unit's own defaults in three units: the context store has seven
clients, the register block three error ports, and the pacer two wake-up
ports. The completion unit has no parameter. One unit is laid out with::

  make pnr-unit TOP=vtr_<unit> SDC=syn/unit_ports.sdc PNR_DIR=build/pnr-<unit> PNR_PARAMS="<its parameters>"

Port constraints
~~~~~~~~~~~~~~~~

The port constraints give every port of a unit the chip's budgets: 600 ps
of the cycle outside the unit on each side, and minimum delays of 30 ps on
inputs and -20 ps on outputs. The delays are set on a virtual clock
(``port_clk``) of the same period and the same 60 ps uncertainty, not on
the unit's clock. The registers on the far side of each port sit on the
same chip clock tree as the unit's own, so a port's budget starts at the
clock as it reaches the unit's registers, not at the ideal edge. The hook
before the clock tree has the router set the virtual clock's source
latency to the tree's earliest and latest arrival at the unit's registers,
and every later step follows the tree as it is repaired and routed. The
router takes one latency range over both corners, so the port paths are
timed somewhat worse than at either corner alone.

Timed from the ideal edge, the 30 ps minimum input delay lies far below the
tree's insertion delay, so every input bit that reaches a register needed
hold buffers for the whole depth of the tree. Placement, with 2,193 input
bits and a tree of about 600 ps at WC, could not meet hold that way: after
114,652 hold buffers it still missed by 605.4 ps at WC.

Synthesis reads the same file. It has no clock tree, so the virtual clock
has no latency there, and the synthesis estimate starts a port path at the
registers' clock edge plus the budget. With the delays on the unit's clock
the estimate started it earlier by the tree it expected (in the congestion
control unit 455 ps after the edge, now 607 ps).

Hooks and hold margin
~~~~~~~~~~~~~~~~~~~~~

The flow gets two hooks of ours besides those in ``tools/``. After the
clock tree, hold is repaired a second time with a buffer limit of 60% of
the instances (``hold.tcl``), because the 60 ps clock uncertainty applies
to hold too and the resizer's default limit is a fifth of the instances.
After the final report, ``corners.tcl`` writes the worst setup and hold
slack of each corner and the count of unrouted signal nets to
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
changed again.

Units
-----

Every unit but the work-queue fetch was laid out by one run of ``make pnr
PNR_PARALLEL=3 JOBS=3`` on commit ``37fa4d4``, which took 1 hour 55
minutes on the 8-core machine beside other runs, the builder alone 55
minutes of it. The work-queue fetch was laid out after its receive
cache changed, on commit ``ce1fdf1``, by the step that ``make pnr`` runs
for it (``make pnr-unit TOP=vtr_wq_fetch SDC=syn/unit_ports.sdc
PNR_DIR=build/pnr/vtr_wq_fetch PNR_PARAMS="CONN_COUNT=256 READ_SLOTS=1024"
JOBS=4``). Its run under ``make pnr`` on commit ``1ff4ee1`` stopped at the
final report when the disk filled. The RTL of the other twelve units is the same on
both commits. The figures are those that ``syn/pnr/summary.py`` printed.
The context store, the register block and the pacer were laid out here for
the first time with their parameters in the top. Their earlier layouts
took the units' own defaults, which give the context store five clients
rather than seven.

Placement is laid out at a placement density of 0.50, set for it alone in
``syn/pnr/config.mk``. At the default of 0.55 its RTL left 57 router violations after detailed routing, 46
after the repair that follows it, nearly all shorts on M6 over the write
fence's entry RAM macro, and a second detailed route with another router
seed (``OR_SEED=2``) left 57 again. At 0.50 it routes clean. At 0.55 with a
macro halo of 4 um it routed clean too, with less hold slack at BC (8.2 ps).

.. list-table::
   :header-rows: 1
   :widths: 12 12 9 20 11 10 26

   * - Unit
     - Cells after synthesis (registers)
     - Cells after layout
     - Macros
     - Setup slack WC, BC (ps)
     - Hold slack WC, BC (ps)
     - Measured by
   * - ``vtr_tx_builder``
     - 253,585 (59,874)
     - 489,326
     - 4 ``fakeram7_128x64``, 16 ``fakeram7_256x256``, 34 ``fakeram7_64x256``
     - 2.2, 752.2
     - 6.4, 5.0
     - ``make pnr`` on ``37fa4d4``
   * - ``vtr_placement``
     - 179,863 (42,339)
     - 389,810
     - 16 ``fakeram7_128x64``, 24 ``fakeram7_256x256``, 4 ``fakeram7_256x32``, 2 ``fakeram7_64x256``
     - 98.4, 755.6
     - 27.3, 14.9
     - ``make pnr`` on ``37fa4d4``
   * - ``vtr_pacer``
     - 94,093 (19,084)
     - 168,393
     - 8 ``fakeram7_2048x39``, 2 ``fakeram7_256x256``, 8 ``fakeram7_256x32``
     - 210.7, 1,025.3
     - 71.7, 14.8
     - ``make pnr`` on ``37fa4d4``
   * - ``vtr_ctx_store``
     - 90,914 (20,052)
     - 273,571
     - 10 ``fakeram7_256x256``, 4 ``fakeram7_64x256``
     - 79.6, 769.4
     - 29.3, 13.6
     - ``make pnr`` on ``37fa4d4``
   * - ``vtr_rto_timer``
     - 43,317 (9,555)
     - 84,625
     - 8 ``fakeram7_2048x39``, 6 ``fakeram7_256x32``
     - 759.4, 1,269.7
     - 49.2, 12.5
     - ``make pnr`` on ``37fa4d4``
   * - ``vtr_ack_engine``
     - 60,173 (12,444)
     - 112,688
     - none
     - 304.2, 1,100.0
     - 21.1, 15.6
     - ``make pnr`` on ``37fa4d4``
   * - ``vtr_cc``
     - 5,819 (1,350)
     - 11,817
     - 6 ``fakeram7_256x32``
     - 501.1, 1,153.8
     - 40.9, 15.7
     - ``make pnr`` on ``37fa4d4``
   * - ``vtr_gap_tracker``
     - 41,626 (10,245)
     - 76,231
     - 3 ``fakeram7_256x32``
     - 347.8, 1,405.8
     - 26.6, 16.4
     - ``make pnr`` on ``37fa4d4``
   * - ``vtr_csr``
     - 40,438 (8,882)
     - 84,395
     - 4 ``fakeram7_256x32``
     - 534.2, 1,227.9
     - 36.7, 16.8
     - ``make pnr`` on ``37fa4d4``
   * - ``vtr_completion``
     - 25,361 (5,481)
     - 55,405
     - 4 ``fakeram7_128x64``, 8 ``fakeram7_256x256``, 8 ``fakeram7_256x32``
     - 366.1, 1,255.4
     - 39.0, 15.2
     - ``make pnr`` on ``37fa4d4``
   * - ``vtr_host_port``
     - 26,225 (7,167)
     - 92,622
     - 12 ``fakeram7_64x256``
     - 292.1, 971.2
     - 29.6, 13.4
     - ``make pnr`` on ``37fa4d4``
   * - ``vtr_wq_fetch``
     - 290,648 (67,354)
     - 608,546
     - 8 ``fakeram7_128x64``, 40 ``fakeram7_2048x39``, 30 ``fakeram7_256x256``, 30 ``fakeram7_256x32``, 4 ``fakeram7_64x256``
     - 81.2, 739.4
     - 22.4, 5.6
     - the step of ``make pnr`` for it, on ``ce1fdf1`` (see above)
   * - ``vtr_rx_parser``
     - 41,336 (8,781)
     - 93,970
     - 12 ``fakeram7_256x256``, 4 ``fakeram7_256x32``, 1 ``fakeram7_64x256``
     - 432.2, 1,022.8
     - 26.1, 7.3
     - ``make pnr`` on ``37fa4d4``

Every unit in the table routed with no router violation, no antenna
violation and no unrouted net, met setup and hold at both corners, and had
its routed netlist proved equal to its RTL (exit 0). In every unit the
resizer's hold repair after the clock tree stopped at its limit of a fifth
of the instances, and the second repair in ``hold.tcl`` went on from there.

The builder closed only in the repair after detailed routing, and with
2.2 ps of setup slack at WC (2.151 ps in the corner report). The repair
figures below were read from its earlier run on commit ``301520c``, which
ended with the same cell count and slacks. After the clock tree its worst
hold slack was -285.9 ps at WC, from the input ``s_sctx_rsp_data[284]`` through one buffer
into ``u_segment.window_una_seq_reg[4]``, and 66,965 endpoints missed hold.
The repairs before routing added 107,613 hold buffers and stopped where
more padding would have taken setup slack from paths through the ports.
After detailed routing the worst hold slack was -208.3 ps, and the repair
on extracted parasitics took six rounds and 98,984 more hold buffers to
reach 5.0 ps. Its cells grew from 253,585 to 489,326, and those of
placement from 179,863 to 389,810, mostly by hold buffers at the ports (see
below).

Work-queue fetch
~~~~~~~~~~~~~~~~

The work-queue fetch is placed at a density of 0.35, set for it alone in
``syn/pnr/config.mk``, because its hold buffers need room beside its
registers. Its last layout at 0.55 (commit ``1634a0f``) still had 96,105
endpoints missing hold after the repairs that follow the clock tree, the
worst at -562.5 ps, because the rows around those registers were full.

Most of that hold need is not at the ports. We timed the netlist of
``make pnr-synth`` before the change with ideal clocks. At BC, 103,926
endpoints missed hold, 93,875 of them registers whose enable feeds them
back through a multiplexer. Such a loop runs 40 to 67 ps from the clock
edge, against the 60 ps uncertainty and about 9 ps of hold time, so each
needs 20 to 50 ps of buffers once the 20 ps margin is added. The largest
group was the live-value table of the receive cache's page RAM, 32,760 of
the unit's 100,100 registers. At WC 1,542 endpoints missed, 1,414 of
them behind 1,029 input bits, most of these ``s_desc_r_data`` into the
receive beat buffer and its registers, and the responder slot fields
into ``u_rwork.slot_wdata_reg``.

The page RAM now has one port and a held write instead of two banks and
the table (see :doc:`arch/wq_fetch`). That took the unit from 444,384
cells, 100,100 registers and 128 macros to 290,648 cells, 67,354 registers
and 112 macros. After the clock tree the virtual clock had 356.0 ps early
and 640.4 ps late, and 70,082 endpoints missed hold, the worst at
-310.6 ps from the responder slot inputs into ``u_rwork.slot_wdata_reg``.
The resizer's repair stopped at its buffer limit with 81,121 buffers, and
the second repair in ``hold.tcl`` met the 20 ps margin with 111,234 more.
After global routing the late end had grown to 805.3 ps and 8,031 more
hold buffers were added. After detailed routing the worst hold slack was
-100.5 ps on extracted parasitics, and the repair took three rounds and
1,943 buffers to reach 5.5 ps. The flow after synthesis took 23 minutes
in its first run on ``291fa3c`` and 32 minutes beside CI on ``ce1fdf1``.

Port hold at two corners
~~~~~~~~~~~~~~~~~~~~~~~~

The router gives the virtual clock one latency range for both corners. The
early end is the soonest arrival at the unit's registers, which is at BC,
and the late end is an arrival at WC. Hold at WC therefore launches an
input at the BC arrival of the tree and captures it at the WC arrival, and
hold at BC captures an output at the WC arrival. In the builder, after the
clock tree, the virtual clock had 350.5 ps early and 602.9 ps late, while
the tree reached its registers in 607.4 ps to 623.9 ps at WC, so an input
bit needed about 260 ps more of hold buffers at WC than either corner
alone asks for. A mode for each corner, with its own copy of the
constraints, would give each corner its own latency. The flow defines one
mode with two corners, and a mode for each corner has not been tried.

Whole design
------------

``make pnr`` synthesizes the whole design at 256 connections with the
chip constraints (``syn/vtr.sdc``), by ``make pnr-synth TOP=vtr_top
SDC=syn/vtr.sdc``, for the gate-level test below. On commit ``1ff4ee1`` it
meets the clock by 13.9 ps by the layout estimate. The whole design is not
laid out in one piece, because it is far past 40,000 cells (see
:doc:`known_issues`, "Timing and layout").

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 1,151,821 (267,453 registers)
   * - Area
     - 755,913.1 um2
   * - Worst slack, layout estimate
     - 13.9 ps
   * - Worst slack, nets unbuffered
     - -235.6 ps
   * - Macros
     - 320: 102 ``fakeram7_256x256``, 73 ``fakeram7_256x32``, 56
       ``fakeram7_2048x39``, 57 ``fakeram7_64x256``, 32 ``fakeram7_128x64``

The macro count is read from the synthesis cell report. Eight of the
``fakeram7_64x256`` are the header queue of the builder's record update.
Since the receive cache's page RAM has one port, the design takes 56
``fakeram7_2048x39`` where it took 72.

The worst path by the estimate runs from a connection register of the
work-queue fetch's receive fetch (``u_wq_fetch.u_rfetch.op_conn_reg``)
into the count of its retry queue. The plain report's worst path runs
between two queues of the pacer's timing wheel
(``u_pacer.u_wheel.g_queue``). The paths behind the earlier figure of
63.8 ps, from the pacer's insert queue into the live-value table of its
wheel's head RAM and the receive cache's first-entry register, were not
read again in this run.

The reset is timed as a data input, 300 ps after the clock in
``syn/vtr.sdc`` and 600 ps in ``syn/unit_ports.sdc``, with no false path.
Several units use it as data (for example the ACK engine's receive side
takes ``init_done && !rst`` as its enable, and the receive parser and
placement gate valid outputs with ``!rst``), so real paths run from
``rst`` through a few logic levels and several enables of 100 to 285
pins into wide registers. Most of their delay is the fan-out of the reset
tree and of those enables, which the resizer buffers after placement. In
an earlier round they missed by up to 2,246 ps into the ACK engine's
receive registers (``u_ack_engine.u_rx.rreq_m_reg``). The reset paths of
the run above were not read apart from the worst paths named above.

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

On the netlist of ``make pnr-synth`` above (commit ``1ff4ee1``), the
gate-level test of ``make pnr`` passed. The shell's checks held in both
instances to the end of ``top_smoke`` (cycle 20,047), and the test's own
checks passed, 538,736 host bytes compared with the model. The target
passes only on the simulator's exit status together with exactly one
``TEST PASSED`` line and no failure line in the log, because the simulator
exits 0 after the bench prints ``TEST FAILED``. It runs under a one-hour
limit.

Macro trials
------------

The register-file macros never routed clean in a unit layout, so we laid
out one macro of each type alone, between input and output registers, in
``syn/harness/vtr_macro_harness.v``. The harness takes the macro type as
``MACRO_TYPE`` and a core utilization that leaves room around the macro::

  make pnr-unit TOP=vtr_macro_harness RTL_FILELIST=syn/harness/harness.f \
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
repaired to a 20 ps margin. The trials ran with the port delays on the
harness's own clock, and were not rerun with the margin or with the
virtual port clock. The two smaller register files were not laid out
alone.

The RAM wrappers therefore use the ``fakeram7`` macros alone (see "RAMs"
in :doc:`architecture`).
