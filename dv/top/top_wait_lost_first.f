-f dv/top/env.f
dv/top/vtr_top_wait_lost_first_tb.sv
