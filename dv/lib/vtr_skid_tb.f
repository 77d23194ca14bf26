-f rtl/lib/lib.f
-f dv/lib/sva.f
dv/lib/vtr_skid_tb.sv
