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

Every one of the thirteen units is built to its planned microarchitecture
with a bound SystemVerilog checker and its own tests, and `rtl/vtr_top.v`
connects all of them. The top level lints, elaborates and comes out of reset
(`make test T=top_init`), and its registers answer as specified
(`make test T=top_registers`). Traffic between two instances has just
begun to flow: in `top_smoke` (6 connections, SEND, WRITE and READ both
ways) 130 data frames went each way and all 168 completions came back as
the reference model predicts. Thirteen two-instance tests, among them
traffic, PSN wrap, late duplicates, the write fence, reordered reads, wait
mode and recovery under loss, pass every check except one connection-query
field; `top_destroy_reads` and `top_deregister` pass; the others fail on the
design as `doc/known_issues.rst` lists. Every two-instance test runs in CI
(`make test`), but while they fail the features below are shown by the unit
tests named beside them, and the throughput targets are unmeasured.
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
| Pacing: every release within 48 ns (16 cycles) of its ideal departure, 1,024 connections at 90% of line rate | largest lateness 14.97 cycles over 10,240,000 releases, none early | `make measure T=pacer_rates_full` |
| Pacing: each connection's rate within 0.1% over 10,000 packets | worst error 0.000014% | `make measure T=pacer_rates_full` |
| Pacing: no burst above the peak | no leaky-bucket violation | `make measure T=pacer_rates_full` |
| Timers: all 4,096 armed, no early firing, at most one tick late, exactly once | holds in every run | `make test T=rto_timer_` |
| Transmit: 100 Gb/s of payload, 4 KiB MTU, 1 us host latency | 142.8 to 145.7 Gb/s at the builder alone, with a host port model | `make test T=tx_builder_throughput` |
| Receive: one 64-byte-payload packet every 6 cycles | 5.99 cycles per packet at the parser alone | `make test T=rx_parser_rate` |
| Gap tracker at one packet every 6 cycles | no lookup held back | `make test T=gap_tracker_rate` |
| Throughput in both directions at once, end to end | not measured (the test hangs the register port with 64 connection pairs) | `make test T=top_throughput` |
| Recovery: goodput at 0.1% loss and 1% reordering at least 95% of lossless | 98.9% in the team simulator (the test still fails on a connection-query field, see known issues) | `make test T=top_recovery SIM=sim` |
| 333 MHz on ASAP7, each unit at full size | all 13 units meet the clock by the layout estimate, the closest by 8 ps | `make synth-units`, see `doc/architecture.rst` |
| 333 MHz on ASAP7, whole design at full size | meets by 18 ps by the layout estimate | `make synth` |

The pacing figures are at the scheduler's release, as the specification
defines the departure. Lateness at the MAC port, where a frame also waits for
its payload read and for the frame already on the stream, is not measured
yet.

## Building and testing

```
make lint       # Verilator -Wall and slang, default and parameter corners
make test       # every unit and top-level test, in Verilator and the team simulator
make elab       # whole design read by synthesis: no latch, loop, undriven or multiply driven net
make mutants    # the drawn one-line faults of dv/mutants/mutants.tsv
make measure    # long measurement runs, outside CI
make coverage   # line and branch coverage from Verilator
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
