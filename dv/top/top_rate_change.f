-f dv/top/env.f
dv/top/vtr_top_rate_change_tb.sv
