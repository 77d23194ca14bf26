-f rtl/lib/lib.f
-f dv/lib/sva.f
dv/lib/vtr_rr_arb_tb.sv
