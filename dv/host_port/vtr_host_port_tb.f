+incdir+rtl
-f rtl/lib/lib.f
-f rtl/host_port/host_port.f
-f dv/lib/sva.f
-f dv/host_port/sva.f
dv/bfm/vtr_dv_pkg.sv
dv/bfm/vtr_axi_mem.sv
dv/host_port/vtr_host_port_tb.sv
