+incdir+rtl
+define+CTX_CONN_COUNT=4096
+define+CTX_LINE_COUNT=64
+define+CTX_CLIENT_COUNT=5
-f rtl/lib/lib.f
-f rtl/ctx_store/ctx_store.f
-f dv/lib/sva.f
-f dv/ctx_store/sva.f
dv/ctx_store/vtr_ctx_store_tb.sv
