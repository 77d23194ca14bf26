+incdir+rtl
+define+RTO_TB_PRODUCT_TICK
-f rtl/lib/lib.f
-f rtl/rto_timer/rto_timer.f
-f dv/lib/sva.f
-f dv/rto_timer/sva.f
dv/rto_timer/vtr_rto_timer_tb.sv
