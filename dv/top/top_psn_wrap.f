-f dv/top/env.f
dv/top/vtr_top_psn_wrap_tb.sv
