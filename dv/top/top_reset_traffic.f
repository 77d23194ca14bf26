-f dv/top/env.f
dv/top/vtr_top_reset_traffic_tb.sv
