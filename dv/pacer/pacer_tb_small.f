+incdir+rtl
+define+PACER_TB_CONN_COUNT=64
-f rtl/lib/lib.f
-f rtl/pacer/pacer.f
-f dv/lib/sva.f
-f dv/pacer/sva.f
dv/pacer/vtr_pacer_tb.sv
