dv/placement/vtr_placement_chk.sv
dv/placement/vtr_placement_bind.sv
