-f dv/top/env.f
dv/top/vtr_top_late_duplicate_tb.sv
