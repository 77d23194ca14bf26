dv/bfm/vtr_dv_pkg.sv
dv/bfm/vtr_axil_drv.sv
dv/bfm/vtr_axil_drv_tb.sv
