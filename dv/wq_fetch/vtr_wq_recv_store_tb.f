+incdir+rtl
-f rtl/lib/lib.f
-f rtl/wq_fetch/wq_fetch.f
-f dv/lib/sva.f
-f dv/wq_fetch/sva.f
dv/wq_fetch/vtr_wq_recv_store_tb.sv
