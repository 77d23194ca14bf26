-f dv/top/env.f
dv/top/vtr_top_smoke_tb.sv
