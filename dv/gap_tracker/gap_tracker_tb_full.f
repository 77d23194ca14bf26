+define+GAP_TB_CONNS=4096
+incdir+rtl
-f rtl/gap_tracker/gap_tracker.f
-f dv/lib/sva.f
-f dv/gap_tracker/sva.f
dv/gap_tracker/vtr_gap_tracker_tb.sv
