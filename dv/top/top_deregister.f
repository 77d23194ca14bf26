-f dv/top/env.f
dv/top/vtr_top_deregister_tb.sv
