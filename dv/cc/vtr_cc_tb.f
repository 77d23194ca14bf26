+incdir+rtl
-f rtl/lib/lib.f
-f rtl/cc/cc.f
-f dv/lib/sva.f
-f dv/cc/sva.f
dv/cc/vtr_cc_tb.sv
