+incdir+rtl
-f rtl/lib/lib.f
-f rtl/host_port/host_port.f
-f rtl/completion/completion.f
-f dv/lib/sva.f
-f dv/host_port/sva.f
-f dv/completion/sva.f
dv/bfm/vtr_dv_pkg.sv
dv/bfm/vtr_axi_mem.sv
dv/completion/vtr_completion_tb.sv
