dv/pacer/vtr_pacer_chk.sv
dv/pacer/vtr_pacer_wheel_chk.sv
dv/pacer/vtr_pacer_recip_chk.sv
dv/pacer/vtr_pacer_bind.sv
