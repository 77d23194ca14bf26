-f dv/top/vtr_top_tb.f
-f dv/lib/sva.f
-f dv/ctx_store/sva.f
-f dv/host_port/sva.f
-f dv/csr/sva.f
-f dv/rx_parser/sva.f
-f dv/placement/sva.f
-f dv/gap_tracker/sva.f
-f dv/wq_fetch/sva.f
-f dv/completion/sva.f
-f dv/ack_engine/sva.f
-f dv/rto_timer/sva.f
-f dv/cc/sva.f
-f dv/pacer/sva.f
-f dv/tx_builder/sva.f
