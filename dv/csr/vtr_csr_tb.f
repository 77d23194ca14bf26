+incdir+rtl
-f rtl/lib/lib.f
-f rtl/csr/csr.f
-f dv/lib/sva.f
-f dv/csr/sva.f
dv/bfm/vtr_dv_pkg.sv
dv/bfm/vtr_axil_drv.sv
dv/csr/vtr_csr_tb.sv
