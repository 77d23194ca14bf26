-f dv/top/env.f
dv/top/vtr_top_recovery_tb.sv
