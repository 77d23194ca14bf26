dv/cc/vtr_cc_chk.sv
dv/cc/vtr_cc_bind.sv
