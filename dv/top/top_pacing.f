-f dv/top/env.f
dv/top/vtr_top_pacing_tb.sv
