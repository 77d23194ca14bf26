+incdir+rtl
-f rtl/lib/lib.f
-f rtl/ctx_store/ctx_store.f
-f rtl/ack_engine/ack_engine.f
-f dv/lib/sva.f
-f dv/ctx_store/sva.f
-f dv/ack_engine/sva.f
dv/ack_engine/vtr_ack_engine_tb.sv
