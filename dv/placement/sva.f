dv/placement/vtr_placement_chk.sv
dv/placement/vtr_placement_bind.sv
dv/placement/vtr_plc_xpipe_chk.sv
dv/placement/vtr_plc_ahead_chk.sv
dv/placement/vtr_plc_hint_chk.sv
dv/placement/vtr_plc_xlat_chk.sv
