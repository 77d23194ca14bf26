dv/bfm/vtr_dv_pkg.sv
dv/bfm/vtr_link_lane.sv
dv/bfm/vtr_link.sv
dv/bfm/vtr_link_tb_end.sv
dv/bfm/vtr_link_tb.sv
