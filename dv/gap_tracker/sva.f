dv/gap_tracker/vtr_gap_tracker_chk.sv
dv/gap_tracker/vtr_gap_tracker_bind.sv
