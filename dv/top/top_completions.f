-f dv/top/env.f
dv/top/vtr_top_completions_tb.sv
