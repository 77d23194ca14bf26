+incdir+rtl
-f rtl/lib/lib.f
-f rtl/ctx_store/ctx_store.f
-f rtl/tx_builder/tx_builder.f
-f dv/lib/sva.f
-f dv/ctx_store/sva.f
-f dv/tx_builder/sva.f
dv/tx_builder/vtr_tx_builder_tb.sv
