+incdir+rtl
-f rtl/lib/lib.f
-f rtl/ctx_store/ctx_store.f
-f dv/lib/sva.f
-f dv/ctx_store/sva.f
dv/ctx_store/vtr_ctx_store_tb.sv
