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
and its own tests, and `rtl/vtr_top.v` connects all of them with no port
tied off. Two instances exchange SEND, WRITE and READ traffic back to back
through the link model, and every top-level test runs in CI in both
Verilator and the team simulator (`make test`). Of the 45 top-level rows,
41 pass in the team simulator, among them traffic at both parameter
corners and under 1% loss, the small-packet receive rate for WRITEs and
for mixed WRITE, READ_REQUEST and SEND packets on one connection, READ
floods with more READs than responder slots at both ends, a bounds fault
in mid-message, re-creating a connection over a refusal mark, an invalid
NAK with later packets on the wire, gap-pool exhaustion, PSN wrap, late
duplicates, the write fence, reordered reads and read responses, wait
mode, destroy and re-create with old packets in flight, reset of either
peer in mid-traffic, ECN and rate changes, pacing of 64 connections, 100
Gb/s both ways at once, recovery under loss, and smoke and traffic runs
with every unit's checker bound in. Four fail on the design: pacing of
1,024 connections at 90% of the line rate, the small-packet receive rate
for SENDs on one and on eight connections, and the ACK frame rate at one
ACK request per packet on eight connections. The whole design meets 333
MHz at full size by the synthesis estimate, and layout is not yet clean.
`doc/known_issues.rst` lists every failing test, missed target and missing
piece.

## Features, with the unit tests that show them

| Feature | Unit | Shown by |
|---|---|---|
| AXI4-Lite registers, command mailbox, doorbells, counters | `vtr_csr` | `make test T=csr_` |
| 4,096 contexts, 64-line cache, locked read-modify-write with forwarding | `vtr_ctx_store` | `make test T=ctx_store_` |
| Send and receive rings, prefetch with credit, descriptor store, receive cache | `vtr_wq_fetch` | `make test T=wq_fetch_` |
| Fine and coarse pacing wheels, reciprocal unit, peak/average/burst, CC cap | `vtr_pacer` | `make test T=pacer_` |
| Segmentation, staged payload reads, headers, CRC-32, IPv6 UDP checksum, ACK frames | `vtr_tx_builder` | `make test T=tx_builder_` |
| Ingress buffer, IPv4/IPv6/UDP checks, CRC check, connection hash | `vtr_rx_parser` | `make test T=rx_parser_` |
| Regions, translation cache, page walker, admission, realigned writes, write fence | `vtr_placement` | `make test T=placement_` |
| Expected PSN, missing ranges from a banked pool, window and duplicate verdicts | `vtr_gap_tracker` | `make test T=gap_tracker_` |
| Responder update, ACK requests, cumulative and SACK processing, retirement, NAKs | `vtr_ack_engine` | `make test T=ack_engine_` |
| Two-level retransmission wheel, backoff, retry limit | `vtr_rto_timer` | `make test T=rto_timer_` |
| ECN decrease and additive increase | `vtr_cc` | `make test T=cc_` |
| CQE writes, moderation, interrupt messages after B responses, events | `vtr_completion` | `make test T=completion_` |
| Read tags with reserves, R and B routing, write arbitration | `vtr_host_port` | `make test T=host_port_` |

## Measured results

| Target | Figure | Measured by |
|---|---|---|
| Pacing: every release within 48 ns (16 cycles) of its ideal departure, 1,024 connections at 90% of line rate | largest lateness 14.69 cycles over 10,240,000 releases, none early | `make measure T=pacer_rates_full` |
| Pacing: each connection's rate within 0.1% over 10,000 packets | worst error 0.000006% | `make measure T=pacer_rates_full` |
| Pacing: no burst above the peak | no leaky-bucket violation | `make measure T=pacer_rates_full` |
| Pacing at the top level, 1,024 connections at 90% of line rate, 1 KiB MTU | releases up to 7,807 cycles late against 16, 2,202 more than 16 late (missed, known issue) | `make test T=top_pacing SIM=sim` |
| Pacing at the top level, 64 connections, 66.9 Gb/s, 1 KiB MTU | every release within 4 cycles, every rate within 0.1%, no peak excess | `make test T=top_pacing_64 SIM=sim` |
| Timers: all 4,096 armed, no early firing, at most one tick late, exactly once | holds in every run | `make test T=rto_timer_` |
| Throughput: 100 Gb/s of payload in both directions at once, 4 KiB MTU, 64 KiB writes over 64 connections, 1 us host latency, random backpressure | 156.4 Gb/s A to B and 156.5 Gb/s B to A at once | `make test T=top_throughput SIM=sim` |
| Receive: one 64-byte-payload packet every 6 cycles, WRITEs | 6.00 cycles per packet end to end, the offered rate; 5.99 at the parser alone, 4.01 through admission | `make test T=top_rx_small SIM=sim`, `make test T='rx_parser_rate\|placement_traffic'` |
| Receive: one 64-byte-payload packet every 6 cycles, SENDs | port at 6.07 cycles per packet over 8 connections, but 1,406 of 2,000 dropped for want of a cached descriptor; on one connection the 40th SEND finds none (missed, known issue) | `make test T=top_rx_small_send_conns SIM=sim`, `make test T=top_rx_small_send SIM=sim` |
| Recovery: goodput at 0.1% loss and 1% reordering at least 95% of lossless, on the throughput load | 98.7% | `make test T=top_recovery_throughput SIM=sim` |
| Recovery on 8 pairs at 1 KiB MTU | 98.8% on the committed seed, 97.9% to 100.8% over seeds 1 to 6 run by hand | `make test T='^top_recovery$' SIM=sim` |
| Builder alone: 100 Gb/s of payload, 4 KiB MTU, 1 us host latency | 147.0 to 147.6 Gb/s | `make test T=tx_builder_throughput` |
| Builder intake: back-to-back releases of different connections | one taken every cycle | `make test T=tx_builder_intake` |
| Builder, 64-byte packets of 32 connections | one every 3.99 cycles (4.01 in Verilator) against the stream's 3 (known issue) | `make test T=tx_builder_small` |
| Builder ACK frames, 32 requests on 32 connections, against one every 6 cycles | one every 7.50 cycles (known issue) | `make test T=tx_builder_ack_rate` |
| ACK frames at `ACK_COALESCE` 1, 64-byte WRITEs one every 6 cycles, against one per packet | one every 13.09 cycles on eight connections, 34.73 on one (known issue) | `make test T=top_ack_rate_conns SIM=sim`, `make test T=top_ack_rate SIM=sim` |
| Work-queue fetch: one take and one retirement a cycle, one receive consume every 6 cycles | 21.0 and 9.88 cycles (missed, known issue), consumes 1.06 cycles | `make test T=wq_fetch_rate` |
| Placement transmit checks on translation hits | 200 in 205 cycles | `make test T=placement_traffic` |
| Placement transmit checks that all miss the translation cache, 1 us host latency, against one every 20 cycles | one every 11.12 cycles | `make test T=placement_txck_miss` |
| ACK engine, one event every 6 cycles | 2.58 cycles per event on one connection, 3.50 on four, 4.07 on four with a second client loading the store | `make test T=ack_engine_rate` |
| Completion unit at 1 us host latency | one CQE every 5.21 cycles | `make test T=completion_rate` |
| 333 MHz on ASAP7, each unit at full size | every unit meets the clock by the layout estimate; the units changed last were rerun on the current RTL, the closest by 20.0 ps (packet builder) | `make synth TOP=<unit>`, see `doc/architecture.rst` |
| 333 MHz on ASAP7, whole design at full size | meets by 90.5 ps by the layout estimate, 808,668 cells | `make synth` |
| Layout at 256 connections, routed with no DRC violation | not clean: the register-file macro edges keep violations (known issue) | `make pnr` |

The pacing figures of the unit bench are at the scheduler's release, as the
specification defines the departure. Lateness at the MAC port, where a
frame also waits for its payload read and for the frame already on the
stream, is counted in the statistics and printed by `top_pacing`.

## Building and testing

```
make lint       # Verilator -Wall and slang, default and parameter corners
make test       # every unit and top-level test, in Verilator and the team simulator
make elab       # whole design read by synthesis: no latch, loop, undriven or multiply driven net
make mutants    # the drawn one-line faults of dv/mutants/mutants.tsv
make measure    # long measurement runs, outside CI
make coverage   # line and branch coverage from Verilator
make coverage-top # the same over the top-level tests alone, on one lighter build
make formal     # SymbiYosys proofs of the gap tracker and the timer wheel (bounded)
make model      # Murphi models of the retransmission protocol and context store pipeline
make synth      # full-size synthesis on ASAP7 at 333 MHz
make synth-units # every unit alone at full size
make pnr        # layout at CONN_COUNT = 256 (not yet clean)
```

The CI test command is `make ci` (lint, test, elab and mutants), run by
`.ci/run`, which installs what it needs and prints `N passed, N failed`.

The team's simulator, synthesis, router and equivalence tools are named only
in `tools/`; `tools/README.rst` gives their versions and which tool runs each
step. Layout runs the stock OpenROAD flow scripts with the router, and takes
`CONN_COUNT` = 256 from the same `syn/pnr/config.mk` and `syn/vtr.sdc` as
synthesis.

## Parameters

| Parameter | Range | Default |
|---|---|---|
| `CONN_COUNT` | 64 to 4,096 | 4,096 |
| `GAP_RANGES` | 2 to 8 | 8 |
| `READ_TAGS` | 32 to 128 | 128 |

## Documents

- `doc/interface.rst`: ports, registers, commands, wire format, behaviour.
- `doc/architecture.rst` and `doc/arch/`: units, pipelines, RAMs, timing.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/verification.rst`: the test plan. `doc/models.rst`: the Murphi models.
- `doc/known_issues.rst`: what fails, what is missing.
