-f dv/top/env.f
dv/top/vtr_top_reincarnation_tb.sv
