+incdir+rtl
+incdir+rtl/placement
-f rtl/lib/lib.f
-f rtl/placement/placement.f
-f rtl/gap_tracker/gap_tracker.f
-f rtl/host_port/host_port.f
-f dv/host_port/sva.f
-f dv/lib/sva.f
-f dv/gap_tracker/sva.f
dv/bfm/vtr_dv_pkg.sv
dv/bfm/vtr_axi_mem.sv
-f dv/placement/sva.f
dv/placement/vtr_placement_tb.sv
