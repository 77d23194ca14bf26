dv/bfm/vtr_dv_pkg.sv
dv/bfm/vtr_axi_mem.sv
dv/bfm/vtr_axi_mem_tb.sv
