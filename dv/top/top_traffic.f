-f dv/top/env.f
dv/top/vtr_top_traffic_tb.sv
