+incdir+rtl
+incdir+dv/tests/cases
-f rtl/vtr.f
dv/bfm/vtr_dv_pkg.sv
dv/model/vtr_model_pkg.sv
dv/bfm/vtr_axi_mem.sv
dv/bfm/vtr_axil_drv.sv
dv/bfm/vtr_link_lane.sv
dv/bfm/vtr_link.sv
dv/top/vtr_top_node.sv
dv/top/vtr_top_env.sv
