-f dv/top/env.f
dv/top/vtr_top_ecn_cc_tb.sv
