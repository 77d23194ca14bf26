-f dv/top/env.f
dv/top/vtr_top_read_flood_tb.sv
