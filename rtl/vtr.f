+incdir+rtl
+incdir+rtl/placement
+incdir+rtl/csr
rtl/lib/vtr_fifo.v
rtl/lib/vtr_skid.v
rtl/lib/vtr_rr_arb.v
rtl/lib/vtr_ram_1p.v
rtl/lib/vtr_ram_1r1w.v
rtl/lib/vtr_crc32_512.v
rtl/lib/vtr_stream_merge.v
rtl/ctx_store/vtr_ctx_tags.v
rtl/ctx_store/vtr_ctx_config.v
rtl/ctx_store/vtr_ctx_store.v
rtl/host_port/vtr_host_port.v
rtl/csr/vtr_csr_counter.v
rtl/csr/vtr_csr_stats.v
rtl/csr/vtr_csr_refs.v
rtl/csr/vtr_csr_payload.v
rtl/csr/vtr_csr_conn_seq.v
rtl/csr/vtr_csr_table_seq.v
rtl/csr/vtr_csr_seq.v
rtl/csr/vtr_csr.v
rtl/rx_parser/vtr_rx_csum.v
rtl/rx_parser/vtr_rx_ingress.v
rtl/rx_parser/vtr_rx_hash.v
rtl/rx_parser/vtr_rx_parser.v
rtl/placement/vtr_plc_region.v
rtl/placement/vtr_plc_xlat_lru.v
rtl/placement/vtr_plc_walk.v
rtl/placement/vtr_plc_xlat.v
rtl/placement/vtr_plc_xpipe.v
rtl/placement/vtr_plc_ahead.v
rtl/placement/vtr_plc_hint.v
rtl/placement/vtr_plc_admit_front.v
rtl/placement/vtr_plc_decide.v
rtl/placement/vtr_plc_admit.v
rtl/placement/vtr_plc_txck.v
rtl/placement/vtr_plc_write.v
rtl/placement/vtr_plc_fence.v
rtl/placement/vtr_placement.v
rtl/gap_tracker/vtr_gap_update.v
rtl/gap_tracker/vtr_gap_tracker.v
rtl/wq_fetch/vtr_wq_map.v
rtl/wq_fetch/vtr_wq_rcache.v
rtl/wq_fetch/vtr_wq_recv.v
rtl/wq_fetch/vtr_wq_rfetch.v
rtl/wq_fetch/vtr_wq_wake.v
rtl/wq_fetch/vtr_wq_doorbell.v
rtl/wq_fetch/vtr_wq_rwork.v
rtl/wq_fetch/vtr_wq_query.v
rtl/wq_fetch/vtr_wq_take.v
rtl/wq_fetch/vtr_wq_fetch.v
rtl/completion/vtr_cpl_writer.v
rtl/completion/vtr_completion.v
rtl/ack_engine/vtr_ack_rnr.v
rtl/ack_engine/vtr_ack_arm.v
rtl/ack_engine/vtr_ack_pend.v
rtl/ack_engine/vtr_ack_queue.v
rtl/ack_engine/vtr_ack_rx.v
rtl/ack_engine/vtr_ack_rsack.v
rtl/ack_engine/vtr_ack_tx.v
rtl/ack_engine/vtr_ack_engine.v
rtl/rto_timer/vtr_rto_pop.v
rtl/rto_timer/vtr_rto_timer.v
rtl/cc/vtr_cc.v
rtl/pacer/vtr_pacer_seed.v
rtl/pacer/vtr_pacer_recip.v
rtl/pacer/vtr_pacer_wheel.v
rtl/pacer/vtr_pacer_departure.v
rtl/pacer/vtr_pacer.v
rtl/tx_builder/vtr_tx_header.v
rtl/tx_builder/vtr_tx_sum.v
rtl/tx_builder/vtr_tx_reader.v
rtl/tx_builder/vtr_tx_update.v
rtl/tx_builder/vtr_tx_segment.v
rtl/tx_builder/vtr_tx_stage.v
rtl/tx_builder/vtr_tx_csum.v
rtl/tx_builder/vtr_tx_send.v
rtl/tx_builder/vtr_tx_stop.v
rtl/tx_builder/vtr_tx_ack.v
rtl/tx_builder/vtr_tx_builder.v
rtl/vtr_top.v
