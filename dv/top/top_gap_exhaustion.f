-f dv/top/env.f
dv/top/vtr_top_gap_exhaustion_tb.sv
