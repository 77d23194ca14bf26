dv/rto_timer/vtr_rto_timer_chk.sv
dv/rto_timer/vtr_rto_timer_bind.sv
