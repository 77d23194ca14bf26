# Vettore-RNIC

A reliable RDMA transport subsystem for 4,096 connections, between a 512-bit
AXI4 host port and a 100 Gb/s Ethernet MAC, on one 333 MHz clock. Every data
packet names its connection, message, offset and length, so the receiver
writes it straight to its final host address in any arrival order. The
receiver tracks only the PSNs it is missing, the sender retransmits
selectively from SACK bitmaps, and each connection is paced to a peak, an
average and a burst on a two-level timing wheel.

The RTL is Verilog-2005 under `rtl/`, the testbenches are SystemVerilog under
`dv/`, and the specification is `doc/interface.rst`. The C register header is
`sw/vtr_regs.h`.

## Block diagram

```
              AXI4-Lite                                   AXI4 host memory
                  |                                              |
              vtr_csr --- commands to every unit          vtr_host_port
                  |                                    desc  pay  walk  place cqe msix
              doorbells                                  |     |    |     |     |
                  |                                      |     |    |     |     |
            vtr_wq_fetch ---------------------------------+     |    |     |  vtr_completion
              |     ^  sdesc                                    |    |     |     ^
         wake |     |                                           |    |     |     | CQEs
              v     v                                           |    |     |     |
  vtr_cc -> vtr_pacer -> vtr_tx_builder ------------------------+    |     |     |
              ^   release     |  ^    \--> m_axis_tx --> MAC         |     |     |
              |               |  |ACK requests                       |     |     |
     vtr_rto_timer <----------+  |                                   |     |     |
              |                  |                                   |     |     |
              v                  |                                   |     |     |
        vtr_ack_engine ----------+--> retire, consume, faults --> vtr_wq_fetch   |
           ^       ^                                                  |     |
      ACKs |       | placed (write fence)                             |     |
           |       |                                                  |     |
 MAC --> vtr_rx_parser --> vtr_placement (admission, writes) ---------+-----+
                               ^   |
                               |   v
                          vtr_gap_tracker

  vtr_ctx_store serves the configuration, requester and responder records to
  the register block, parser, builder and ACK engine.
```

## Status

Every one of the thirteen units is built with a bound SystemVerilog checker
and its own tests, and `rtl/vtr_top.v` connects all of them. The one port
left open is the ACK engine's port of messages acknowledged by SACK, which
the work-queue fetch does not take yet. Two instances exchange SEND, WRITE
and READ traffic back to back through the link model. Every top-level test
runs in CI in both Verilator and the team simulator, with every unit's
checker bound into both instances (`make test`), except
`top_read_slot_deadlock`, which runs in the team simulator alone. The rows
cover traffic at both parameter corners and under 1% loss, the small-packet
receive rate for WRITEs and SENDs, SENDs into receive buffers laid out at
random over 4 KiB pages, READ floods with more READs
than responder slots at both ends, a bounds fault in mid-message, gap-pool
exhaustion, PSN wrap, late duplicates, the write fence, reordered reads,
wait mode, destroy and re-create with old packets in flight, reset of either
peer in mid-traffic and alone with an access on every port in the first
cycle after it, ENABLE, host errors on every kind of access, the tail-loss
probe, RNR waits, admission causes, ECN and rate changes, pacing from host
pages that miss the translation cache, 100 Gb/s both ways at once, recovery
under loss, and the stop of a connection's queued frames for every cause of
error or teardown.

These rows fail and are listed in `dv/known_failing.tsv`:

- `top_read_slot_deadlock`, two ends that hold every responder slot for
  responses acknowledged only by SACK, because the work-queue fetch does
  not yet free a slot at the SACK;
- `wq_fetch_rate`, whose retire runs at one message every 2.51 cycles
  against one a cycle, because the work-queue fetch still retires in its
  engine, one request at a time.
- `top_rx_small_send_layout_conns64`, 64 connections of 64-byte SENDs,
  where the port keeps one SEND every 6 cycles but RNR NAKs follow the
  stalls of the first walks;
- `top_rx_small_send_layout_256`, one connection of 256-byte SENDs at line
  rate, whose receive CQEs come one every 10.10 cycles against 10.

The whole design meets the clock by the synthesis layout estimate at full
size and at 256 connections, and the gate-level smoke test passes on the
256-connection netlist. All thirteen units are laid out clean at 256
connections by `make pnr`. `doc/known_issues.rst` lists every failing
test, missed target and open weakness, and `doc/layout.rst` gives the
layout of every unit. No ECO or metal-change script exists, so every
layout comes from `make pnr` alone.

## Features, with the unit tests that show them

| Feature | Unit | Shown by |
|---|---|---|
| AXI4-Lite registers, command mailbox, doorbells, counters | `vtr_csr` | `make test T=csr_` |
| 4,096 contexts, 64-line cache, locked read-modify-write with forwarding, a configuration snapshot pipeline of its own | `vtr_ctx_store` | `make test T=ctx_store_` |
| Send and receive rings, prefetch with credit, several receive reads in flight inserted in ring order, per-connection send and read work lists with a take pipeline answering one lookup a cycle, pipelined message map with a streamed retire, receive cache whose shared entries any connection can take, with lookups back to back and one entry of its own per connection, doorbell and wake-up flags in RAM | `vtr_wq_fetch` | `make test T=wq_fetch_` |
| Fine and coarse pacing wheels, reciprocal unit, peak/average/burst, CC cap | `vtr_pacer` | `make test T=pacer_` |
| Release queue, segmentation, staged payload reads, headers, CRC-32, IPv6 UDP checksum, ACK frames, per-connection stop table | `vtr_tx_builder` | `make test T=tx_builder_` |
| Ingress buffer, IPv4/IPv6/UDP checks, CRC check, connection hash | `vtr_rx_parser` | `make test T=rx_parser_` |
| Regions, translation cache, page walker, admission with overlapped descriptor lookups, look-ahead page hints, realigned writes, write fence | `vtr_placement` | `make test T=placement_` |
| Expected PSN, missing ranges from a banked pool, window and duplicate verdicts | `vtr_gap_tracker` | `make test T=gap_tracker_` |
| Responder update, ACK requests, cumulative and SACK processing, retirement, NAKs | `vtr_ack_engine` | `make test T=ack_engine_` |
| Two-level retransmission wheel, backoff, retry limit | `vtr_rto_timer` | `make test T=rto_timer_` |
| ECN decrease and additive increase | `vtr_cc` | `make test T=cc_` |
| CQE writes, moderation, interrupt messages after B responses, events | `vtr_completion` | `make test T=completion_` |
| Read tags with reserves, R and B routing, write arbitration | `vtr_host_port` | `make test T=host_port_` |

## Measured results

| Target | Figure | Measured by |
|---|---|---|
| Pacing: every release within 48 ns (16 cycles) of its ideal departure, 1,024 connections at 90% of line rate | largest lateness 5.22 cycles over the 10,238,976 releases known in time, none early; the 1,024 first releases, due at acceptance, within 17 cycles of it | `make measure T=pacer_rates_full` |
| Pacing: each connection's rate within 0.1% over 10,000 packets | worst error 0.000006% | `make measure T=pacer_rates_full` |
| Pacing: no burst above the peak | no leaky-bucket violation | `make measure T=pacer_rates_full` |
| Pacing at the top level, 1,024 connections at 90% of line rate, 1 KiB MTU | every release within 7 cycles, the test's own figure for one release a cycle; every rate within 0.1% at the release (worst 0.0001%), no release ahead of the peak; port lateness up to 6,798 cycles, reported beside it | `make test T=top_pacing SIM=sim` |
| Pacing at the top level, 64 connections, 66.9 Gb/s, 1 KiB MTU | every release within 3 cycles, every rate within 0.1%, no peak excess; port lateness up to 1,124 cycles | `make test T=top_pacing_64 SIM=sim` |
| Fine wheel walk rate, 128 departures in one fine slot | one release a cycle once all are due, the 128 releases in 128 consecutive cycles | `make test T=pacer_walk` |
| Timers: all 4,096 armed, no early firing, at most one tick late, exactly once, at the splice that fires them | holds in every run | `make test T=rto_timer_` |
| Timers at `m_expiry`, all 4,096 armed, 333-cycle tick, ready high: no early expiry, at most one tick late | with 299 due in every tick, none early and each offered within the tick after its deadline tick, the latest 302 cycles into it, which is up to 628 cycles (1.9 ticks) after the deadline counted in cycles from the arming (missed, known issue); with all 4,096 due in one tick, offered one a cycle, the last 4,159 cycles (12.5 ticks) into its deadline tick (missed, known issue) | `make test T=rto_timer_expiry` |
| Throughput: 100 Gb/s of payload in both directions at once, 4 KiB MTU, 64 KiB writes over 64 connections, 1 us host latency, random backpressure | passes in both simulators; the rate in Gb/s has not been read on this design | `make test T=top_throughput SIM=sim` |
| Receive: one 64-byte-payload packet every 6 cycles, WRITEs | 6.00 cycles per packet end to end, the offered rate | `make test T='top_rx_small$' SIM=sim` |
| Receive: one 64-byte-payload packet every 6 cycles, SENDs, one connection at 100 cycles of host latency | port at 6.00 cycles, receive CQEs one every 5.95, no RNR | `make test T='top_rx_small_send$' SIM=sim` |
| Receive: the same over eight connections at 1 us | port at 6.00 cycles, receive CQEs one every 5.83, no RNR | `make test T=top_rx_small_send_conns SIM=sim` |
| Receive: 64-byte SENDs over eight connections at 1 us into buffers that each start at a random byte of a line with one free line after it, so that each connection's run crosses about seven 4 KiB pages | port at 6.00 cycles after the first 120 on all 64 layouts at the default build and all 64 at the 64/2/32 corner, no `tready` stall, receive CQEs one every 5.71 or 5.72, every SEND admitted, no RNR; team simulator, commit 35e459d | `make regress T='^top_rx_small_send_layout(_small)?$' REGRESS_SEEDS=1,64 SIM=sim` |
| Receive: the same layout over 16, 32 and 64 connections (read-ahead 32, 16 and 16), with runs in reverse order, and with every run starting in the last bytes of a page | 16 connections, 32 at both corners, reverse order and page-end starts: port at 6.00 cycles after the first 120, no RNR, 70 to 72 page-table reads at 16 connections and 132 at 32; 64 connections 6.00 at the port with 380 reads, but 6 RNR NAKs and receive CQEs one every 6.17 (missed, known issue); both simulators, the rows' seeds, commit 7f79616 | `make test T='top_rx_small_send_layout_(conns\|reverse\|tail)'` |
| Receive: SENDs of 256 bytes and 1 KiB at line rate (one every 10 and 31 cycles) into the same layout | 1 KiB over eight connections and over one at 31.00 cycles, no stall, 171 page-table reads on one; 256 bytes on one connection 10.00 at the port with no stall, but receive CQEs one every 10.10 and 10.12 on seeds 1 and 2 (missed, known issue); both simulators, commit 7f79616 | `make test T='top_rx_small_send_layout_(256\|kib)'` |
| Recovery: goodput at 0.1% loss and 1% reordering at least 95% of lossless, on the throughput load | 99.3% (team simulator) | `make test T=top_recovery_throughput SIM=sim` |
| Recovery on 8 pairs at 1 KiB MTU | seeds 1 to 14 reach 96.8% to 100.1% in the team simulator; seed 1 reaches 97.6% in Verilator | `make test T='^top_recovery$'` |
| Recovery after one lost tail packet | 98.0% in both simulators, seed 1 | `make test T=top_recovery_tail SIM=sim` |
| Builder alone: 100 Gb/s of payload, 4 KiB MTU, 1 us host latency | 147.0 to 147.6 Gb/s | `make test T=tx_builder_throughput` |
| Builder, 64-byte packets of 32 connections, against the stream's one every 3 cycles | one every 3.01 cycles (3.00 in Verilator) | `make test T=tx_builder_small` |
| Builder ACK frames, 32 requests on 32 connections, against one every 6 cycles | one every 5.00 cycles | `make test T=tx_builder_ack_rate` |
| ACK frames at `ACK_COALESCE` 1, 64-byte WRITEs one every 6 cycles over eight connections | all 2,000 frames, one every 5.99 cycles, port at 6.00 | `make test T=top_ack_rate_conns SIM=sim` |
| Context store, both pipelines loaded | 1.55 requests a cycle, 0.88 of them configuration snapshots | `make test T=ctx_store_config` |
| Work-queue fetch: one take and one retired message a cycle, one receive consume and one receive lookup every 6 cycles | take 1.00 cycles, retire 2.51 cycles (missed), consume 1.06 cycles, lookups back to back 1.01 cycles | `make test T=wq_fetch_rate SIM=sim` |
| Work-queue fetch doorbell capture and wake-up queue alone, one a cycle, never refused | 4,000 taken in 4,000 cycles each; no connection offered to the engine during such a run (known issue) | `make test T='wq_fetch_(doorbell\|wake)'` |
| Work-queue fetch receive refill, one connection at 1 us host latency, read-ahead of 64 | 57.0 descriptors a round trip, one every 5.84 cycles against one SEND every 6 | `make test T=wq_fetch_rate SIM=sim` |
| Placement admission, 64-byte SENDs of one connection, against one every 6 cycles | one every 4.04 cycles (4.06 with descriptor answers 6 cycles after the request) | `make test T='placement_(traffic\|send_rate)' SIM=sim` |
| Placement transmit checks that all miss the translation cache, 1 us host latency, against one every 20 cycles | one every 11.13 cycles | `make test T=placement_txck_miss` |
| ACK engine, one event every 6 cycles | 2.58 cycles per event on one connection, 3.50 on four | `make test T=ack_engine_rate` |
| Completion unit at 1 us host latency | one CQE every 5.21 cycles | `make test T=completion_rate` |
| 333 MHz on ASAP7, changed units alone at full size | work-queue fetch with the shared receive store, before its read error mends were merged: met by 104.6 ps by the layout estimate, 732,876 cells (141,932 registers), 867,842 um2; earlier unit figures are in `doc/architecture.rst` and rest on earlier RTL | `make synth TOP=vtr_wq_fetch` |
| 333 MHz on ASAP7, whole design at full size | met by 62.7 ps by the layout estimate, 1,673,002 cells (349,280 registers), 1,961,414 um2 with 692 one-port macros; commit 1ff4ee1 | `make synth` |
| Layout at 256 connections, unit by unit at the top's parameters: every net routed, no router violation, no negative setup or hold slack at WC and BC, no unconstrained endpoint, routed netlist equal to the RTL | met by all thirteen units: twelve on commit 37fa4d4 and the work-queue fetch on commit ce1fdf1, with the same RTL in the other twelve; worst setup slack 2.2 ps (`vtr_tx_builder`, WC), worst hold slack 5.0 ps (`vtr_tx_builder`, BC); figures in `doc/layout.rst` | `make pnr` |
| Whole design at 256 connections, synthesis | met by 13.9 ps by the layout estimate; 1,151,821 cells (267,453 registers), 755,913 um2, 320 macros; commit 1ff4ee1 | `make pnr` (`make pnr-synth TOP=vtr_top SDC=syn/vtr.sdc`) |
| Synthesized netlist of the whole design: `top_smoke` from X, every control output known after reset | passes on the netlist of the row above, seed 1; commit 1ff4ee1 | `make pnr` (`make pnr-gate`) |

The pacing figures of the unit bench are at the scheduler's release, as the
specification defines the departure. Lateness at the MAC port, where a
frame also waits for its payload read and for the frame already on the
stream, is counted in the statistics and printed by `top_pacing`.

## Building and testing

```
make lint        # Verilator -Wall and slang, default and parameter corners
make test        # every unit and top-level test, in Verilator and the team simulator
make elab        # whole design read by synthesis: no latch, loop, undriven or multiply driven net
make coverage    # line and branch coverage merged from the Verilator runs of make test, 90% per unit
make formal      # bounded SymbiYosys proofs: gap tracker, timer wheel, context store, host port, completion unit
make mutants     # the drawn one-line faults of dv/mutants/mutants.tsv
make regress     # 50 seeds of every random unit test and 10 of every top-level test, outside CI
make measure     # long measurement runs, outside CI
make model       # Murphi models of the retransmission protocol, the READ slots and the context store pipeline
make synth       # full-size synthesis on ASAP7 at 333 MHz
make synth-units # every unit alone at full size
make pnr-synth   # synthesis of TOP at CONN_COUNT = 256, the layout's netlist
make pnr         # every unit laid out at CONN_COUNT = 256 with its checks, then the gate-level test
make pnr-unit    # layout of one TOP with SDC and PNR_PARAMS, then its checks
make pnr-gate    # the gate-level top-level test of a synthesized netlist
```

The CI test command is `.ci/run`. It installs what it needs, runs `make ci`
(test first, with lint, elab, formal and mutants beside it, then coverage)
and prints `N passed, N failed`. Known failing tests
(`dv/known_failing.tsv`) and known coverage shortfalls
(`dv/coverage_known.tsv`) are reported as XFAIL and counted in neither
number. Every step prints its wall time on its `STEP` line, and the run
prints how long `make ci` took. The last `.ci/run`, on a fresh clone of
commit ce1fdf1 with an empty HOME on the shared 8-core machine, took 64
minutes (test step 3,854 s, mutants 756 s and formal 513 s beside it),
with unit layouts and synthesis runs beside it. The run before it, on an
otherwise idle machine, took 31 minutes. The half hour aimed at is not met
(see `doc/verification.rst`, CI time).

The team's simulator, synthesis, router and equivalence tools are named only
in `tools/`, and `tools/README.rst` gives their versions and which tool runs
each step. `make pnr` runs the stock OpenROAD flow scripts with the
router unit by unit, because the whole block is past 40,000 cells. Each
unit is laid out at `CONN_COUNT` = 256 with the parameters that the top
gives it, from the same `syn/pnr/config.mk` and the port constraints
`syn/unit_ports.sdc`. Each layout is proved equal to its RTL and its
figures are read from the flow's reports. `make pnr` then synthesizes the
whole design at 256 connections and runs `top_smoke` on that netlist from
X. It prints a PASS or FAIL line for each unit and for that test, and
fails if any fails. Run one unit at a time with every core, it needs a few
GB of memory.

## Parameters

| Parameter | Range | Default |
|---|---|---|
| `CONN_COUNT` | 64 to 4,096 | 4,096 |
| `GAP_RANGES` | 2 to 8 | 8 |
| `READ_TAGS` | 32 to 128 | 128 |

## Documents

- `doc/interface.rst`: ports, registers, commands, wire format, behaviour.
- `doc/architecture.rst` and `doc/arch/`: units, pipelines, RAMs, timing.
- `doc/layout.rst`: the layout flow and the figures of every layout.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/verification.rst`: the test plan. `doc/models.rst`: the Murphi models.
- `doc/known_issues.rst`: what fails, what is missing.
