dv/bfm/vtr_dv_pkg.sv
dv/model/vtr_model_pkg.sv
dv/model/vtr_model_tb.sv
