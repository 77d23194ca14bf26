Known issues
============

Every failing test, missed target and missing feature is listed here with
its reason. Work can land with entries here, but a release has none that
is a missing feature, a data corruption or a hang.

Units not built yet
-------------------

All thirteen units are being written now. Until a unit lands with its own
tests passing, it stays on this list.

- ``vtr_csr``: registers, command mailbox, doorbells, events and statistics
  not built yet.
- ``vtr_ctx_store``: not landed with passing tests yet.
- ``vtr_wq_fetch``: rings, descriptor prefetch and stores not built yet.
- ``vtr_pacer``: rate state, reciprocal unit and wheels not built yet.
- ``vtr_tx_builder``: segmentation, staging, checksums and the transmit
  stream not built yet.
- ``vtr_rx_parser``: ingress buffer, parsing and hash lookup not built yet.
- ``vtr_placement``: regions, page walks, translation cache, placement
  writes and write fence not built yet.
- ``vtr_gap_tracker``: not landed with passing tests yet.
- ``vtr_ack_engine``: ACK building, hole marking and retirement not built
  yet.
- ``vtr_rto_timer``: not landed with passing tests yet.
- ``vtr_cc``: not built yet.
- ``vtr_completion``: CQEs, moderation and interrupt messages not built yet.
- ``vtr_host_port``: tag pool and write arbitration not built yet.

Integration and verification not built yet
------------------------------------------

- ``vtr_top`` and the whole-design file list are not written, so the
  top-level lint, elaboration, synthesis and layout cannot run.
- The transaction-level reference model, the AXI4 memory model, the
  AXI4-Lite driver and the link model are not written, so no top-level test
  exists.
- The scapy frame generator and the DPI-C CRC check are not written.
- None of the top-level tests in :doc:`verification` is written, so every
  target there is unmeasured.
- The SymbiYosys proofs of the gap tracker and the timer wheel are not
  written.
- The Murphi model of the context store's locked read-modify-write pipeline
  is not written.
- The mutant table has not been drawn.

Limits of the design
--------------------

- The receive path keeps one small packet per 6 cycles only while packets
  hit in the translation cache. Small packets that each miss on a new page
  overflow the ingress buffer, and the frames dropped (``OVERFLOW``) are
  recovered by retransmission.
- With ``READ_TAGS`` at 32, full transmit rate holds only up to about
  0.57 us of host read latency.
- The 100 Gb/s payload target is measured at the streams. A real 100 GbE
  line carries about 97 Gb/s of 4 KiB payload once preamble, FCS and the
  inter-frame gap are counted.
